PERF_SELF := $(lastword $(MAKEFILE_LIST))

# FULL-LOAD RUN SETTINGS
# Native block 0 is the warm-up and blocks 1 and 2 are measured. The run stops once every
# job of the measured blocks has sent its summary, or 1.5 block periods after their last frame.
SEED ?= 1
BUILD ?= build
PERF_DIR ?= $(BUILD)/perf
PERF_MEASURE_FIRST ?= 1
PERF_MEASURE_BLOCKS ?= 2
PERF_FRAMES ?=
PERF_PULSES ?= 8
PERF_CAND_READY_PCT ?= 90
PERF_PLUSARGS = +OUT=$(PERF_DIR) +MEASURE_FIRST=$(PERF_MEASURE_FIRST) \
  +MEASURE_BLOCKS=$(PERF_MEASURE_BLOCKS) +PULSES=$(PERF_PULSES) +CAND_READY_PCT=$(PERF_CAND_READY_PCT) \
  $(if $(PERF_FRAMES),+FRAMES=$(PERF_FRAMES))

ifndef sim_test
include tools/flow.mk
endif

$(eval $(call sim_test,perf_full,dv/perf/tb_perf.f,tb_perf,$(PERF_PLUSARGS)))

.PHONY: perf

# The figures are cut from the log, so a run that ends early still shows what it measured.
perf:
	@mkdir -p $(PERF_DIR) && rm -f $(PERF_DIR)/jobs.txt $(PERF_DIR)/figures.txt
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -f $(PERF_SELF) test-perf_full SEED=$(SEED) BUILD=$(BUILD) || status=1; \
	log=$(BUILD)/logs/perf_full.log; \
	grep -q '^=== perf figures' $$log || { echo "perf: no figures in $$log"; status=1; }; \
	sed -n '/^=== perf figures/,$$p' $$log > $(PERF_DIR)/figures.txt; \
	sed -n '1,/^=== perf figures/p' $$log | grep -E '^(MISSED|ERROR)' >> $(PERF_DIR)/figures.txt; \
	echo "wall time $$(( $$(date +%s) - start )) s" >> $(PERF_DIR)/figures.txt; \
	cat $(PERF_DIR)/figures.txt; \
	[ -s $(PERF_DIR)/jobs.txt ] || { echo "perf: no job table"; status=1; }; \
	if [ $$status -eq 0 ]; then echo "perf: every target met"; else echo "perf: FAILED"; fi; \
	exit $$status
