# ==============================================================================
# unit.mk : QR unit tests at eight antennas, default, reduced and four-antenna builds
# ==============================================================================

UNIT_TESTS += unit-qrd

QRD_DIR       := dv/unit/qrd
QRD_BUILD     := $(BUILD)/qrd
QRD_SMALL     := +define+DMD_NSS_MAX=2 +define+DMD_K_MAX=4 +define+DMD_TONES=128
QRD_NRX4      := +define+DMD_NRX_MAX=4
QRD_VERILATOR := verilator --binary --timing --assert -Wno-fatal --top-module tb_qrd

.PHONY: unit-qrd unit-qrd-default unit-qrd-reduced unit-qrd-nrx4 unit-qrd-verilator

unit-qrd: unit-qrd-default unit-qrd-reduced unit-qrd-nrx4

# Every NRX from NSS to 8, then a 2,048-tone channel four cycles apart
unit-qrd-default:
	mkdir -p $(QRD_BUILD)
	$(PYTHON) $(QRD_DIR)/gen_qrd.py --nss-max 4 --nrx-max 8 --burst --out $(QRD_BUILD)/n4m8
	$(SIM_RUN) -f $(QRD_DIR)/files.f --top tb_qrd +dir=$(QRD_BUILD)/n4m8

unit-qrd-reduced:
	mkdir -p $(QRD_BUILD)
	$(PYTHON) $(QRD_DIR)/gen_qrd.py --nss-max 2 --nrx-max 8 --burst --out $(QRD_BUILD)/n2m8
	$(SIM_RUN) $(QRD_SMALL) -f $(QRD_DIR)/files.f --top tb_qrd +dir=$(QRD_BUILD)/n2m8

# The four-antenna array of the former design
unit-qrd-nrx4:
	mkdir -p $(QRD_BUILD)
	$(PYTHON) $(QRD_DIR)/gen_qrd.py --nss-max 4 --nrx-max 4 --out $(QRD_BUILD)/n4m4
	$(SIM_RUN) $(QRD_NRX4) -f $(QRD_DIR)/files.f --top tb_qrd +dir=$(QRD_BUILD)/n4m4

# Same testbench in Verilator, for coverage runs
unit-qrd-verilator:
	mkdir -p $(QRD_BUILD)
	$(PYTHON) $(QRD_DIR)/gen_qrd.py --nss-max 4 --nrx-max 8 --out $(QRD_BUILD)/n4m8v
	$(QRD_VERILATOR) -Mdir $(QRD_BUILD)/verilator -f $(QRD_DIR)/files.f
	$(QRD_BUILD)/verilator/Vtb_qrd +dir=$(QRD_BUILD)/n4m8v
