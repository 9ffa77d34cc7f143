# ==============================================================================
# unit.mk : QR unit tests, default and reduced build
# ==============================================================================

UNIT_TESTS += unit-qrd

QRD_DIR       := dv/unit/qrd
QRD_BUILD     := $(BUILD)/qrd
QRD_SMALL     := +define+DMD_NSS_MAX=2 +define+DMD_K_MAX=4 +define+DMD_TONES=128
QRD_VERILATOR := verilator --binary --timing --assert -Wno-fatal --top-module tb_qrd

.PHONY: unit-qrd unit-qrd-verilator

unit-qrd:
	mkdir -p $(QRD_BUILD)
	$(PYTHON) $(QRD_DIR)/gen_qrd.py --nss-max 4 --out $(QRD_BUILD)/n4
	$(SIM_RUN) -f $(QRD_DIR)/files.f --top tb_qrd +dir=$(QRD_BUILD)/n4
	$(PYTHON) $(QRD_DIR)/gen_qrd.py --nss-max 2 --out $(QRD_BUILD)/n2
	$(SIM_RUN) $(QRD_SMALL) -f $(QRD_DIR)/files.f --top tb_qrd +dir=$(QRD_BUILD)/n2

# Same testbench in Verilator, for coverage runs
unit-qrd-verilator:
	mkdir -p $(QRD_BUILD)
	$(PYTHON) $(QRD_DIR)/gen_qrd.py --nss-max 4 --out $(QRD_BUILD)/n4
	$(QRD_VERILATOR) -Mdir $(QRD_BUILD)/verilator -f $(QRD_DIR)/files.f
	$(QRD_BUILD)/verilator/Vtb_qrd +dir=$(QRD_BUILD)/n4
