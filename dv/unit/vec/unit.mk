# ==============================================================================
# unit.mk : rotation, prior, LLR, admission and output unit tests
# ==============================================================================

VEC_DIR    := dv/unit/vec
VEC_BUILD  := $(BUILD)/vec
VEC_SMALL  := +define+DMD_NSS_MAX=2 +define+DMD_K_MAX=4 +define+DMD_TONES=128
VEC_ODD    := +define+DMD_NSS_MAX=3 +define+DMD_K_MAX=12 +define+DMD_LLR_W=6
VEC_RX4    := +define+DMD_NRX_MAX=4
VERILATOR  ?= verilator
VEC_VL     := $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style

UNIT_TESTS += unit-vec

.PHONY: unit-vec unit-vec-default unit-vec-small unit-vec-odd unit-vec-rx4 unit-vec-verilator

unit-vec: unit-vec-default unit-vec-small unit-vec-odd unit-vec-rx4

# Model vectors per build
$(VEC_BUILD)/default/llr_vectors.txt: $(VEC_DIR)/gen_vec.py
	$(PYTHON) $(VEC_DIR)/gen_vec.py --out $(VEC_BUILD)/default --count 3000 --seed 7

$(VEC_BUILD)/small/llr_vectors.txt: $(VEC_DIR)/gen_vec.py
	$(PYTHON) $(VEC_DIR)/gen_vec.py --out $(VEC_BUILD)/small --count 2000 --seed 3 \
	    --nss-max 2 --k-max 4

$(VEC_BUILD)/odd/llr_vectors.txt: $(VEC_DIR)/gen_vec.py
	$(PYTHON) $(VEC_DIR)/gen_vec.py --out $(VEC_BUILD)/odd --count 1500 --seed 5 \
	    --nss-max 3 --k-max 12 --llr-w 6

$(VEC_BUILD)/rx4/llr_vectors.txt: $(VEC_DIR)/gen_vec.py
	$(PYTHON) $(VEC_DIR)/gen_vec.py --out $(VEC_BUILD)/rx4 --count 1500 --seed 9 --nrx-max 4

# Prior vectors per build, from the reference in gen_apri.py
$(VEC_BUILD)/default/apri_vectors.txt: $(VEC_DIR)/gen_apri.py
	$(PYTHON) $(VEC_DIR)/gen_apri.py --out $(VEC_BUILD)/default --count 3000 --seed 11

$(VEC_BUILD)/small/apri_vectors.txt: $(VEC_DIR)/gen_apri.py
	$(PYTHON) $(VEC_DIR)/gen_apri.py --out $(VEC_BUILD)/small --count 2000 --seed 13 --nss-max 2

$(VEC_BUILD)/odd/apri_vectors.txt: $(VEC_DIR)/gen_apri.py
	$(PYTHON) $(VEC_DIR)/gen_apri.py --out $(VEC_BUILD)/odd --count 1500 --seed 15 \
	    --nss-max 3 --llr-w 6

$(VEC_BUILD)/rx4/apri_vectors.txt: $(VEC_DIR)/gen_apri.py
	$(PYTHON) $(VEC_DIR)/gen_apri.py --out $(VEC_BUILD)/rx4 --count 1500 --seed 17

unit-vec-default: $(VEC_BUILD)/default/llr_vectors.txt $(VEC_BUILD)/default/apri_vectors.txt
	$(SIM_RUN) -f $(VEC_DIR)/rot.f --top tb_rot +vectors=$(VEC_BUILD)/default/rot_vectors.txt
	$(SIM_RUN) -f $(VEC_DIR)/apri.f --top tb_apri +vectors=$(VEC_BUILD)/default/apri_vectors.txt
	$(SIM_RUN) -f $(VEC_DIR)/llr.f --top tb_llr +vectors=$(VEC_BUILD)/default/llr_vectors.txt
	$(SIM_RUN) -f $(VEC_DIR)/vinout.f --top tb_vinout
	$(SIM_RUN) -f $(VEC_DIR)/vinprior.f --top tb_vinprior
	$(SIM_RUN) -f $(VEC_DIR)/top_chk.f --top tb_top_chk +dmd_no_source_rule
	$(SIM_RUN) -f $(VEC_DIR)/top_chk_marks.f --top tb_top_chk_marks +dmd_no_source_rule

unit-vec-small: $(VEC_BUILD)/small/llr_vectors.txt $(VEC_BUILD)/small/apri_vectors.txt
	$(SIM_RUN) $(VEC_SMALL) -f $(VEC_DIR)/rot.f --top tb_rot \
	    +vectors=$(VEC_BUILD)/small/rot_vectors.txt
	$(SIM_RUN) $(VEC_SMALL) -f $(VEC_DIR)/apri.f --top tb_apri \
	    +vectors=$(VEC_BUILD)/small/apri_vectors.txt
	$(SIM_RUN) $(VEC_SMALL) -f $(VEC_DIR)/llr.f --top tb_llr \
	    +vectors=$(VEC_BUILD)/small/llr_vectors.txt
	$(SIM_RUN) $(VEC_SMALL) -f $(VEC_DIR)/vinout.f --top tb_vinout
	$(SIM_RUN) $(VEC_SMALL) -f $(VEC_DIR)/vinprior.f --top tb_vinprior

unit-vec-odd: $(VEC_BUILD)/odd/llr_vectors.txt $(VEC_BUILD)/odd/apri_vectors.txt
	$(SIM_RUN) $(VEC_ODD) -f $(VEC_DIR)/rot.f --top tb_rot \
	    +vectors=$(VEC_BUILD)/odd/rot_vectors.txt
	$(SIM_RUN) $(VEC_ODD) -f $(VEC_DIR)/apri.f --top tb_apri \
	    +vectors=$(VEC_BUILD)/odd/apri_vectors.txt
	$(SIM_RUN) $(VEC_ODD) -f $(VEC_DIR)/llr.f --top tb_llr \
	    +vectors=$(VEC_BUILD)/odd/llr_vectors.txt
	$(SIM_RUN) $(VEC_ODD) -f $(VEC_DIR)/vinout.f --top tb_vinout
	$(SIM_RUN) $(VEC_ODD) -f $(VEC_DIR)/vinprior.f --top tb_vinprior

# The four-antenna rotation, prior unit and ingress of the default build
unit-vec-rx4: $(VEC_BUILD)/rx4/llr_vectors.txt $(VEC_BUILD)/rx4/apri_vectors.txt
	$(SIM_RUN) $(VEC_RX4) -f $(VEC_DIR)/rot.f --top tb_rot \
	    +vectors=$(VEC_BUILD)/rx4/rot_vectors.txt
	$(SIM_RUN) $(VEC_RX4) -f $(VEC_DIR)/apri.f --top tb_apri \
	    +vectors=$(VEC_BUILD)/rx4/apri_vectors.txt
	$(SIM_RUN) $(VEC_RX4) -f $(VEC_DIR)/vinout.f --top tb_vinout
	$(SIM_RUN) $(VEC_RX4) -f $(VEC_DIR)/vinprior.f --top tb_vinprior

# Same testbenches built by Verilator, for coverage runs
unit-vec-verilator: $(VEC_BUILD)/default/llr_vectors.txt $(VEC_BUILD)/default/apri_vectors.txt
	for tb in rot apri llr vinout vinprior top_chk; do \
	  $(VEC_VL) --top-module tb_$$tb -f $(VEC_DIR)/$$tb.f -Mdir $(VEC_BUILD)/vl_$$tb \
	      -o tb_$$tb || exit 1; \
	  $(VEC_BUILD)/vl_$$tb/tb_$$tb +vectors=$(VEC_BUILD)/default/$${tb}_vectors.txt \
	      +dmd_no_source_rule || exit 1; \
	done
