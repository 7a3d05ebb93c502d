PERF_SELF := $(lastword $(MAKEFILE_LIST))

# FULL-LOAD RUN SETTINGS
# Native block 0 is the warm-up and blocks 1 and 2 are measured. The run stops once every
# job of the measured blocks has sent its summary, or 1.5 block periods after their last frame.
# Reads are answered 400 cycles after the address and writes 400 to 800 cycles after the last
# beat.
SEED ?= 1
BUILD ?= build
PERF_TIMER ?= /usr/bin/time
PERF_DIR ?= $(BUILD)/perf
PERF_MEASURE_FIRST ?= 1
PERF_MEASURE_BLOCKS ?= 2
PERF_FRAMES ?=
PERF_PULSES ?= 8
PERF_CAND_READY_PCT ?= 90
PERF_BEAMS ?= 64
PERF_PASS_EN ?= 111111
PERF_FRAME_CYCLES ?=
PERF_WRITE_LATENCY ?= 400
PERF_PLUSARGS = +OUT=$(PERF_DIR) +MEASURE_FIRST=$(PERF_MEASURE_FIRST) \
  +MEASURE_BLOCKS=$(PERF_MEASURE_BLOCKS) +PULSES=$(PERF_PULSES) +CAND_READY_PCT=$(PERF_CAND_READY_PCT) \
  +ACTIVE_BEAMS=$(PERF_BEAMS) +PASS_EN=$(PERF_PASS_EN) $(if $(PERF_FRAMES),+FRAMES=$(PERF_FRAMES)) \
  $(if $(PERF_FRAME_CYCLES),+FRAME_CYCLES=$(PERF_FRAME_CYCLES)) +WRITE_LATENCY=$(PERF_WRITE_LATENCY)

# EDGE PLACEMENT RUN SETTINGS
# The full-load run with every odd frame sent at the end of its interval of 31,457 cycles and
# every even frame at the start of its own. Each odd frame and the one after it then arrive as
# one burst of 128 spectra at line rate, the largest that the arrival rule allows. Intervals
# are counted from the first frame, and job latency from the block's last spectrum as sent.
# PERF_EDGES_PLACE=random draws each frame's place in its interval from the seed instead.
PERF_EDGES_DIR ?= $(BUILD)/perf_edges
PERF_EDGES_PLACE ?= alternate
PERF_EDGES_PLUSARGS = +OUT=$(PERF_EDGES_DIR) +MEASURE_FIRST=$(PERF_MEASURE_FIRST) \
  +MEASURE_BLOCKS=$(PERF_MEASURE_BLOCKS) +PULSES=$(PERF_PULSES) +CAND_READY_PCT=$(PERF_CAND_READY_PCT) \
  +ACTIVE_BEAMS=$(PERF_BEAMS) +PASS_EN=$(PERF_PASS_EN) $(if $(PERF_FRAMES),+FRAMES=$(PERF_FRAMES)) \
  $(if $(PERF_FRAME_CYCLES),+FRAME_CYCLES=$(PERF_FRAME_CYCLES)) +WRITE_LATENCY=$(PERF_WRITE_LATENCY) \
  +FRAME_PLACE=$(PERF_EDGES_PLACE)

# CARRY FENCE RUN SETTINGS
# One beam and pass 0 with frames every 320 cycles (at 160 cycles ingest drops spectra). A
# block then takes longer to arrive than its job takes to run, so the sink is held for two
# block periods from the start of native block 2, and the jobs queued behind the hold follow
# each other directly. Write responses come 400 to 800 cycles after the last beat. The
# latency target stays in native block periods.
PERF_FENCE_DIR ?= $(BUILD)/perf_fence
PERF_FENCE_FRAME_CYCLES ?= 320
PERF_FENCE_BLOCKS ?= 6
PERF_FENCE_HOLD_BLOCK ?= 2
PERF_FENCE_HOLD_CYCLES ?= 655360
PERF_FENCE_WRITE_LATENCY ?= 400
PERF_FENCE_PLUSARGS = +OUT=$(PERF_FENCE_DIR) +MEASURE_FIRST=1 +MEASURE_BLOCKS=$(PERF_FENCE_BLOCKS) \
  +PULSES=$(PERF_PULSES) +CAND_READY_PCT=$(PERF_CAND_READY_PCT) +ACTIVE_BEAMS=1 +PASS_EN=000001 \
  +FRAME_CYCLES=$(PERF_FENCE_FRAME_CYCLES) +WRITE_LATENCY=$(PERF_FENCE_WRITE_LATENCY) \
  +HOLD_BLOCK=$(PERF_FENCE_HOLD_BLOCK) +HOLD_CYCLES=$(PERF_FENCE_HOLD_CYCLES)

# STOP DRAIN RUN SETTINGS
# 64 beams with all six passes, the memory latencies of the full-load run and the sink always
# ready. STOP is written at the start of frame 2,080's slot, 32 frames after native boundary
# 2, so 2,080 frames go before it. By then every pass has blocks released at the boundary
# and an open block holding data, which STOP closes. The second run also clears PASS_EN bits
# 1 to 5 through a COMMIT 256 frames before the boundary, which closes the open blocks of
# passes 1 to 5 there, and pass 0 alone runs on to STOP.
PERF_STOP_DIR ?= $(BUILD)/perf_stop
PERF_STOP_PASSES_DIR ?= $(BUILD)/perf_stop_passes
PERF_STOP_BEAMS ?= 64
PERF_STOP_FRAME ?= 2080
PERF_STOP_DISABLE_FRAME ?= 2048
PERF_STOP_FRAME_CYCLES ?=
PERF_STOP_PLUSARGS = +PULSES=$(PERF_PULSES) +CAND_READY_PCT=100 +ACTIVE_BEAMS=$(PERF_STOP_BEAMS) \
  +PASS_EN=111111 +STOP_FRAME=$(PERF_STOP_FRAME) +WRITE_LATENCY=$(PERF_WRITE_LATENCY) \
  $(if $(PERF_STOP_FRAME_CYCLES),+FRAME_CYCLES=$(PERF_STOP_FRAME_CYCLES))

# BEAM SCHEDULE RUN SETTINGS
# 64 beams with all six passes. BEAMS falls to 32 at native boundary 1,024 and returns to 64
# at boundary 2,048, and the remap table moves every channel to an even row at boundary 3,072,
# each through a COMMIT 256 frames ahead. Spectra follow the beam count in force. Every job
# whose last spectrum comes before frame 4,096 is measured, the blocks closed by the decrease
# among them. Reads are answered 400 to 800 cycles after the address and writes 400 to 800
# cycles after the last beat. Eight more pulses go into the first pass-0 blocks of the added
# beams.
PERF_SCHEDULE_DIR ?= $(BUILD)/perf_beams
PERF_SCHEDULE_BEAMS ?= 64
PERF_SCHEDULE_LOW ?= 32
PERF_SCHEDULE_DOWN ?= 1024
PERF_SCHEDULE_UP ?= 2048
PERF_SCHEDULE_REMAP ?= 3072
PERF_SCHEDULE_END ?= 4096
PERF_SCHEDULE_PULSES ?= 8
PERF_SCHEDULE_FRAME_CYCLES ?=
PERF_SCHEDULE_PLUSARGS = +OUT=$(PERF_SCHEDULE_DIR) +PULSES=$(PERF_PULSES) \
  +CAND_READY_PCT=$(PERF_CAND_READY_PCT) +ACTIVE_BEAMS=$(PERF_SCHEDULE_BEAMS) +PASS_EN=111111 \
  +BEAMS_LOW=$(PERF_SCHEDULE_LOW) +BEAMS_DOWN=$(PERF_SCHEDULE_DOWN) +BEAMS_UP=$(PERF_SCHEDULE_UP) \
  +REMAP_FRAME=$(PERF_SCHEDULE_REMAP) +MEASURE_END=$(PERF_SCHEDULE_END) \
  +ADDED_PULSES=$(PERF_SCHEDULE_PULSES) +READ_LATENCY=400 +READ_JITTER=400 +WRITE_LATENCY=400 \
  $(if $(PERF_SCHEDULE_FRAME_CYCLES),+FRAME_CYCLES=$(PERF_SCHEDULE_FRAME_CYCLES))

# STEADY LOAD RUN SETTINGS
# The full-load run measured over native blocks 33 and 34, after every pass of every beam has
# had a whole block. It sends at least 36,865 frames (1.16 G cycles). perf-steady runs it in the
# simulator and perf-steady-vlt on the Verilator build below.
PERF_STEADY_DIR ?= $(BUILD)/perf_steady
PERF_STEADY_FIRST ?= 33
PERF_STEADY_PLUSARGS = +OUT=$(PERF_STEADY_DIR) +MEASURE_FIRST=$(PERF_STEADY_FIRST) \
  +MEASURE_BLOCKS=$(PERF_MEASURE_BLOCKS) +PULSES=$(PERF_PULSES) +CAND_READY_PCT=$(PERF_CAND_READY_PCT) \
  +ACTIVE_BEAMS=$(PERF_BEAMS) +PASS_EN=$(PERF_PASS_EN) $(if $(PERF_FRAMES),+FRAMES=$(PERF_FRAMES)) \
  +WRITE_LATENCY=$(PERF_WRITE_LATENCY)

ifndef sim_test
include tools/flow.mk
endif

# MULTITHREADED VERILATOR BUILD
# vperf-NAME runs a perf setting on a Verilator build with PERF_THREADS threads, at -O2 and
# with no tuning to the build machine. Each thread count has its own build folder. Output is
# line buffered, so the log shows the progress lines as they come.
PERF_THREADS ?= 4
PERF_VLT_DIR = $(BUILD)/vlt/perf_threads$(PERF_THREADS)
PERF_VLT_OPTIONS = --binary --timing --assert -Wno-fatal --x-initial unique --threads $(PERF_THREADS) \
  --build-jobs $(PERF_THREADS) -MAKEFLAGS OPT_FAST=-O2

# $(1) test name, $(2) plusargs
define perf_vlt_test
vperf-$(1):
	@mkdir -p $$(PERF_VLT_DIR) $$(BUILD)/results $$(BUILD)/logs
	@verilator $$(PERF_VLT_OPTIONS) -f dv/perf/tb_perf.f --top-module tb_perf -Mdir $$(PERF_VLT_DIR) \
	  -o sim > $$(BUILD)/logs/$(1).vlt.build.log 2>&1 || \
	  { echo "FAIL $(1) (Verilator build, $$(BUILD)/logs/$(1).vlt.build.log)"; exit 1; }
	@stdbuf -oL $$(PERF_VLT_DIR)/sim +verilator+seed+$$(SEED) +verilator+rand+reset+2 +SEED=$$(SEED) \
	  $(2) > $$(BUILD)/logs/$(1).log 2>&1; rc=$$$$?; \
	if [ $$$$rc -eq 0 ] && grep -q '^TEST PASSED' $$(BUILD)/logs/$(1).log; then \
	  echo PASS > $$(BUILD)/results/$(1).result; echo "PASS $(1) (Verilator)"; \
	else \
	  echo FAIL > $$(BUILD)/results/$(1).result; \
	  echo "FAIL $(1) (Verilator, rc $$$$rc, $$(BUILD)/logs/$(1).log)"; exit 1; \
	fi
endef

$(eval $(call sim_test,perf_full,dv/perf/tb_perf.f,tb_perf,$(PERF_PLUSARGS)))
$(eval $(call sim_test,perf_edges,dv/perf/tb_perf.f,tb_perf,$(PERF_EDGES_PLUSARGS)))
$(eval $(call sim_test,perf_fence,dv/perf/tb_perf.f,tb_perf,$(PERF_FENCE_PLUSARGS)))
$(eval $(call sim_test,perf_stop,dv/perf/tb_perf.f,tb_perf,+OUT=$(PERF_STOP_DIR) $(PERF_STOP_PLUSARGS)))
$(eval $(call sim_test,perf_stop_passes,dv/perf/tb_perf.f,tb_perf,+OUT=$(PERF_STOP_PASSES_DIR) \
  $(PERF_STOP_PLUSARGS) +DISABLE_FRAME=$(PERF_STOP_DISABLE_FRAME)))
$(eval $(call sim_test,perf_beams,dv/perf/tb_perf.f,tb_perf,$(PERF_SCHEDULE_PLUSARGS)))
$(eval $(call sim_test,perf_steady,dv/perf/tb_perf.f,tb_perf,$(PERF_STEADY_PLUSARGS)))
$(eval $(call perf_vlt_test,perf_beams,$(PERF_SCHEDULE_PLUSARGS)))
$(eval $(call perf_vlt_test,perf_steady,$(PERF_STEADY_PLUSARGS)))

# The figures are cut from the log, so a run that ends early still shows what it measured.
# The peak memory is that of the largest process of the run.
# $(1) test name, $(2) output folder, $(3) tables the run must leave there, $(4) vperf to run
# the test on the Verilator build
define perf_report
	@mkdir -p $(2) && rm -f $(2)/jobs.txt $(2)/fence.txt $(2)/drain.txt $(2)/figures.txt
	@start=$$(date +%s); status=0; \
	$(PERF_TIMER) -f '%M' -o $(2)/peak_kb.txt \
	  $(MAKE) --no-print-directory -f $(PERF_SELF) $(or $(4),test)-$(1) SEED=$(SEED) BUILD=$(BUILD) || status=1; \
	log=$(BUILD)/logs/$(1).log; \
	grep -q '^=== perf figures' $$log || { echo "$(1): no figures in $$log"; status=1; }; \
	sed -n '/^=== perf figures/,$$p' $$log > $(2)/figures.txt; \
	sed -n '1,/^=== perf figures/p' $$log | grep -E '^(MISSED|ERROR)' >> $(2)/figures.txt; \
	echo "wall time $$(( $$(date +%s) - start )) s" >> $(2)/figures.txt; \
	echo "peak memory $$(tail -n 1 $(2)/peak_kb.txt 2> /dev/null) KB" >> $(2)/figures.txt; \
	cat $(2)/figures.txt; \
	for table in $(3); do \
	  [ -s $(2)/$$table.txt ] || { echo "$(1): no $$table table"; status=1; }; \
	done; \
	if [ $$status -eq 0 ]; then echo "$(1): every target met"; else echo "$(1): FAILED"; fi; \
	exit $$status
endef

.PHONY: perf perf-edges perf-fence perf-stop perf-stop-passes perf-beams perf-beams-vlt perf-steady \
  perf-steady-vlt

perf:
	$(call perf_report,perf_full,$(PERF_DIR),jobs fence)

perf-edges:
	$(call perf_report,perf_edges,$(PERF_EDGES_DIR),jobs fence)

perf-fence:
	$(call perf_report,perf_fence,$(PERF_FENCE_DIR),jobs fence)

perf-stop:
	$(call perf_report,perf_stop,$(PERF_STOP_DIR),jobs fence drain)

perf-stop-passes:
	$(call perf_report,perf_stop_passes,$(PERF_STOP_PASSES_DIR),jobs fence drain)

perf-beams:
	$(call perf_report,perf_beams,$(PERF_SCHEDULE_DIR),jobs fence)

perf-beams-vlt:
	$(call perf_report,perf_beams,$(PERF_SCHEDULE_DIR),jobs fence,vperf)

perf-steady:
	$(call perf_report,perf_steady,$(PERF_STEADY_DIR),jobs fence)

perf-steady-vlt:
	$(call perf_report,perf_steady,$(PERF_STEADY_DIR),jobs fence,vperf)
