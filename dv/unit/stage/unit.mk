# ==============================================================================
# unit.mk : detection stage unit tests
# ==============================================================================

UNIT_TESTS += unit-stage

STAGE_DIR   := $(BUILD)/stage
STAGE_SMALL := +define+DMD_NSS_MAX=2 +define+DMD_K_MAX=4 +define+DMD_TONES=128
# K_MAX of 2 has one merge level, so both coupling terms are removed, and the
# Re level's prior sum is stored, in a single cycle
STAGE_K2    := +define+DMD_NSS_MAX=2 +define+DMD_K_MAX=2 +define+DMD_TONES=128

.PHONY: unit-stage
unit-stage:
	mkdir -p $(STAGE_DIR)
	$(PYTHON) dv/unit/stage/gen_stage.py --out $(STAGE_DIR)/default.txt
	$(SIM_RUN) -f dv/unit/stage/files.f --top tb_stage +VECTORS=$(STAGE_DIR)/default.txt
	$(PYTHON) dv/unit/stage/gen_stage.py --nss-max 2 --k-max 4 --out $(STAGE_DIR)/small.txt
	$(SIM_RUN) $(STAGE_SMALL) -f dv/unit/stage/files.f --top tb_stage +VECTORS=$(STAGE_DIR)/small.txt
	$(PYTHON) dv/unit/stage/gen_stage.py --nss-max 2 --k-max 2 --out $(STAGE_DIR)/k2.txt
	$(SIM_RUN) $(STAGE_K2) -f dv/unit/stage/files.f --top tb_stage +VECTORS=$(STAGE_DIR)/k2.txt
