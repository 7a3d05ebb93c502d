# ACCURACY RUN SETTINGS
# Each pass holds ACC_PER_WIDTH pulses of each of the nine widths, cut into the runs of
# ACC_PARTS (passes 0 to 5 in turn). Every run goes through the reference model, and the runs
# of ACC_RTL_RUNS also through the RTL, whose records then stand in the score. Moving runs into
# ACC_RTL_RUNS changes no pulse, since the layout depends only on the seed and the parts.
# A run begins with about 2,500 to 3,600 pass samples of detrend warm-up before its first pulse, and
# the pulses of one beam are at least 4,000 pass samples apart. Passes 3 to 5 keep eight parts,
# so each beam holds two pulses and its series run past the 4,000-sample warm-up of the
# baseline check. A pass-5 run is then about 260,000 frames long (800 MB of stimulus at four
# beams), and the stimuli of all runs take about 13 GB.
SEED ?= 1
BUILD ?= build
ACC_DIR ?= $(BUILD)/accuracy
ACC_BEAMS ?= 4
ACC_PER_WIDTH ?= 7
ACC_PARTS ?= 2 2 4 8 8 8
ACC_RTL_RUNS ?= p0_0
ACC_JOBS ?= 2
ACC_FRAME_CYCLES ?=
ACC_FILES ?= dv/accuracy/tb_accuracy_l2.f
ACC_MODEL_FILES ?= dv/accuracy/tb_accuracy_model.f
ACC_SIM_OPTIONS ?= +MAX_CYCLES=2000000000 $(if $(ACC_FRAME_CYCLES),+FRAME_CYCLES=$(ACC_FRAME_CYCLES))

ifndef sim_test
include tools/flow.mk
endif

ACC_MAKEFILE := $(firstword $(MAKEFILE_LIST))
ACC_START = $(call sim_random_state,izs_top)
acc_seq = $(shell seq 0 $$(($(1) - 1)))
ACC_PASSES := 0 1 2 3 4 5
# pass:parts, one word per pass
ACC_PASS_PARTS := $(join $(addsuffix :,$(ACC_PASSES)),$(ACC_PARTS))
acc_pass_of = $(word 1,$(subst :, ,$(1)))
acc_parts_of = $(word 2,$(subst :, ,$(1)))
ACC_RUNS := $(foreach pair,$(ACC_PASS_PARTS), \
  $(addprefix p$(call acc_pass_of,$(pair))_,$(call acc_seq,$(call acc_parts_of,$(pair)))))
# The RTL runs come first, so that the longest runs start at once beside the model runs.
ACC_TARGETS := $(foreach run,$(filter $(ACC_RUNS),$(ACC_RTL_RUNS)),test-accuracy_$(run)) \
  $(foreach run,$(ACC_RUNS),test-accuracy_model_$(run))

# STIMULUS
# run p<pass>_<part>: $(1) run, $(2) pass, $(3) part, $(4) parts of the pass
define acc_run
$(ACC_DIR)/$(1)/stim.hdr:
	@mkdir -p $(ACC_DIR)/$(1)/model
	python3 dv/accuracy/gen_pulses.py --out $(ACC_DIR)/$(1) --seed $(SEED) --beams $(ACC_BEAMS) \
	  --pass $(2) --part $(3) --parts $(4) \
	  --per-width $(ACC_PER_WIDTH) > $(ACC_DIR)/gen_$(1).log

$(eval $(call sim_test,accuracy_$(1),$(ACC_FILES),tb_accuracy,+STIM=$(ACC_DIR)/$(1) \
  +L2_FILE=$(ACC_DIR)/$(1)/level2.txt $(ACC_SIM_OPTIONS) $(ACC_START)))
$(eval $(call sim_test,accuracy_model_$(1),$(ACC_MODEL_FILES),tb_accuracy_model,+STIM=$(ACC_DIR)/$(1) \
  +OUT=$(ACC_DIR)/$(1)/model +L2_FILE=$(ACC_DIR)/$(1)/model/level2.txt))
endef
acc_pass = $(foreach part,$(call acc_seq,$(2)),$(eval $(call acc_run,p$(1)_$(part),$(1),$(part),$(2))))
$(foreach pair,$(ACC_PASS_PARTS),$(call acc_pass,$(call acc_pass_of,$(pair)),$(call acc_parts_of,$(pair))))

.PHONY: accuracy accuracy-stimulus accuracy-predict accuracy-narrow accuracy-score accuracy-baseline-twin \
  accuracy-cand-snr

accuracy-stimulus:
	@python3 -c "import numpy, scipy" || { echo "accuracy: numpy and scipy are required"; exit 1; }
	@$(MAKE) --no-print-directory -f $(ACC_MAKEFILE) -j$(ACC_JOBS) SEED=$(SEED) BUILD=$(BUILD) \
	  $(foreach run,$(ACC_RUNS),$(ACC_DIR)/$(run)/stim.hdr)
	@tail -qn 1 $(foreach run,$(ACC_RUNS),$(ACC_DIR)/gen_$(run).log)

# The specified algorithm in NumPy on the stimuli of the RTL runs, for comparison with the design.
accuracy-predict: accuracy-stimulus
	@status=0; for run in $(ACC_RTL_RUNS); do \
	  python3 dv/accuracy/predict.py $(ACC_DIR)/$$run > $(ACC_DIR)/predict_$$run.log || status=1; \
	  tail -n 1 $(ACC_DIR)/predict_$$run.log; \
	done; exit $$status

# The narrow-pulse limit of the tree, in NumPy.
accuracy-narrow:
	@mkdir -p $(ACC_DIR)
	python3 dv/accuracy/narrow.py > $(ACC_DIR)/narrow.txt; cat $(ACC_DIR)/narrow.txt

# The baseline check in NumPy on one run's stimulus and on the same noise without its pulses.
ACC_TWIN_RUN ?= p1_0
accuracy-baseline-twin: $(ACC_DIR)/$(ACC_TWIN_RUN)/stim.hdr
	python3 dv/accuracy/gen_pulses.py --out $(ACC_DIR)/$(ACC_TWIN_RUN)_clean --seed $(SEED) \
	  --beams $(ACC_BEAMS) --pass $(patsubst p%,%,$(firstword $(subst _, ,$(ACC_TWIN_RUN)))) \
	  --part $(lastword $(subst _, ,$(ACC_TWIN_RUN))) \
	  --parts $(word $(shell echo $$(($(patsubst p%,%,$(firstword $(subst _, ,$(ACC_TWIN_RUN)))) + 1))),$(ACC_PARTS)) \
	  --per-width $(ACC_PER_WIDTH) --no-pulses > $(ACC_DIR)/gen_$(ACC_TWIN_RUN)_clean.log
	python3 dv/accuracy/baseline.py --stim $(ACC_DIR)/$(ACC_TWIN_RUN) $(ACC_DIR)/$(ACC_TWIN_RUN)_clean \
	  > $(ACC_DIR)/baseline_twin.txt; status=$$?; cat $(ACC_DIR)/baseline_twin.txt; exit $$status

# NumPy's S/N at the candidates of the width-256 pulses of the runs given, with the specified
# detrend's baseline and sigma there and NumPy's best over the search's grid near each pulse.
ACC_CAND_RUNS ?= p2_1 p2_2 p3_1
accuracy-cand-snr:
	python3 dv/accuracy/cand_snr.py --dir $(ACC_DIR) --rtl "$(ACC_RTL_RUNS)" --decompose --grid \
	  $(ACC_CAND_RUNS) > $(ACC_DIR)/cand_snr.txt; status=$$?; cat $(ACC_DIR)/cand_snr.txt; exit $$status

# Scores whatever the runs have left, without running them.
accuracy-score:
	@status=0; \
	echo "=== pulses"; \
	python3 dv/accuracy/score.py --dir $(ACC_DIR) --rtl "$(ACC_RTL_RUNS)" --passes "$(ACC_PASSES)" $(ACC_RUNS) \
	  > $(ACC_DIR)/score.txt || status=1; \
	cat $(ACC_DIR)/score.txt; \
	echo "=== baseline"; \
	python3 dv/accuracy/baseline.py --seed $(SEED) > $(ACC_DIR)/baseline.txt || status=1; \
	cat $(ACC_DIR)/baseline.txt; \
	python3 dv/accuracy/baseline.py --l2 $(foreach run,$(ACC_RUNS),$(if $(filter $(run),$(ACC_RTL_RUNS)), \
	  $(ACC_DIR)/$(run)/level2.txt,$(ACC_DIR)/$(run)/model/level2.txt)) > $(ACC_DIR)/baseline_l2.txt \
	  || status=1; \
	cat $(ACC_DIR)/baseline_l2.txt; \
	if [ $$status -eq 0 ]; then echo "accuracy: every target met"; else echo "accuracy: FAILED"; fi; \
	exit $$status

# Every step runs, so one report shows all figures, and any miss fails the target.
accuracy: accuracy-stimulus
	@status=0; \
	$(MAKE) --no-print-directory -f $(ACC_MAKEFILE) -k -j$(ACC_JOBS) $(ACC_TARGETS) \
	  SEED=$(SEED) BUILD=$(BUILD) || status=1; \
	$(MAKE) --no-print-directory -f $(ACC_MAKEFILE) accuracy-score SEED=$(SEED) BUILD=$(BUILD) || status=1; \
	exit $$status
