# Izmir-SPS build: lint, test, elab and the sign-off steps.
SEED ?= 1
BEAMS ?= 2
BUILD ?= build
QUICK ?= 1
# Tests run side by side, each with its own log and result file.
TEST_JOBS ?= $(shell nproc)

TOP := izs_top
RTL_F := rtl/izs_top.f
TB_F := dv/tb/tb_top.f

TESTS :=
QUICK_TESTS :=

# Shipped builds as file list:top, each linted on its own. The shared primitives are also
# linted alone at their default parameters.
LINT_BUILDS := $(RTL_F):$(TOP)
LINT_BUILDS += $(foreach top,izs_ram_sp izs_fifo izs_fifo_ram izs_skid izs_median5 izs_div,rtl/common.f:$(top))
LINT_TOOLS := verilator slang

.DEFAULT_GOAL := all

include tools/flow.mk
-include formal/formal.mk
-include tools/pd.mk

# Every test also builds under Verilator (vtest-NAME). Options of the house simulator are
# dropped, plusargs kept. Tests of one file list and top share a build folder, and Verilator
# skips a build whose sources and options are unchanged, so make vtest builds each testbench
# once. Coverage has its own builds (dv/coverage/coverage.mk).
vtest_dir = $(BUILD)/vlt/$(subst /,.,$(basename $(1))).$(2)

define sim_test_hook
vtest-$(1):
	@mkdir -p $(call vtest_dir,$(2),$(3)) $(BUILD)/logs
	@verilator --binary --timing --assert -Wno-fatal --x-initial unique -f $(2) --top-module $(3) \
	  -Mdir $(call vtest_dir,$(2),$(3)) -o sim $(VERILATOR_OPTIONS) > $(BUILD)/logs/$(1).vlt.build.log 2>&1 || \
	  { echo "FAIL $(1) (Verilator build, $(BUILD)/logs/$(1).vlt.build.log)"; exit 1; }
	@$(call vtest_dir,$(2),$(3))/sim +verilator+seed+$(SEED) +verilator+rand+reset+2 +SEED=$(SEED) +BEAMS=$(BEAMS) \
	  $(filter +%,$(4)) > $(BUILD)/logs/$(1).vlt.log 2>&1; rc=$$$$?; \
	if [ $$$$rc -eq 0 ] && grep -q '^TEST PASSED' $(BUILD)/logs/$(1).vlt.log; then \
	  echo "PASS $(1) (Verilator)"; \
	else \
	  echo "FAIL $(1) (Verilator, rc $$$$rc, $(BUILD)/logs/$(1).vlt.log)"; exit 1; \
	fi
endef

# TEST FRAGMENTS
include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/tb/top.mk

.PHONY: all lint test elab vtest test-list clean

all: lint test elab

test-list:
	@echo $(TESTS)

# A missing tool fails the target.
lint:
	@for tool in $(LINT_TOOLS); do command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; done
	@set -e; for build in $(LINT_BUILDS); do \
	  list=$${build%%:*}; top=$${build##*:}; \
	  echo "lint $$top ($$list)"; \
	  verilator --lint-only -Wall --quiet rtl/lint_waivers.vlt -f $$list --top-module $$top; \
	  slang -q -Werror -f $$list --top $$top; \
	done
	@echo "lint passed"

elab:
	@for tool in $(ELAB_TOOLS); do command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; done
	$(call elab_check,$(RTL_F),$(TOP))
	@echo "elab passed"

# The summary fails on any test without a PASS result unless dv/known_issues.txt names it.
ifeq ($(QUICK),1)
RUN_TESTS := $(QUICK_TESTS)
else
RUN_TESTS := $(TESTS)
endif

# Each of the TEST_JOBS lanes keeps to one CPU and takes the longest test left, by the CPU
# seconds of the coverage runs. With COVERAGE=1 every test runs once in its coverage build under
# Verilator instead (dv/coverage/coverage.mk), and its data is left for make coverage-report, so
# CI simulates each test once.
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
test:
	@$(MAKE) --no-print-directory cov-test COV_TESTS="$(RUN_TESTS)" SEED=$(SEED) BEAMS=$(BEAMS) BUILD=$(BUILD)
	@sh dv/summarize.sh $(BUILD)/coverage/results dv/known_issues.txt $(RUN_TESTS)
else
test:
	@rm -rf $(BUILD)/results && mkdir -p $(BUILD)/results
	@python3 scripts/run_tests.py --jobs $(TEST_JOBS) --times dv/coverage/run_times.txt \
	  --make-arg SEED=$(SEED) --make-arg BEAMS=$(BEAMS) $(RUN_TESTS) || true
	@sh dv/summarize.sh $(BUILD)/results dv/known_issues.txt $(RUN_TESTS)
endif

vtest:
	@status=0; for t in $(RUN_TESTS); do \
	  $(MAKE) --no-print-directory vtest-$$t SEED=$(SEED) BEAMS=$(BEAMS) || status=1; \
	done; exit $$status

clean:
	rm -rf $(BUILD)

# FAILURE COUNT CHECK
# A deliberate test bug in a copy of the tree: one checker assertion made to fail. The top-level
# test must then print no TEST PASSED line and its make target must fail.
.PHONY: check-failure-count
check-failure-count:
	python3 scripts/check_failure_count.py --root $(BUILD)/failure_count --seed $(SEED)

# MUTANTS
# Deliberate test bugs from dv/mutants/mutants.tsv, each applied to a copy of the tree.
.PHONY: mutants
mutants:
	python3 scripts/run_mutants.py --root $(BUILD)/mutants --seed $(SEED) --jobs $(TEST_JOBS)

# OUTSIDE CI
-include dv/accuracy/accuracy.mk
-include dv/perf/perf.mk
-include dv/coverage/coverage.mk
