GATESYN ?= gatesyn
LAYPNR ?= laypnr
EQCHECK ?= eqcheck
POPPY ?= poppy

PD_BUILD ?= build/pd
PD_THREADS ?= $(shell nproc)
PD_BEAMS ?= 64

# Blocks that make pnr lays out. A block is a unit at its own size, or the top
# (block "top") at PD_BEAMS. A unit that is past 40,000 cells at 64 beams and shrinks at fewer
# is laid out at 8, the least size of the specification.
PD_BLOCKS ?= skid fifo sched regs rdma wdma ingest scrunch tree1 tree2 detrend boxcar cand
PD_BEAMS_wdma ?= 8
PD_BEAMS_ingest ?= 8
PD_BEAMS_tree1 ?= 8
PD_BEAMS_cand ?= 8

# Units that take MAX_BEAMS. A block runs at PD_BEAMS unless PD_BEAMS_<block> says otherwise.
PD_BEAM_UNITS = ingest tree1 scrunch wdma rdma tree2 detrend boxcar cand sched regs

# The unit test that runs on a synthesized netlist. Its testbench is built for 8 beams.
PD_NETLIST_TEST ?= sched
PD_NETLIST_TEST_NAME ?= sched_flow
PD_TEST_TOP ?= tb_sched
PD_TEST_PLUSARGS ?= +SCENARIO=flow
PD_BEAMS_sched ?= 8

# Recursive calls name the makefile that was called, which includes this file.
PD_MAKE = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

# LIBRARIES
PD_PLATFORM = $(FLOW_HOME)/platforms/asap7
PD_NLDM = $(PD_PLATFORM)/lib/NLDM
PD_CELL_LIBS = $(PD_NLDM)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
               $(PD_NLDM)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
               $(PD_NLDM)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
               $(PD_NLDM)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
               $(PD_NLDM)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
PD_MACROS = $(basename $(notdir $(wildcard rtl/macros/*.v)))
PD_MACRO_LIBS = $(foreach macro,$(PD_MACROS),$(PD_NLDM)/$(macro).lib)
PD_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
PD_CELL_MODELS = $(wildcard $(PD_PLATFORM)/verilog/stdcell/*RVT*.v) $(PD_PLATFORM)/verilog/stdcell/empty.v

# SOURCES
# The shipped list less the macro models, plus the files of a unit that the list lacks so far.
PD_RTL = $(filter-out rtl/macros/%,$(shell grep -v '^+' $(RTL_F)))
pd_unit = $(patsubst top_test_%,%,$(1))
pd_top = $(if $(filter top,$(1)),$(TOP),izs_$(call pd_unit,$(1)))
pd_beams = $(or $(PD_BEAMS_$(1)),$(if $(filter top_test_%,$(1)),$(PD_BEAMS_top_test)),$(PD_BEAMS))
pd_params = $(if $(filter top top_test_% $(PD_BEAM_UNITS),$(1)),MAX_BEAMS=$(call pd_beams,$(1)))
pd_sources = $(PD_RTL) $(filter-out $(PD_RTL),$(wildcard rtl/izs_$(call pd_unit,$(1)).v rtl/izs_$(call pd_unit,$(1))_*.v) \
  $(PD_EXTRA_$(call pd_unit,$(1))))
PD_EXTRA_ingest = rtl/izs_zdm_recip.v

# pd_synthesize: $(1) block. Netlist, reference, stages and reports go to $(PD_BUILD)/synth/$(1).
define pd_synthesize
	@rm -rf $(PD_BUILD)/synth/$(1) && mkdir -p $(PD_BUILD)/synth/$(1)
	@echo "synthesis $(1) ($(call pd_top,$(1)) $(call pd_params,$(1)))"
	@PD_TOP=$(call pd_top,$(1)) PD_PARAMS="$(call pd_params,$(1))" PD_SOURCES="$(call pd_sources,$(1))" \
	  PD_INCLUDE=rtl PD_LIBS="$(PD_CELL_LIBS) $(PD_MACRO_LIBS)" PD_DONT_USE="$(PD_DONT_USE)" \
	  PD_SDC=syn/izs_top.sdc PD_OUT=$(PD_BUILD)/synth/$(1) PD_THREADS=$(PD_THREADS) PD_KEEP="$(PD_KEEP_$(1))" \
	  $(GATESYN) tools/synth.tcl > $(PD_BUILD)/synth/$(1)/synth.log 2>&1 || \
	  { grep -E 'ERROR|Error' $(PD_BUILD)/synth/$(1)/synth.log | head -n 20; \
	    echo "FAIL synthesis $(1) ($(PD_BUILD)/synth/$(1)/synth.log)"; exit 1; }
endef

.PHONY: synth pnr pd-check-tools pd-top-test-synth pd-top-test pd-top-test-vl pd-top-vl-libs

pd-check-tools:
	@for tool in $(GATESYN) $(LAYPNR) $(EQCHECK) $(POPPY) python3; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; done
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "missing flow: FLOW_HOME=$(FLOW_HOME)"; exit 1; }

# SYNTHESIS
# The whole design at full size. Fails on negative setup slack and on a memory over 4,096 bits
# that was built from flops.
synth: pd-check-tools
	$(call pd_synthesize,top)
	@python3 tools/pnr_figures.py synth $(PD_BUILD)/synth/top > $(PD_BUILD)/synth/top/summary.txt; \
	  rc=$$?; cat $(PD_BUILD)/synth/top/summary.txt; exit $$rc

pd-synth-%: pd-check-tools
	$(call pd_synthesize,$*)

# LAYOUT
# Each make call of the flow redoes every stage, so the block folder is removed first. A run
# that passes PD_TIMEOUT seconds, or PD_TIMEOUT_<block> where that is set, is stopped and fails,
# because a stalled global placement otherwise runs for hours. The units past 80,000 cells took
# some 45 minutes to reach detailed routing on a shared machine, so they get twice the time.
PD_TIMEOUT ?= 2700
PD_TIMEOUT_tree1 ?= 5400
PD_TIMEOUT_tree2 ?= 5400
PD_TIMEOUT_detrend ?= 5400
PD_TIMEOUT_boxcar ?= 5400
PD_TIMEOUT_cand ?= 5400
pd_timeout = $(or $(PD_TIMEOUT_$(1)),$(PD_TIMEOUT))

pd-layout-%: pd-synth-%
	@rm -rf $(PD_BUILD)/pnr/$* && mkdir -p $(PD_BUILD)/pnr/$*
	@echo "$$(git rev-parse --short HEAD)$$(git diff --quiet HEAD -- rtl syn tools || echo -dirty)" \
	  > $(PD_BUILD)/pnr/$*/commit
	@echo "layout $* (flow log $(PD_BUILD)/pnr/$*/flow.log)"
	@start=$$(date +%s); timeout $(call pd_timeout,$*) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) DESIGN_NAME=$(call pd_top,$*) DESIGN_NICKNAME=$* \
	  WORK_HOME=$(abspath $(PD_BUILD)/pnr/$*) \
	  SYNTH_NETLIST_FILES=$(abspath $(PD_BUILD)/synth/$*/netlist.v) \
	  OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PD_THREADS) \
	  finish > $(PD_BUILD)/pnr/$*/flow.log 2>&1; rc=$$?; \
	  echo "$$(( $$(date +%s) - start ))" > $(PD_BUILD)/pnr/$*/seconds; \
	  if [ $$rc -eq 124 ]; then tail -n 10 $(PD_BUILD)/pnr/$*/flow.log; \
	    echo "FAIL layout $* (stopped after $(call pd_timeout,$*) s)"; exit 1; \
	  elif [ $$rc -ne 0 ]; then tail -n 30 $(PD_BUILD)/pnr/$*/flow.log; \
	    echo "FAIL layout $*"; exit 1; fi

# EQUIVALENCE
# eqcheck refuses inputs in its working folder, so each job gets its inputs one folder below
# it. A job gets PD_EQ_WALL seconds, or PD_EQ_WALL_<block>, on PD_EQ_THREADS threads. Only
# exit 0 of every job passes, and exit_code of the block holds 0 or the first other status.
#
# A block of PD_EQ_CUT is proved in two links, because the direct job gave no answer on
# izs_ingest and izs_tree1 within 3,600 s, and on the six-pass izs_cand within 1,215 s. The
# routed netlist is compared with the synthesized one register by register (job "routed").
# The synthesized netlist is compared with the
# reference after tools/eq_cut.py has cut the registers out of both along the register record
# of synthesis, which leaves a comparison without state (job "synth"). Every other block runs
# the direct job: the routed netlist against the reference in mode replace, with the stages of
# synthesis as hints.
PD_EQ_WALL ?= 1200
PD_EQ_THREADS ?= 2
PD_EQ_CUT ?= ingest tree1 cand
# The cut job of izs_ingest took 1,791 s on one thread with the machine loaded to 18.
PD_EQ_WALL_ingest ?= 3600
PD_EQ_TIMER ?= /usr/bin/time
pd_eq_wall = $(or $(PD_EQ_WALL_$(1)),$(PD_EQ_WALL))

# pd_eq_job: $(1) block, $(2) job folder, $(3) job template
define pd_eq_job
	@sed -e 's|@TOP@|$(call pd_top,$(1))|g' -e 's|@LIBS@|$(foreach lib,$(PD_CELL_LIBS) $(PD_MACRO_LIBS),"$(lib)",)|' \
	  -e 's|,\]|]|' -e 's|@WALL@|$(call pd_eq_wall,$(1))|' -e 's|@THREADS@|$(PD_EQ_THREADS)|' \
	  $(3) > $(2)/job.yaml
	@echo "equivalence $(1) (log $(2)/eqcheck.log)"
	@cd $(2) && $(PD_EQ_TIMER) -f '%e s %M KB' -o time.txt $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; \
	  echo $$? > exit_code; echo "eqcheck $(1) exit $$(cat exit_code), $$(cat time.txt)"
endef

pd_eq_dir = $(PD_BUILD)/eq/$(1)
pd_eq_routed = $(PD_BUILD)/pnr/$(1)/results/asap7/$(1)/base/6_final.v

pd-eq-%:
	@rm -rf $(call pd_eq_dir,$*) && mkdir -p $(call pd_eq_dir,$*)
	@$(PD_MAKE) -k $(if $(filter $*,$(PD_EQ_CUT)),pd-eq-routed-$* pd-eq-synth-$*,pd-eq-direct-$*) || true
	@codes="$(foreach job,$(if $(filter $*,$(PD_EQ_CUT)),routed synth,direct),$$(cat $(call pd_eq_dir,$*)/$(job)/exit_code 2>/dev/null || echo 5))"; \
	  code=0; for each in $$codes; do [ $$code -ne 0 ] || code=$$each; done; \
	  echo $$code > $(call pd_eq_dir,$*)/exit_code; echo "equivalence $* exit $$code ($$codes)"

pd-eq-direct-%:
	@mkdir -p $(call pd_eq_dir,$*)/direct/in
	@cp $(PD_BUILD)/synth/$*/ref.v $(PD_BUILD)/synth/$*/ref.v.boxes $(call pd_eq_dir,$*)/direct/in/
	@cp $(call pd_eq_routed,$*) $(call pd_eq_dir,$*)/direct/in/routed.v
	@cp -r $(PD_BUILD)/synth/$*/stages $(call pd_eq_dir,$*)/direct/in/stages
	$(call pd_eq_job,$*,$(call pd_eq_dir,$*)/direct,tools/eqcheck_job.yaml)

pd-eq-routed-%:
	@mkdir -p $(call pd_eq_dir,$*)/routed/in
	@cp $(PD_BUILD)/synth/$*/netlist.v $(call pd_eq_dir,$*)/routed/in/synth.v
	@cp $(call pd_eq_routed,$*) $(call pd_eq_dir,$*)/routed/in/routed.v
	$(call pd_eq_job,$*,$(call pd_eq_dir,$*)/routed,tools/eqcheck_paired.yaml)

pd-eq-synth-%:
	@mkdir -p $(call pd_eq_dir,$*)/synth/in
	@cp $(PD_BUILD)/synth/$*/ref.v.boxes $(call pd_eq_dir,$*)/synth/in/
	@python3 tools/eq_cut.py $(PD_BUILD)/synth/$*/stages/ladder.txt $(PD_BUILD)/synth/$*/ref.v \
	  $(PD_BUILD)/synth/$*/netlist.v $(call pd_top,$*) $(call pd_eq_dir,$*)/synth/in/golden.v \
	  $(call pd_eq_dir,$*)/synth/in/candidate.v $(PD_BUILD)/synth/$*/stages \
	  $(call pd_eq_dir,$*)/synth/in/stages > $(call pd_eq_dir,$*)/synth/cut.log 2>&1 || \
	  { cat $(call pd_eq_dir,$*)/synth/cut.log; echo 5 > $(call pd_eq_dir,$*)/synth/exit_code; exit 1; }
	$(call pd_eq_job,$*,$(call pd_eq_dir,$*)/synth,tools/eqcheck_cut.yaml)

pd-block-%: pd-layout-%
	@$(PD_MAKE) pd-eq-$*

# NETLIST SIMULATION
# Both targets below run the netlist that make pnr laid out, so neither synthesizes again.

# A block's netlist from unknown register values with the kit's cell models. Every control
# output must be known after the reset. A one-bit output is a control unless PD_PAYLOAD_<unit>
# names it, and a name goes there only when a strobe of its own bundle qualifies it. Buses are
# payload. skid, fifo and regs have no one-bit payload.

# tc_* under tc_valid, jd_any_live under jd_valid
PD_PAYLOAD_sched = tc_last_tile tc_cold jd_any_live

# rf_last_tile under rf_valid, f_half under f_valid, td_* under f_done, cr_* under cr_valid
PD_PAYLOAD_rdma = rf_last_tile f_half td_last_tile td_rd_err cr_err cr_cold

# wb_* under wb_valid (wb_start_valid is a field of the event, not a strobe), fence_err under
# fence_valid, m_axi_wlast under m_axi_wvalid
PD_PAYLOAD_wdma = wb_kind wb_start_valid wb_start_cfg wb_any_live wb_wr_err fence_err m_axi_wlast

# under ing_valid
PD_PAYLOAD_ingest = ing_last ing_close

# under scr_valid
PD_PAYLOAD_scrunch = scr_last scr_start scr_start_cfg scr_close scr_close_any

# under t1_valid
PD_PAYLOAD_tree1 = t1_half t1_last t1_start t1_start_cfg t1_close t1_close_any

# under l2_valid
PD_PAYLOAD_tree2 = l2_first l2_last l2_rd_err l2_last_tile

# dt_jd_any_live under dt_jd_valid, dt_cw_drop under dt_cw_valid, the rest under dt_valid
PD_PAYLOAD_detrend = dt_jd_any_live dt_first dt_last dt_last_tile dt_job_first dt_rd_err dt_cold dt_cw_drop

# cw_last under cw_valid, bx_jd_any_live under bx_jd_valid, the rest under bx_valid
PD_PAYLOAD_boxcar = cw_last bx_jd_any_live bx_first bx_last bx_last_tile bx_job_first bx_rd_err bx_cold

# under m_axis_cand_tvalid
PD_PAYLOAD_cand = m_axis_cand_tlast

pd-reset-%:
	@rm -f $(PD_BUILD)/sim/$*/reset.result && mkdir -p $(PD_BUILD)/sim/$*
	@python3 tools/pnr_gate_tb.py reset $(PD_BUILD)/synth/$*/netlist.v $(call pd_top,$*) \
	  $(PD_PAYLOAD_$*) > $(PD_BUILD)/sim/$*/tb_reset.sv || \
	  { echo FAIL > $(PD_BUILD)/sim/$*/reset.result; echo "FAIL netlist reset $* (no testbench)"; exit 1; }
	@$(POPPY) sim -nospecify --top tb_reset $(PD_BUILD)/sim/$*/tb_reset.sv \
	  $(PD_BUILD)/synth/$*/netlist.v $(PD_CELL_MODELS) $(wildcard rtl/macros/*.v) \
	  > $(PD_BUILD)/sim/$*/reset.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $(PD_BUILD)/sim/$*/reset.log; then \
	    echo PASS > $(PD_BUILD)/sim/$*/reset.result; echo "PASS netlist reset $*"; \
	  else echo FAIL > $(PD_BUILD)/sim/$*/reset.result; \
	    echo "FAIL netlist reset $* (rc $$rc, $(PD_BUILD)/sim/$*/reset.log)"; fi

# The unit test of PD_NETLIST_TEST on its synthesized netlist. The netlist's top is renamed and
# wrapped in a module with the RTL's name and parameters. The checker is left out, because it
# binds to signals inside the RTL.
PD_GATE_DIR = $(PD_BUILD)/sim/$(PD_NETLIST_TEST)
PD_TEST_FILES = $(filter dv/%,$(filter-out dv/checkers/%,$(shell cat dv/unit/$(PD_NETLIST_TEST)/files.f)))

pd-netlist-test:
	@rm -f $(PD_BUILD)/sim/netlist_test.result && mkdir -p $(PD_GATE_DIR)
	@sed -e 's/^module $(call pd_top,$(PD_NETLIST_TEST))(/module $(call pd_top,$(PD_NETLIST_TEST))_gates(/' \
	  $(PD_BUILD)/synth/$(PD_NETLIST_TEST)/netlist.v > $(PD_GATE_DIR)/gates.v
	@python3 tools/pnr_gate_tb.py shim $(PD_BUILD)/synth/$(PD_NETLIST_TEST)/netlist.v \
	  $(call pd_top,$(PD_NETLIST_TEST)) $(call pd_params,$(PD_NETLIST_TEST)) > $(PD_GATE_DIR)/shim.v
	@echo "netlist test $(PD_NETLIST_TEST_NAME) (log $(PD_GATE_DIR)/netlist_test.log)"
	@$(POPPY) sim -nospecify +incdir+rtl --top $(PD_TEST_TOP) --seed $(SEED) +SEED=$(SEED) \
	  $(PD_TEST_PLUSARGS) $(PD_GATE_DIR)/shim.v $(PD_GATE_DIR)/gates.v $(PD_CELL_MODELS) \
	  $(wildcard rtl/macros/*.v) $(PD_TEST_FILES) > $(PD_GATE_DIR)/netlist_test.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $(PD_GATE_DIR)/netlist_test.log; then \
	    echo "PASS $(PD_NETLIST_TEST_NAME)" > $(PD_BUILD)/sim/netlist_test.result; \
	  else echo "FAIL $(PD_NETLIST_TEST_NAME) rc $$rc" > $(PD_BUILD)/sim/netlist_test.result; fi; \
	  cat $(PD_BUILD)/sim/netlist_test.result

# SIGN-OFF
# Every block is laid out and checked even after a failure, and the summary decides. Results of
# an earlier run are removed first, so a step that does not run leaves no result.
# PD_JOBS blocks run at once, each on PD_THREADS threads.
PD_JOBS ?= 1

# The netlist unit test and the netlist top-level test run after the blocks when
# PD_NETLIST_TESTS is 1. That is the default of a plain make pnr, and the summary then needs
# their results. A call that names PD_BLOCKS runs only those blocks, and its summary says that
# the netlist tests were not part of it (make pnr PD_BLOCKS= PD_NETLIST_TESTS=1 runs them alone).
PD_NETLIST_TESTS ?= $(if $(filter command line,$(origin PD_BLOCKS)),0,1)

# Each call writes its own summary, so calls for different blocks can run side by side.
pd_space := $(subst ,, )
PD_SUMMARY ?= $(PD_BUILD)/pnr_summary$(if $(filter command line,$(origin PD_BLOCKS)),_$(or $(subst $(pd_space),_,$(strip $(PD_BLOCKS))),netlist)).txt

pnr: pd-check-tools
	@mkdir -p $(PD_BUILD)
	@$(if $(strip $(PD_BLOCKS)),printf '%s\n' $(PD_BLOCKS) | xargs -P $(PD_JOBS) -I BLOCK sh -c '\
	  rm -rf $(PD_BUILD)/pnr/BLOCK $(PD_BUILD)/eq/BLOCK $(PD_BUILD)/sim/BLOCK; \
	  $(PD_MAKE) pd-block-BLOCK || echo "FAIL block BLOCK"; \
	  $(PD_MAKE) pd-reset-BLOCK || true',true)
ifeq ($(PD_NETLIST_TESTS),1)
	@$(PD_MAKE) pd-netlist-test || true
	@rm -f $(PD_TOP_DIR)/top_test.result
	@$(PD_MAKE) pd-top-test-synth && $(PD_MAKE) pd-top-test || true
endif
	@python3 tools/pnr_figures.py pnr $(PD_BUILD) $(if $(filter 1,$(PD_NETLIST_TESTS)),--netlist-tests) \
	  $(PD_BLOCKS) > $(PD_SUMMARY); rc=$$?; cat $(PD_SUMMARY); exit $$rc

# TOP-LEVEL TEST ON A NETLIST
# izs_top holds no logic of its own, only the nets between its eleven units. Each unit is
# synthesized alone at the testbench's size (block top_test_UNIT), and the netlists take the
# place of the units' RTL under the RTL of izs_top. The nets between the units keep their names,
# so the testbench's level-2 monitor and event watch bind as they do in the RTL test. One
# synthesis of the whole top with the units kept took over 4 GB and was stopped for memory on
# the shared machine, where a unit alone takes far less. The shim of a unit has the RTL's name
# and parameter, so the watches bound to izs_regs and izs_ingest bind to its ports. The
# invariant checker and the unit checkers bind to nets inside the units and are left out.
PD_BEAMS_top_test ?= 8
PD_TOP_UNITS ?= regs ingest scrunch tree1 wdma sched rdma tree2 detrend boxcar cand
PD_TOP_TEST_NAME ?= top_pass0
PD_TOP_TEST_PLUSARGS ?= +TEST=pass0 +BEAMS=1
PD_TOP_DIR = $(PD_BUILD)/sim/top_test
PD_TOP_TB_FILES = $(filter-out dv/tb/izs_invariants.sv dv/checkers/%,$(filter dv/%,$(shell cat $(TB_F))))

pd-top-test-synth: $(addprefix pd-synth-top_test_,$(PD_TOP_UNITS))

# pd_top_shims: each unit's netlist with its top renamed, and the shim that holds it.
define pd_top_shims
	@for unit in $(PD_TOP_UNITS); do \
	  netlist=$(PD_BUILD)/synth/top_test_$$unit/netlist.v; \
	  sed -e "s/^module izs_$$unit(/module izs_$${unit}_gates(/" $$netlist > $(PD_TOP_DIR)/$${unit}_gates.v && \
	  python3 tools/pnr_gate_tb.py shim $$netlist izs_$$unit MAX_BEAMS=$(PD_BEAMS_top_test) \
	    > $(PD_TOP_DIR)/$${unit}_shim.v || exit 1; \
	done
endef

pd-top-test:
	@rm -f $(PD_TOP_DIR)/top_test.result && mkdir -p $(PD_TOP_DIR)
	$(pd_top_shims)
	@echo "netlist test $(PD_TOP_TEST_NAME) (log $(PD_TOP_DIR)/top_test.log)"
	@start=$$(date +%s); $(POPPY) sim -nospecify +incdir+rtl +incdir+dv/tb \
	  +define+IZS_TB_MAX_BEAMS=$(PD_BEAMS_top_test) --top tb_top --seed $(SEED) +SEED=$(SEED) \
	  $(call sim_random_state,$(TOP)) $(PD_TOP_TEST_PLUSARGS) rtl/$(TOP).v \
	  $(foreach unit,$(PD_TOP_UNITS),$(PD_TOP_DIR)/$(unit)_shim.v $(PD_TOP_DIR)/$(unit)_gates.v) \
	  $(PD_CELL_MODELS) $(wildcard rtl/macros/*.v) $(PD_TOP_TB_FILES) > $(PD_TOP_DIR)/top_test.log 2>&1; \
	  rc=$$?; seconds=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $(PD_TOP_DIR)/top_test.log; then \
	    echo "PASS $(PD_TOP_TEST_NAME) $$seconds s" > $(PD_TOP_DIR)/top_test.result; \
	  else echo "FAIL $(PD_TOP_TEST_NAME) rc $$rc $$seconds s" > $(PD_TOP_DIR)/top_test.result; fi; \
	  cat $(PD_TOP_DIR)/top_test.result

# The same test under Verilator 5.052, from a random two-state start drawn from SEED. One
# Verilator run over all eleven netlists took 5.9 GB before elaboration, so each netlist is made
# alone into a library (--lib-create, whose wrapper keeps the name izs_UNIT_gates) and the
# testbench build links the eleven. The flip-flops come from the platform's dff.v instead of its SEQ file,
# because the table primitives there wait on an edge of a timing notifier in each of the
# 222,000 flip-flops, which more than doubled the C++ of a unit. The netlists hold no other
# sequential cell, so a cell that dff.v lacks stops the build.
PD_VL_DIR = $(PD_TOP_DIR)/vl
# Units are verilated one at a time in PD_VL_ORDER, and the C++ of one compiles beside the
# Verilator run of the next (make -j2). A unit of PD_VL_AFTER_<unit> must be compiled before the
# Verilator run of that unit starts, which keeps the two jobs together near 5 GB: Verilator took
# 4.9 GB on izs_cand, 4.5 GB on izs_boxcar and 3.7 GB on izs_tree1, and the C++ of izs_cand,
# izs_boxcar and izs_detrend took 1.2, 1.4 and 1.0 GB at -O1.
PD_VL_ORDER ?= regs rdma scrunch sched wdma cand tree2 ingest boxcar tree1 detrend
PD_VL_AFTER_cand ?= regs rdma scrunch sched wdma
PD_VL_AFTER_boxcar ?= cand
PD_VL_TIMER ?= /usr/bin/time
# Plusargs that only print, such as +VERBOSE, which logs each job as it is released.
PD_VL_RUN_ARGS ?=
# Start of every variable: 2 draws it from SEED. 0 sets it to zero, which in the flip-flops of
# dff.v (QN) starts each register of a netlist at 1, so it is no shared start with the RTL.
PD_VL_RESET ?= 2
PD_VL_CELL_MODELS = $(filter-out %_SEQ_RVT_TT_220101.v,$(wildcard $(PD_PLATFORM)/verilog/stdcell/*RVT*.v)) \
  $(PD_PLATFORM)/verilog/stdcell/dff.v $(PD_PLATFORM)/verilog/stdcell/empty.v
# The unit checkers bind to nets inside the units, as the invariant checker does, and are left
# out (izs_cand_chk reads u_out.out_tag_reg).
PD_VL_TB_FILES = $(filter-out dv/checkers/%,$(PD_TOP_TB_FILES))
PD_VL_OPTIONS = --timing -Wno-fatal --x-initial unique --x-assign unique --output-split 20000 \
  --output-split-cfuncs 2000
# izs_cand is verilated without the split of functions, which is how it stayed within 4.9 GB.
PD_VL_OPTIONS_cand = $(filter-out --output-split-cfuncs 2000,$(PD_VL_OPTIONS))
pd_vl_options = $(or $(PD_VL_OPTIONS_$(1)),$(PD_VL_OPTIONS))

# The C++ of the libraries is compiled at -O1, and the code that runs once (OPT_SLOW) at -O0.
# Alone on random inputs (pd-vl-rate-UNIT), izs_scrunch ran 3.6 times and izs_tree2 2.8 times as
# fast at -O1 as at -O0, and -O2 or -Os gained nothing on izs_scrunch beyond the spread of
# repeated runs. With OPT_SLOW at -O0 the compile took as long as at -O0 throughout on
# izs_scrunch and 1.5 times as long on izs_tree2.
PD_VL_OPT ?= -O1
PD_VL_OPT_SLOW ?= -O0
pd_vl_opt = $(or $(PD_VL_OPT_$(1)),$(PD_VL_OPT))

# pd_vl_rules: $(1) unit, $(2) the unit verilated before it. A library is made again only when
# its netlist or a model is newer, or when its options differ from those in its file opt, so a
# later run of pd-top-test-vl reuses the others. The objects are removed first, because make
# would keep those of the old options.
pd_vl_opt_changed = $(filter-out $(shell cat $(PD_VL_DIR)/$(1)/opt 2>/dev/null),$(call pd_vl_opt,$(1))/$(PD_VL_OPT_SLOW))

# A unit of PD_VL_LARGE is verilated only once the machine has PD_VL_FREE_GB available, because
# the out-of-memory handler stops other jobs, not this one.
PD_VL_LARGE ?= cand boxcar tree1 detrend tree2
PD_VL_FREE_GB ?= 8

define pd_vl_rules
$(PD_VL_DIR)/$(1)/verilated: $(PD_BUILD)/synth/top_test_$(1)/netlist.v $(wildcard rtl/macros/*.v) \
  | $(if $(2),$(PD_VL_DIR)/$(2)/verilated) \
  $(foreach unit,$(PD_VL_AFTER_$(1)),$(PD_VL_DIR)/$(unit)/libizs_$(unit)_gates.a)
	@rm -rf $(PD_VL_DIR)/$(1) && mkdir -p $(PD_VL_DIR)/$(1)
	$(if $(filter $(1),$(PD_VL_LARGE)),@while [ $$$$(free -g | awk '/^Mem/ {print $$$$7}') -lt $(PD_VL_FREE_GB) ]; do \
	  echo "$(1) waits for $(PD_VL_FREE_GB) GB available"; sleep 60; done)
	@sed -e 's/^module izs_$(1)(/module izs_$(1)_gates(/' $$< > $(PD_VL_DIR)/$(1)/gates.v
	@$(PD_VL_TIMER) -f '%e s %M KB' -o $(PD_VL_DIR)/$(1)/verilator.time \
	  verilator --cc $(call pd_vl_options,$(1)) --lib-create izs_$(1)_gates --top-module izs_$(1)_gates \
	  -Mdir $(PD_VL_DIR)/$(1) $(PD_VL_DIR)/$(1)/gates.v $(PD_VL_CELL_MODELS) $(wildcard rtl/macros/*.v) \
	  > $(PD_VL_DIR)/$(1)/verilator.log 2>&1 || \
	  { echo "FAIL Verilator $(1) ($(PD_VL_DIR)/$(1)/verilator.log)"; exit 1; }
	@touch $$@ && echo "verilated $(1) in $$$$(cat $(PD_VL_DIR)/$(1)/verilator.time)"

$(PD_VL_DIR)/$(1)/libizs_$(1)_gates.a: $(PD_VL_DIR)/$(1)/verilated $(if $(call pd_vl_opt_changed,$(1)),pd-vl-force)
	@rm -f $(PD_VL_DIR)/$(1)/*.o $(PD_VL_DIR)/$(1)/*.gch $(PD_VL_DIR)/$(1)/opt
	@$(PD_VL_TIMER) -f '%e s %M KB' -o $(PD_VL_DIR)/$(1)/make.time \
	  $(MAKE) --no-print-directory -C $(PD_VL_DIR)/$(1) -f Vizs_$(1)_gates.mk \
	  OPT_FAST=$(call pd_vl_opt,$(1)) OPT_SLOW=$(PD_VL_OPT_SLOW) \
	  > $(PD_VL_DIR)/$(1)/make.log 2>&1 || { echo "FAIL C++ of $(1) ($(PD_VL_DIR)/$(1)/make.log)"; exit 1; }
	@echo "$(call pd_vl_opt,$(1))/$(PD_VL_OPT_SLOW)" > $(PD_VL_DIR)/$(1)/opt
	@echo "compiled $(1) at $(call pd_vl_opt,$(1)) in $$$$(cat $(PD_VL_DIR)/$(1)/make.time)"
endef
$(foreach unit,$(PD_VL_ORDER),$(eval $(call pd_vl_rules,$(unit),$(lastword $(pd_vl_before)))) \
  $(eval pd_vl_before += $(unit)))

.PHONY: pd-vl-force
pd-vl-force:

pd-top-vl-libs: $(foreach unit,$(PD_VL_ORDER),$(PD_VL_DIR)/$(unit)/libizs_$(unit)_gates.a)

# pd-top-vl-build makes the libraries and the testbench. pd-top-vl-run runs the build as it
# stands, so several tests or seeds can run on one build, each with its own log and result
# (PD_VL_RESULT).
PD_VL_RESULT = $(PD_TOP_DIR)/$(PD_TOP_TEST_NAME)_vl

.PHONY: pd-top-vl-build pd-top-vl-run pd-top-test-vl-short pd-top-rtl pd-top-rtl-vl

pd-top-vl-build:
	@rm -rf $(PD_VL_DIR)/top && mkdir -p $(PD_VL_DIR)
	$(pd_top_shims)
	@start=$$(date +%s); $(PD_MAKE) -j2 pd-top-vl-libs || { echo "FAIL libraries"; exit 1; }; \
	  echo "libraries built in $$(( $$(date +%s) - start )) s"
	@echo "Verilator build of tb_top (log $(PD_VL_DIR)/top/build.log)"
	@mkdir -p $(PD_VL_DIR)/top && $(PD_VL_TIMER) -f '%e s %M KB' -o $(PD_VL_DIR)/top/build.time \
	  verilator --binary --assert $(PD_VL_OPTIONS) --build-jobs 2 -MAKEFLAGS OPT_FAST=-O1 \
	  +incdir+rtl +incdir+dv/tb +define+IZS_TB_MAX_BEAMS=$(PD_BEAMS_top_test) --top-module tb_top \
	  -Mdir $(PD_VL_DIR)/top -o sim rtl/$(TOP).v \
	  $(foreach unit,$(PD_TOP_UNITS),$(PD_TOP_DIR)/$(unit)_shim.v $(PD_VL_DIR)/$(unit)/izs_$(unit)_gates.sv \
	    $(abspath $(PD_VL_DIR)/$(unit)/libizs_$(unit)_gates.a)) \
	  $(PD_VL_TB_FILES) > $(PD_VL_DIR)/top/build.log 2>&1 || { echo "FAIL build of tb_top"; exit 1; }
	@echo "built in $$(cat $(PD_VL_DIR)/top/build.time)"

pd-top-vl-run:
	@rm -f $(PD_VL_RESULT).result
	@test -x $(PD_VL_DIR)/top/sim || { echo "FAIL $(PD_TOP_TEST_NAME) (no build)" > $(PD_VL_RESULT).result; \
	  cat $(PD_VL_RESULT).result; exit 1; }
	@echo "netlist test $(PD_TOP_TEST_NAME) (log $(PD_VL_RESULT).log)"
	@start=$$(date +%s); $(PD_VL_TIMER) -f '%e s %M KB' -o $(PD_VL_RESULT).time \
	  stdbuf -oL $(PD_VL_DIR)/top/sim +verilator+seed+$(SEED) +verilator+rand+reset+$(PD_VL_RESET) +SEED=$(SEED) \
	  $(PD_TOP_TEST_PLUSARGS) $(PD_VL_RUN_ARGS) > $(PD_VL_RESULT).log 2>&1; \
	  rc=$$?; seconds=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $(PD_VL_RESULT).log; then \
	    echo "PASS $(PD_TOP_TEST_NAME) $$seconds s" > $(PD_VL_RESULT).result; \
	  else echo "FAIL $(PD_TOP_TEST_NAME) rc $$rc $$seconds s" > $(PD_VL_RESULT).result; fi; \
	  cat $(PD_VL_RESULT).result; echo "run took $$(cat $(PD_VL_RESULT).time)"

pd-top-test-vl:
	@rm -f $(PD_VL_RESULT).result
	@$(PD_MAKE) pd-top-vl-build || { echo "FAIL $(PD_TOP_TEST_NAME) build" > $(PD_VL_RESULT).result; \
	  cat $(PD_VL_RESULT).result; exit 1; }
	@$(PD_MAKE) pd-top-vl-run

# One unit's library alone on random inputs, which gives the run rate of its C++ at the option
# it was compiled with. A cycle here has one change of the inputs and two clock edges, so it
# evaluates the library less often than a cycle of the top-level test does.
PD_VL_RATE_CYCLES ?= 20000

pd-vl-rate-%:
	@$(PD_MAKE) $(PD_VL_DIR)/$*/libizs_$*_gates.a
	@dir=$(PD_VL_DIR)/$*/rate; rm -rf $$dir && mkdir -p $$dir && \
	  python3 tools/pnr_gate_tb.py rate $(PD_BUILD)/synth/top_test_$*/netlist.v izs_$* > $$dir/tb_rate.sv && \
	  $(PD_VL_TIMER) -f '%e s %M KB' -o $$dir/build.time \
	  verilator --binary $(PD_VL_OPTIONS) -MAKEFLAGS OPT_FAST=-O1 --top-module tb_rate -Mdir $$dir/obj -o sim \
	    $$dir/tb_rate.sv $(PD_VL_DIR)/$*/izs_$*_gates.sv $(abspath $(PD_VL_DIR)/$*/libizs_$*_gates.a) \
	    > $$dir/build.log 2>&1 || { echo "FAIL rate bench $* build ($$dir/build.log)"; exit 1; }; \
	  stdbuf -oL $$dir/obj/sim +verilator+seed+$(SEED) +verilator+rand+reset+$(PD_VL_RESET) \
	    +CYCLES=$(PD_VL_RATE_CYCLES) 2>&1 | while IFS= read -r line; do echo "$$(date +%s.%N) $$line"; done \
	    > $$dir/run.log; \
	  awk -v unit=$* -v opt="$$(cat $(PD_VL_DIR)/$*/opt 2>/dev/null)" -v cycles=$(PD_VL_RATE_CYCLES) \
	    '/rate: reset done/ {start = $$1} /rate: [0-9]+ cycles done/ {end = $$1} \
	    END {if (start == "" || end == "") {print "FAIL rate " unit " (no end in the log)"; exit 1} \
	    printf "rate %s at %s: %.3f ms a cycle, %d cycles in %.1f s\n", unit, opt, 1000 * (end - start) / cycles, \
	    cycles, end - start}' $$dir/run.log > $$dir/result; rc=$$?; cat $$dir/result; exit $$rc

# The shorter form of the test for the netlists: top_pass0 stopped after 300 frames, whose stop
# closes block 0 as a job that runs through every unit to its candidates.
pd-top-test-vl-short:
	@$(PD_MAKE) pd-top-test-vl PD_TOP_TEST_NAME=top_pass0_300 PD_TOP_TEST_PLUSARGS="$(PD_TOP_TEST_PLUSARGS) +FRAMES=300"

# The RTL of the same test in the simulator, with the size, files, plusargs and random start of
# pd-top-test.
pd-top-rtl:
	@rm -f $(PD_TOP_DIR)/top_rtl.result && mkdir -p $(PD_TOP_DIR)
	@echo "RTL test $(PD_TOP_TEST_NAME) (log $(PD_TOP_DIR)/top_rtl.log)"
	@start=$$(date +%s); $(PD_VL_TIMER) -f '%e s %M KB' -o $(PD_TOP_DIR)/top_rtl.time \
	  $(POPPY) sim -nospecify +incdir+rtl +incdir+dv/tb \
	  +define+IZS_TB_MAX_BEAMS=$(PD_BEAMS_top_test) --top tb_top --seed $(SEED) +SEED=$(SEED) \
	  $(call sim_random_state,$(TOP)) $(PD_TOP_TEST_PLUSARGS) $(PD_VL_RUN_ARGS) $(PD_RTL) \
	  $(wildcard rtl/macros/*.v) $(PD_TOP_TB_FILES) > $(PD_TOP_DIR)/top_rtl.log 2>&1; \
	  rc=$$?; seconds=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $(PD_TOP_DIR)/top_rtl.log; then \
	    echo "PASS $(PD_TOP_TEST_NAME) RTL $$seconds s" > $(PD_TOP_DIR)/top_rtl.result; \
	  else echo "FAIL $(PD_TOP_TEST_NAME) RTL rc $$rc $$seconds s" > $(PD_TOP_DIR)/top_rtl.result; fi; \
	  cat $(PD_TOP_DIR)/top_rtl.result; echo "run took $$(cat $(PD_TOP_DIR)/top_rtl.time)"

# The RTL of the same test, built and run exactly as pd-top-test-vl builds and runs the
# netlists: the same options, size, testbench files, plusargs and random start. A fault of the
# RTL at this size or under this start shows here without a netlist.
PD_VL_RTL_DIR = $(PD_TOP_DIR)/vl_rtl

pd-top-rtl-vl:
	@rm -rf $(PD_TOP_DIR)/top_rtl_vl.result && mkdir -p $(PD_VL_RTL_DIR)
	@echo "Verilator build of tb_top on the RTL (log $(PD_VL_RTL_DIR)/build.log)"
	@$(PD_VL_TIMER) -f '%e s %M KB' -o $(PD_VL_RTL_DIR)/build.time \
	  verilator --binary --assert $(PD_VL_OPTIONS) --build-jobs 2 -MAKEFLAGS OPT_FAST=-O1 \
	  +incdir+rtl +incdir+dv/tb +define+IZS_TB_MAX_BEAMS=$(PD_BEAMS_top_test) --top-module tb_top \
	  -Mdir $(PD_VL_RTL_DIR) -o sim $(PD_RTL) $(wildcard rtl/macros/*.v) $(PD_VL_TB_FILES) \
	  > $(PD_VL_RTL_DIR)/build.log 2>&1 || \
	  { echo "FAIL $(PD_TOP_TEST_NAME) RTL build" > $(PD_TOP_DIR)/top_rtl_vl.result; \
	    cat $(PD_TOP_DIR)/top_rtl_vl.result; exit 1; }
	@echo "built in $$(cat $(PD_VL_RTL_DIR)/build.time); RTL test $(PD_TOP_TEST_NAME) (log $(PD_TOP_DIR)/top_rtl_vl.log)"
	@start=$$(date +%s); $(PD_VL_TIMER) -f '%e s %M KB' -o $(PD_VL_RTL_DIR)/run.time \
	  stdbuf -oL $(PD_VL_RTL_DIR)/sim +verilator+seed+$(SEED) +verilator+rand+reset+$(PD_VL_RESET) +SEED=$(SEED) \
	  $(PD_TOP_TEST_PLUSARGS) $(PD_VL_RUN_ARGS) > $(PD_TOP_DIR)/top_rtl_vl.log 2>&1; \
	  rc=$$?; seconds=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $(PD_TOP_DIR)/top_rtl_vl.log; then \
	    echo "PASS $(PD_TOP_TEST_NAME) RTL $$seconds s" > $(PD_TOP_DIR)/top_rtl_vl.result; \
	  else echo "FAIL $(PD_TOP_TEST_NAME) RTL rc $$rc $$seconds s" > $(PD_TOP_DIR)/top_rtl_vl.result; fi; \
	  cat $(PD_TOP_DIR)/top_rtl_vl.result; echo "run took $$(cat $(PD_VL_RTL_DIR)/run.time)"

# LOCKSTEP
# One unit's netlist runs beside its RTL under the RTL top in the top-level test. Both take the
# same inputs, the RTL drives the rest of the design, and every output of the two is compared on
# each falling clock edge after the first reset (pnr_gate_tb.py lockstep). PD_LOCKSTEP_START
# zero starts every register of both at 0, so any mismatch is real. The flip-flops of the netlist
# hold the complement of the register in their table (QN), so their tables start at 1.
# random draws the start from SEED for each copy on its own.
# PD_LOCKSTEP_PAYLOAD_<unit> names one-bit outputs that ride under a strobe. These lists are
# kept apart from PD_PAYLOAD_<unit>, which also names unreset fields of skid and FIFO words,
# so that the lockstep keeps comparing those every cycle.
PD_LOCKSTEP_START ?= zero
PD_LOCKSTEP_DIR = $(PD_TOP_DIR)/lockstep
PD_LOCKSTEP_PAYLOAD_ingest = ing_last
PD_LOCKSTEP_PAYLOAD_scrunch = scr_last
PD_LOCKSTEP_PAYLOAD_tree1 = t1_half t1_last
PD_LOCKSTEP_PAYLOAD_wdma = wb_kind wb_start_valid wb_start_cfg wb_any_live wb_wr_err fence_err m_axi_wlast
PD_LOCKSTEP_PAYLOAD_sched = tc_last_tile tc_cold jd_any_live
PD_LOCKSTEP_PAYLOAD_rdma = rf_last_tile f_half td_last_tile td_rd_err cr_err cr_cold
PD_LOCKSTEP_PAYLOAD_tree2 = l2_first l2_last l2_rd_err l2_last_tile
PD_LOCKSTEP_PAYLOAD_detrend = dt_jd_any_live dt_first dt_last dt_last_tile dt_job_first dt_rd_err dt_cold dt_cw_drop
PD_LOCKSTEP_PAYLOAD_boxcar = cw_last bx_jd_any_live bx_first bx_last bx_last_tile bx_job_first bx_rd_err bx_cold
PD_LOCKSTEP_PAYLOAD_cand = m_axis_cand_tlast
pd_lockstep_start = $(if $(filter zero,$(PD_LOCKSTEP_START)),--x-initial 0 -initreg 1,$(call sim_random_state,$(TOP)))

pd-lockstep-%:
	@rm -rf $(PD_LOCKSTEP_DIR)/$*_$(PD_LOCKSTEP_START) && mkdir -p $(PD_LOCKSTEP_DIR)/$*_$(PD_LOCKSTEP_START)
	@dir=$(PD_LOCKSTEP_DIR)/$*_$(PD_LOCKSTEP_START); netlist=$(PD_BUILD)/synth/top_test_$*/netlist.v; \
	  test -f $$netlist || { echo "FAIL lockstep $* (no netlist $$netlist)"; exit 1; }; \
	  sed -e 's/^module izs_$*(/module izs_$*_gates(/' $$netlist > $$dir/gates.v && \
	  sed -e 's/^module izs_$*\b/module izs_$*_rtl/' rtl/izs_$*.v > $$dir/rtl.v && \
	  python3 tools/pnr_gate_tb.py lockstep $$netlist izs_$* MAX_BEAMS=$(PD_BEAMS_top_test) \
	    $(PD_LOCKSTEP_PAYLOAD_$*) > $$dir/lockstep.sv || exit 1; \
	  echo "lockstep $* from a $(PD_LOCKSTEP_START) start, $(PD_TOP_TEST_NAME) (log $$dir/lockstep.log)"; \
	  start=$$(date +%s); $(PD_VL_TIMER) -f '%e s %M KB' -o $$dir/run.time \
	  $(POPPY) sim -nospecify +incdir+rtl +incdir+dv/tb \
	    +define+IZS_TB_MAX_BEAMS=$(PD_BEAMS_top_test) --top tb_top --seed $(SEED) +SEED=$(SEED) \
	    $(pd_lockstep_start) $(PD_TOP_TEST_PLUSARGS) $(filter-out rtl/izs_$*.v,$(PD_RTL)) $$dir/rtl.v \
	    $$dir/lockstep.sv $$dir/gates.v $(PD_CELL_MODELS) $(wildcard rtl/macros/*.v) $(PD_TOP_TB_FILES) \
	    > $$dir/lockstep.log 2>&1; rc=$$?; seconds=$$(( $$(date +%s) - start )); \
	  grep -E '^LOCKSTEP' $$dir/lockstep.log | head -n 30; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $$dir/lockstep.log && grep -q '^LOCKSTEP PASSED' $$dir/lockstep.log; then \
	    echo "PASS lockstep $* $(PD_LOCKSTEP_START) $$seconds s" > $$dir/result; \
	  else echo "FAIL lockstep $* $(PD_LOCKSTEP_START) rc $$rc $$seconds s" > $$dir/result; fi; \
	  cat $$dir/result; echo "run took $$(cat $$dir/run.time)"

# The same lockstep under Verilator, with the unit's netlist library of pd-top-vl-libs. Its
# flip-flops start from values drawn from SEED, so only a random start is offered.
pd-vl-lockstep-%:
	@$(PD_MAKE) $(PD_VL_DIR)/$*/libizs_$*_gates.a
	@rm -rf $(PD_LOCKSTEP_DIR)/$*_vl && mkdir -p $(PD_LOCKSTEP_DIR)/$*_vl
	@dir=$(PD_LOCKSTEP_DIR)/$*_vl; \
	  sed -e 's/^module izs_$*\b/module izs_$*_rtl/' rtl/izs_$*.v > $$dir/rtl.v && \
	  python3 tools/pnr_gate_tb.py lockstep $(PD_BUILD)/synth/top_test_$*/netlist.v izs_$* \
	    MAX_BEAMS=$(PD_BEAMS_top_test) $(PD_LOCKSTEP_PAYLOAD_$*) > $$dir/lockstep.sv || exit 1; \
	  echo "Verilator build of the $* lockstep (log $$dir/build.log)"; \
	  $(PD_VL_TIMER) -f '%e s %M KB' -o $$dir/build.time \
	  verilator --binary --assert $(PD_VL_OPTIONS) --build-jobs 2 -MAKEFLAGS OPT_FAST=-O1 \
	    +incdir+rtl +incdir+dv/tb +define+IZS_TB_MAX_BEAMS=$(PD_BEAMS_top_test) --top-module tb_top \
	    -Mdir $$dir/obj -o sim $(filter-out rtl/izs_$*.v,$(PD_RTL)) $(wildcard rtl/macros/*.v) $$dir/rtl.v \
	    $$dir/lockstep.sv $(PD_VL_DIR)/$*/izs_$*_gates.sv $(abspath $(PD_VL_DIR)/$*/libizs_$*_gates.a) \
	    $(PD_VL_TB_FILES) > $$dir/build.log 2>&1 || { echo "FAIL lockstep $* vl build" > $$dir/result; \
	    cat $$dir/result; exit 1; }; \
	  echo "built in $$(cat $$dir/build.time); lockstep $* (log $$dir/lockstep.log)"; \
	  start=$$(date +%s); $(PD_VL_TIMER) -f '%e s %M KB' -o $$dir/run.time \
	  stdbuf -oL $$dir/obj/sim +verilator+seed+$(SEED) +verilator+rand+reset+2 +SEED=$(SEED) \
	    $(PD_TOP_TEST_PLUSARGS) $(PD_VL_RUN_ARGS) > $$dir/lockstep.log 2>&1; \
	  rc=$$?; seconds=$$(( $$(date +%s) - start )); \
	  grep -E '^LOCKSTEP' $$dir/lockstep.log | head -n 30; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $$dir/lockstep.log && grep -q '^LOCKSTEP PASSED' $$dir/lockstep.log; then \
	    echo "PASS lockstep $* vl $$seconds s" > $$dir/result; \
	  else echo "FAIL lockstep $* vl rc $$rc $$seconds s" > $$dir/result; fi; \
	  cat $$dir/result; echo "run took $$(cat $$dir/run.time)"
