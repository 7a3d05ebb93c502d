# ACCURACY RUN SETTINGS
SEED ?= 1
BUILD ?= build
ACC_DIR ?= $(BUILD)/accuracy
ACC_BEAMS ?= 2
ACC_BLOCKS_PASS0 ?= 24
ACC_BLOCKS_DECIMATED ?= 48
ACC_FRAME_CYCLES ?=
ACC_FILES ?= dv/accuracy/tb_accuracy_l2.f
ACC_SIM_OPTIONS ?= +MAX_CYCLES=400000000 $(if $(ACC_FRAME_CYCLES),+FRAME_CYCLES=$(ACC_FRAME_CYCLES))

# Two runs share the work: pass 0 alone, and passes 1 to 3, whose pulses need long inputs.
ifndef sim_test
include tools/flow.mk
endif

ACC_MAKEFILE := $(firstword $(MAKEFILE_LIST))
ACC_START = $(call sim_random_state,izs_top)

$(eval $(call sim_test,accuracy_pass0,$(ACC_FILES),tb_accuracy,+STIM=$(ACC_DIR)/pass0 \
  +L2_FILE=$(ACC_DIR)/pass0/level2.txt $(ACC_SIM_OPTIONS) $(ACC_START)))
$(eval $(call sim_test,accuracy_decimated,$(ACC_FILES),tb_accuracy,+STIM=$(ACC_DIR)/decimated \
  +L2_FILE=$(ACC_DIR)/decimated/level2.txt $(ACC_SIM_OPTIONS) $(ACC_START)))

.PHONY: accuracy accuracy-stimulus accuracy-predict

accuracy-stimulus:
	@python3 -c "import numpy, scipy" || { echo "accuracy: numpy and scipy are required"; exit 1; }
	@mkdir -p $(ACC_DIR)
	python3 dv/accuracy/gen_pulses.py --out $(ACC_DIR)/pass0 --seed $(SEED) --beams $(ACC_BEAMS) \
	  --blocks $(ACC_BLOCKS_PASS0) --passes 0 > $(ACC_DIR)/gen_pass0.log
	python3 dv/accuracy/gen_pulses.py --out $(ACC_DIR)/decimated --seed $$(($(SEED) + 1000)) \
	  --beams $(ACC_BEAMS) --blocks $(ACC_BLOCKS_DECIMATED) --passes 123 > $(ACC_DIR)/gen_decimated.log
	@tail -qn 1 $(ACC_DIR)/gen_pass0.log $(ACC_DIR)/gen_decimated.log

# The specified algorithm in NumPy on the same stimuli, for comparison with the design.
accuracy-predict: accuracy-stimulus
	python3 dv/accuracy/predict.py $(ACC_DIR)/pass0
	python3 dv/accuracy/predict.py $(ACC_DIR)/decimated
	python3 dv/accuracy/score.py $(ACC_DIR)/pass0/predicted $(ACC_DIR)/decimated/predicted \
	  > $(ACC_DIR)/predicted.txt; cat $(ACC_DIR)/predicted.txt

# Every step runs, so one report shows all figures, and any miss fails the target. The NumPy
# model's records sit beside the design's for the comparison that score.py prints.
accuracy: accuracy-stimulus
	@status=0; \
	$(MAKE) --no-print-directory -f $(ACC_MAKEFILE) -k -j2 test-accuracy_pass0 test-accuracy_decimated \
	  SEED=$(SEED) BUILD=$(BUILD) || status=1; \
	for run in pass0 decimated; do \
	  python3 dv/accuracy/predict.py $(ACC_DIR)/$$run > $(ACC_DIR)/predict_$$run.log || status=1; \
	done; \
	echo "=== pulses"; \
	python3 dv/accuracy/score.py $(ACC_DIR)/pass0 $(ACC_DIR)/decimated > $(ACC_DIR)/score.txt || status=1; \
	cat $(ACC_DIR)/score.txt; \
	echo "=== baseline"; \
	python3 dv/accuracy/baseline.py --seed $(SEED) > $(ACC_DIR)/baseline.txt || status=1; \
	cat $(ACC_DIR)/baseline.txt; \
	for run in pass0 decimated; do \
	  python3 dv/accuracy/baseline.py --l2 $(ACC_DIR)/$$run/level2.txt > $(ACC_DIR)/baseline_$$run.txt \
	    || status=1; \
	  cat $(ACC_DIR)/baseline_$$run.txt; \
	done; \
	if [ $$status -eq 0 ]; then echo "accuracy: every target met"; else echo "accuracy: FAILED"; fi; \
	exit $$status
