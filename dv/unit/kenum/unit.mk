# ==============================================================================
# unit.mk : parent-axis enumeration unit test
# ==============================================================================

KENUM_DIR   := dv/unit/kenum
KENUM_BUILD := $(BUILD)/unit_kenum
KENUM_SMALL := +define+DMD_NSS_MAX=2 +define+DMD_K_MAX=4 +define+DMD_TONES=128

UNIT_TESTS += unit-kenum

.PHONY: unit-kenum

# The log is searched for the pass line, because a run that is told to go on
# past a failed assertion still exits with zero.
unit-kenum:
	@mkdir -p $(KENUM_BUILD)
	$(PYTHON) $(KENUM_DIR)/gen_kenum.py --k-max 16 --out $(KENUM_BUILD)/k16.txt
	$(SIM_RUN) -f $(KENUM_DIR)/files.f --top tb_kenum +VECTORS=$(KENUM_BUILD)/k16.txt \
	  > $(KENUM_BUILD)/k16.log 2>&1 || { tail -n 40 $(KENUM_BUILD)/k16.log; exit 1; }
	@grep -q '^PASS' $(KENUM_BUILD)/k16.log && ! grep -qi 'error' $(KENUM_BUILD)/k16.log \
	  || { tail -n 40 $(KENUM_BUILD)/k16.log; exit 1; }
	@grep '^PASS' $(KENUM_BUILD)/k16.log
	$(PYTHON) $(KENUM_DIR)/gen_kenum.py --k-max 4 --out $(KENUM_BUILD)/k4.txt
	$(SIM_RUN) $(KENUM_SMALL) -f $(KENUM_DIR)/files.f --top tb_kenum +VECTORS=$(KENUM_BUILD)/k4.txt \
	  > $(KENUM_BUILD)/k4.log 2>&1 || { tail -n 40 $(KENUM_BUILD)/k4.log; exit 1; }
	@grep -q '^PASS' $(KENUM_BUILD)/k4.log && ! grep -qi 'error' $(KENUM_BUILD)/k4.log \
	  || { tail -n 40 $(KENUM_BUILD)/k4.log; exit 1; }
	@grep '^PASS' $(KENUM_BUILD)/k4.log
