# ==============================================================================
# unit.mk : QR unit tests at several stream and antenna counts
# ==============================================================================

UNIT_TESTS += unit-qrd

QRD_DIR       := dv/unit/qrd
QRD_BUILD     := $(BUILD)/qrd
QRD_SMALL     := +define+DMD_NSS_MAX=2 +define+DMD_K_MAX=4 +define+DMD_TONES=128
QRD_NRX4      := +define+DMD_NRX_MAX=4
# Every run carries tones of NRX below and above each element column's rows,
# so those antecedents must fire as well as the ones that any traffic reaches.
# Only forced rows put nonzero words in rows at or above NRX.
QRD_REQUIRE   := +dmd_require_fires +dmd_require_nrx_mix
QRD_FORCE     := +force_unused_rows +dmd_require_forced_rows
QRD_VERILATOR := verilator --binary --timing --assert -Wno-fatal --top-module tb_qrd

.PHONY: unit-qrd unit-qrd-default unit-qrd-reduced unit-qrd-nrx4 unit-qrd-verilator
.PHONY: unit-qrd-bins unit-qrd-bins-default unit-qrd-bins-reduced
.PHONY: unit-qrd-corners unit-qrd-corners-default unit-qrd-corners-reduced
.PHONY: unit-qrd-unused unit-qrd-unused-default unit-qrd-unused-reduced unit-qrd-unused-ss4-rx5

unit-qrd: unit-qrd-default unit-qrd-reduced unit-qrd-nrx4 unit-qrd-unused unit-qrd-bins \
  unit-qrd-corners

# Every NRX from NSS to 8, then a 2,048-tone channel four cycles apart
unit-qrd-default:
	mkdir -p $(QRD_BUILD)
	$(PYTHON) $(QRD_DIR)/gen_qrd.py --nss-max 4 --nrx-max 8 --burst --out $(QRD_BUILD)/n4m8
	$(SIM_RUN) -f $(QRD_DIR)/files.f --top tb_qrd +dir=$(QRD_BUILD)/n4m8 $(QRD_REQUIRE)

unit-qrd-reduced:
	mkdir -p $(QRD_BUILD)
	$(PYTHON) $(QRD_DIR)/gen_qrd.py --nss-max 2 --nrx-max 8 --burst --out $(QRD_BUILD)/n2m8
	$(SIM_RUN) $(QRD_SMALL) -f $(QRD_DIR)/files.f --top tb_qrd +dir=$(QRD_BUILD)/n2m8 $(QRD_REQUIRE)

# The four-antenna array of the former design
unit-qrd-nrx4:
	mkdir -p $(QRD_BUILD)
	$(PYTHON) $(QRD_DIR)/gen_qrd.py --nss-max 4 --nrx-max 4 --out $(QRD_BUILD)/n4m4
	$(SIM_RUN) $(QRD_NRX4) -f $(QRD_DIR)/files.f --top tb_qrd +dir=$(QRD_BUILD)/n4m4 $(QRD_REQUIRE)

# Rows at or above NRX forced into the array past the front's zeroing, so the
# elements' own skip is all that keeps them out of the entry
unit-qrd-unused: unit-qrd-unused-default unit-qrd-unused-reduced unit-qrd-unused-ss4-rx5

unit-qrd-unused-default:
	mkdir -p $(QRD_BUILD)
	$(PYTHON) $(QRD_DIR)/gen_qrd.py --nss-max 4 --nrx-max 8 --out $(QRD_BUILD)/unused_default
	$(SIM_RUN) $(addprefix +define+,$(BUILD_default)) -f $(QRD_DIR)/files.f --top tb_qrd \
	  +dir=$(QRD_BUILD)/unused_default $(QRD_REQUIRE) $(QRD_FORCE)

unit-qrd-unused-reduced:
	mkdir -p $(QRD_BUILD)
	$(PYTHON) $(QRD_DIR)/gen_qrd.py --nss-max 2 --nrx-max 8 --out $(QRD_BUILD)/unused_reduced
	$(SIM_RUN) $(addprefix +define+,$(BUILD_reduced)) -f $(QRD_DIR)/files.f --top tb_qrd \
	  +dir=$(QRD_BUILD)/unused_reduced $(QRD_REQUIRE) $(QRD_FORCE)

unit-qrd-unused-ss4-rx5:
	mkdir -p $(QRD_BUILD)
	$(PYTHON) $(QRD_DIR)/gen_qrd.py --nss-max 4 --nrx-max 5 --out $(QRD_BUILD)/unused_ss4_rx5
	$(SIM_RUN) $(addprefix +define+,$(BUILD_ss4_rx5)) -f $(QRD_DIR)/files.f --top tb_qrd \
	  +dir=$(QRD_BUILD)/unused_ss4_rx5 $(QRD_REQUIRE) $(QRD_FORCE)

# Bin decision: thresholds at and one LSB above tone metrics, unordered
# thresholds and ADAPT clear, in four phases of modes
unit-qrd-bins: unit-qrd-bins-default unit-qrd-bins-reduced

unit-qrd-bins-default:
	mkdir -p $(QRD_BUILD)
	$(PYTHON) $(QRD_DIR)/gen_qrd.py --nss-max 4 --nrx-max 8 --bin-edges --out $(QRD_BUILD)/bins_default
	$(SIM_RUN) -f $(QRD_DIR)/files.f --top tb_qrd +dir=$(QRD_BUILD)/bins_default $(QRD_REQUIRE)

unit-qrd-bins-reduced:
	mkdir -p $(QRD_BUILD)
	$(PYTHON) $(QRD_DIR)/gen_qrd.py --nss-max 2 --nrx-max 8 --bin-edges --out $(QRD_BUILD)/bins_reduced
	$(SIM_RUN) $(QRD_SMALL) -f $(QRD_DIR)/files.f --top tb_qrd +dir=$(QRD_BUILD)/bins_reduced \
	  $(QRD_REQUIRE)

# Bin decision at a level on a rounding boundary, a negative level and a
# saturated level, the last two with diagonal words forced at the output stage
unit-qrd-corners: unit-qrd-corners-default unit-qrd-corners-reduced

unit-qrd-corners-default:
	mkdir -p $(QRD_BUILD)
	$(PYTHON) $(QRD_DIR)/gen_qrd.py --nss-max 4 --nrx-max 8 --corners --out $(QRD_BUILD)/corners_default
	$(SIM_RUN) -f $(QRD_DIR)/files.f --top tb_qrd +dir=$(QRD_BUILD)/corners_default $(QRD_REQUIRE)

unit-qrd-corners-reduced:
	mkdir -p $(QRD_BUILD)
	$(PYTHON) $(QRD_DIR)/gen_qrd.py --nss-max 2 --nrx-max 8 --corners --out $(QRD_BUILD)/corners_reduced
	$(SIM_RUN) $(QRD_SMALL) -f $(QRD_DIR)/files.f --top tb_qrd \
	  +dir=$(QRD_BUILD)/corners_reduced $(QRD_REQUIRE)

# Same testbench in Verilator, for coverage runs
unit-qrd-verilator:
	mkdir -p $(QRD_BUILD)
	$(PYTHON) $(QRD_DIR)/gen_qrd.py --nss-max 4 --nrx-max 8 --out $(QRD_BUILD)/n4m8v
	$(QRD_VERILATOR) -Mdir $(QRD_BUILD)/verilator -f $(QRD_DIR)/files.f
	$(QRD_BUILD)/verilator/Vtb_qrd +dir=$(QRD_BUILD)/n4m8v
