BUILD ?= build
SEED ?= 1
ifndef sim_test
include tools/flow.mk
endif

FORMAL_BUILD := $(BUILD)/formal
FORMAL_TIMEOUT ?= 420

# PROOFS
# Each entry is folder:sby file:task. The engine and any depth of a task are set in its .sby
# file, and a cover task must reach each of its cover statements.
FORMAL_PROOFS := fifo:fifo:fifo_d2 fifo:fifo:fifo_d3 fifo:fifo:fifo_d4 fifo:fifo:skid
FORMAL_PROOFS += fifo:fifo:ram_d4 fifo:fifo:ram_d10 fifo:fifo:ram_d12
FORMAL_PROOFS += tree2:tree2:prove tree2:tree2:cover tree2:engines:core tree2:engines:drain
FORMAL_PROOFS += rdma:rdma:ids rdma:rdma:place regs:regs:prove sched:sched:bmc

# SIMULATION FORM
# The bound checkers in dv/checkers/izs_*_formal_chk.sv run on the unit testbenches.
FORMAL_SVA_TESTS := formal_sva_fifo formal_sva_fifo_ram formal_sva_skid
FORMAL_SVA_TESTS += formal_sva_tree2_stream formal_sva_tree2_reset
FORMAL_SVA_TESTS += formal_sva_rdma_random formal_sva_rdma_reset
FORMAL_SVA_TESTS += formal_sva_regs_basic formal_sva_regs_tables
FORMAL_SVA_TESTS += formal_sva_sched_flow formal_sva_sched_hard formal_sva_sched_soft
FORMAL_SVA_TESTS += formal_sva_sched_reset formal_sva_sched_amend formal_sva_sched_stale

FORMAL_FIFO_STATE := $(call sim_random_state,izs_fifo izs_fifo_ram izs_skid)
FORMAL_TREE2_STATE := $(call sim_random_state,izs_tree2)
FORMAL_REGS_STATE := $(call sim_random_state,izs_regs)

$(eval $(call sim_test,formal_sva_fifo,formal/fifo/sva.f,tb_izs_fifo,$(FORMAL_FIFO_STATE)))
$(eval $(call sim_test,formal_sva_fifo_ram,formal/fifo/sva.f,tb_izs_fifo_ram,$(FORMAL_FIFO_STATE)))
$(eval $(call sim_test,formal_sva_skid,formal/fifo/sva.f,tb_izs_skid,$(FORMAL_FIFO_STATE)))
$(eval $(call sim_test,formal_sva_tree2_stream,formal/tree2/sva.f,tb_tree2,$(FORMAL_TREE2_STATE) +JOBS=1 +TILES=12 +FAST_TILES=12))
$(eval $(call sim_test,formal_sva_tree2_reset,formal/tree2/sva.f,tb_tree2,$(FORMAL_TREE2_STATE) +JOBS=1 +TILES=6 +RESET_MID=1))
$(eval $(call sim_test,formal_sva_rdma_random,formal/rdma/sva.f,tb_rdma,+RANDOM))
$(eval $(call sim_test,formal_sva_rdma_reset,formal/rdma/sva.f,tb_rdma,+RANDOM +RESET))
$(eval $(call sim_test,formal_sva_regs_basic,formal/regs/sva.f,tb_regs,$(FORMAL_REGS_STATE) +MODE=basic))
$(eval $(call sim_test,formal_sva_regs_tables,formal/regs/sva.f,tb_regs,$(FORMAL_REGS_STATE) +MODE=tables))
$(foreach scenario,flow hard soft reset amend,$(eval $(call sim_test,formal_sva_sched_$(scenario),formal/sched/sva.f,tb_sched,+SCENARIO=$(scenario))))
$(eval $(call sim_test,formal_sva_sched_stale,formal/sched/sva.f,tb_sched,+SCENARIO=stale +XIDLE))

# A proof passes only when sby exits 0 and its status file reads PASS. A missing tool, an
# error, a counterexample, an unreached cover or a time-out fails it.
define formal_proof
formal-$(1)-$(3):
	@command -v sby > /dev/null || { echo "FAIL formal-$(1)-$(3) (missing tool: sby)"; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@start=$$$$(date +%s); \
	( cd formal/$(1) && timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(FORMAL_BUILD))/$(1)_$(3) $(2).sby $(3) ) \
	  > $(FORMAL_BUILD)/$(1)_$(3).log 2>&1; rc=$$$$?; \
	status=$$$$(cat $(FORMAL_BUILD)/$(1)_$(3)/status 2>/dev/null | cut -d' ' -f1); \
	took=$$$$(( $$$$(date +%s) - start )); \
	if [ $$$$rc -eq 0 ] && [ "$$$$status" = PASS ]; then \
	  echo "PASS formal-$(1)-$(3) ($$$$took s)"; \
	else \
	  echo "FAIL formal-$(1)-$(3) (rc $$$$rc, status '$$$$status', $$$$took s, $(FORMAL_BUILD)/$(1)_$(3).log)"; \
	  grep -h 'failed assertion\|unreached\|  izs' $(FORMAL_BUILD)/$(1)_$(3).log | sed 's/^.*summary: */  /' | head -20; \
	  exit 1; \
	fi
endef

$(foreach proof,$(FORMAL_PROOFS),$(eval $(call formal_proof,$(word 1,$(subst :, ,$(proof))),$(word 2,$(subst :, ,$(proof))),$(word 3,$(subst :, ,$(proof))))))

FORMAL_TARGETS := $(foreach proof,$(FORMAL_PROOFS),formal-$(word 1,$(subst :, ,$(proof)))-$(word 3,$(subst :, ,$(proof))))

.PHONY: formal formal-proofs formal-sva $(FORMAL_TARGETS)

formal-proofs:
	@status=0; for target in $(FORMAL_TARGETS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $$target BUILD=$(BUILD) || status=1; \
	done; exit $$status

# As in the test target, a failing test named in dv/known_issues.txt is reported but not fatal.
formal-sva:
	@mkdir -p $(BUILD)/results
	@for test in $(FORMAL_SVA_TESTS); do \
	  rm -f $(BUILD)/results/$$test.result; \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) test-$$test BUILD=$(BUILD) SEED=$(SEED) || true; \
	done; \
	sh dv/summarize.sh $(BUILD)/results dv/known_issues.txt $(FORMAL_SVA_TESTS)

formal:
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) formal-proofs BUILD=$(BUILD) || status=1; \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) formal-sva BUILD=$(BUILD) SEED=$(SEED) || status=1; \
	echo "formal $$([ $$status -eq 0 ] && echo passed || echo FAILED) in $$(( $$(date +%s) - start )) s"; \
	exit $$status
