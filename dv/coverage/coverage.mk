# The guard lets the top Makefile include this file while a recursive call also names it. The
# test table below costs about a second of CPU per make call, so it is only read when a goal
# needs it, and make test and the mutants, which call make once per test, skip it.
ifndef COV_MK_INCLUDED
ifneq ($(filter coverage coverage-report coverage-times cov-%,$(MAKECMDGOALS)),)
COV_MK_INCLUDED := 1

COV_SELF := $(lastword $(MAKEFILE_LIST))
COV_TOP_MAKEFILE := $(firstword $(MAKEFILE_LIST))
COV_DIR ?= $(BUILD)/coverage
COV_JOBS ?= $(shell nproc 2> /dev/null || echo 4)
COV_BUILD_JOBS ?= 4
# The top-level testbench compiles from about 145 C++ files and its build starts the longest
# chain of runs, so it gets more compiler jobs.
COV_BUILD_JOBS.tb_top ?= 8
# Code instrumented for coverage is several times larger, and -O1 compiles it in about half the
# time of the default -Os. The ingest testbench compiles into one coroutine of about 130,000
# lines that takes half an hour at -O1 on a loaded machine and one minute at -O0, and its runs
# last seconds, so it is built at -O0. The top-level runs take most of the CPU of a coverage run,
# and at -Os they run about 9% faster than at -O1. That saves about 1,200 s of CPU in a full run
# against about 700 s more in the build. -O2 builds four times longer than -O1 and runs slower.
COV_OPT_FAST ?= -O1
COV_OPT_FAST.tb_ingest ?= -O0
COV_OPT_FAST.tb_top ?= -Os
# Verilator puts the sequential logic of the design into functions of up to about 18,000 lines,
# and the compiler's time grows faster than their length: at -Os the largest of tb_top took
# 190 s of CPU alone. Functions cut at 3,000 statements halve the CPU of the tb_top build and
# bring its longest compile under 20 s. The top_pass0 run wrote the same coverage database.
COV_SPLIT ?= --output-split-cfuncs 3000
# The builds compile the same Verilator runtime files, about 25 s of CPU each, which a compiler
# cache (ccache) compiles once. The cache stays in the build folder.
COV_OBJCACHE ?= $(shell command -v ccache 2> /dev/null)
# CPU seconds of each run in the last full run (make coverage-times)
COV_TIMES ?= dv/coverage/run_times.txt
COV_RUN_TIMEOUT ?= 3600
COV_EXCLUSIONS ?= dv/coverage/exclusions.txt
COV_KNOWN_UNMET ?= dv/coverage/known_unmet.txt
COV_POINTS := dv/coverage/izs_cover.sv
COV_REPORT := dv/coverage/report.py
COV_CONFIG := dv/coverage/coverage.vlt
COV_FLAGS := --coverage-line --coverage-user $(COV_CONFIG)
# Each build and run records its CPU seconds beside its log.
COV_TIMER ?= /usr/bin/time

# TEST TABLE
# The test fragments are read a second time with a sim_test that only records the file list,
# top module and plusargs of each test. Options of the house simulator are dropped, as in vtest.
define cov_nl


endef

cov_saved_sim_test := $(value sim_test)
cov_saved_tests := $(TESTS)
cov_saved_quick_tests := $(QUICK_TESTS)

define sim_test
COV_LIST.$(1) := $(2)
COV_TOP.$(1) := $(3)
COV_ARGS.$(1) := $(filter +%,$(4))
endef

include $(filter dv/unit/%/unit.mk dv/tb/top.mk,$(MAKEFILE_LIST))

$(eval define sim_test$(cov_nl)$(cov_saved_sim_test)$(cov_nl)endef)
TESTS := $(cov_saved_tests)
QUICK_TESTS := $(cov_saved_quick_tests)

# Sign-off takes the whole suite, whatever QUICK says.
COV_TESTS ?= $(TESTS)
COV_UNKNOWN := $(foreach test,$(COV_TESTS),$(if $(COV_TOP.$(test)),,$(test)))

# BUILD GROUPS
# Tests that share a file list and a top module share one build.
cov_group = $(subst /,.,$(basename $(COV_LIST.$(1)))).$(COV_TOP.$(1))
cov_sublists = $(shell sed -n 's/^-f[[:space:]]*//p' $(1))
cov_all_lists = $(1) $(foreach list,$(call cov_sublists,$(1)),$(call cov_all_lists,$(list)))
# The cover points are bound into izs_top, izs_regs and izs_ingest, so builds with one of them
# take the cover file.
cov_has_bound = $(shell grep -lE '(^|/)izs_(top|regs|ingest)\.v[[:space:]]*$$' \
  $(call cov_all_lists,$(1)))

# Tests whose build holds no RTL file measure nothing here, so they are listed and not built.
cov_has_rtl = $(shell grep -lE '^rtl/(common/)?[^/ ]+\.v[[:space:]]*$$' $(call cov_all_lists,$(1)))
COV_NO_RTL := $(foreach test,$(filter-out $(COV_UNKNOWN),$(COV_TESTS)),\
  $(if $(call cov_has_rtl,$(COV_LIST.$(test))),,$(test)))
COV_KNOWN := $(filter-out $(COV_UNKNOWN) $(COV_NO_RTL),$(COV_TESTS))
COV_GROUPS := $(sort $(foreach test,$(COV_KNOWN),$(call cov_group,$(test))))

# RUN ORDER
# The longest runs start first, so that the short ones fill the cores at the end. A build starts
# when make reaches its first run, and the top-level build, whose runs are the longest, starts
# first. A test without a time in COV_TIMES is put at the front, since it may be long.
COV_ORDER := $(shell printf '%s\n' $(COV_KNOWN) | \
  awk 'FILENAME != "-" { if ($$2 ~ /^[0-9.]+$$/) seconds[$$1] = $$2; next } \
    { print ($$1 in seconds ? seconds[$$1] : 1e9), $$1 }' $(wildcard $(COV_TIMES)) - | \
  sort -s -k1,1gr | cut -d' ' -f2)

# Verilator skips a build whose sources and options are unchanged. Its own make runs outside the
# jobserver, so --build-jobs sets its parallelism and the runs are not starved of job slots. A
# build leaves a stamp, which cov-test clears first, so that the runs of the build made ahead of
# the others start at once in the make of the runs and are not held behind a second look at it.
define cov_build_rule
.PHONY: cov-build-$(1)
cov-build-$(1): $(COV_DIR)/stamp/$(1)
$(COV_DIR)/stamp/$(1):
	@mkdir -p $(COV_DIR)/obj/$(1) $(COV_DIR)/logs $(COV_DIR)/stamp
	@start=$$$$(date +%s); \
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(if $(COV_OBJCACHE),CCACHE_DIR=$(abspath $(COV_DIR))/ccache) \
	  $(COV_TIMER) -a -f '%U %S' -o $(COV_DIR)/logs/build.$(1).cpu \
	  verilator --binary --timing --assert -Wno-fatal \
	  --x-initial unique $(COV_FLAGS) $(COV_SPLIT) --build-jobs $(or $(COV_BUILD_JOBS.$(3)),$(COV_BUILD_JOBS)) \
	  -MAKEFLAGS OPT_FAST=$(or $(COV_OPT_FAST.$(3)),$(COV_OPT_FAST)) \
	  $(if $(COV_OBJCACHE),-MAKEFLAGS OBJCACHE=$(COV_OBJCACHE)) -f $(2) $(if $(call cov_has_bound,$(2)),$(COV_POINTS)) \
	  --top-module $(3) -Mdir $(COV_DIR)/obj/$(1) -o sim $(VERILATOR_OPTIONS) \
	  > $(COV_DIR)/logs/build.$(1).log 2>&1 || \
	  { echo "FAIL build $(1) ($(COV_DIR)/logs/build.$(1).log)"; exit 1; }; \
	touch $$@; \
	echo "built $(1) in $$$$(($$$$(date +%s) - start)) s, $$$$(awk '{ sum += $$$$1 + $$$$2 } END { printf "%d", sum }' \
	  $(COV_DIR)/logs/build.$(1).cpu) s of CPU"
endef

# A run passes only with exit status 0, a line starting "TEST PASSED" and a coverage file.
define cov_run_rule
.PHONY: cov-run-$(1)
cov-run-$(1): cov-build-$(2)
	@mkdir -p $(COV_DIR)/dat $(COV_DIR)/results $(COV_DIR)/logs
	@rm -f $(COV_DIR)/dat/$(1).dat
	@start=$$$$(date +%s); \
	$(COV_TIMER) -f '%U %S' -o $(COV_DIR)/logs/$(1).cpu \
	  timeout $(COV_RUN_TIMEOUT) $(COV_DIR)/obj/$(2)/sim +verilator+seed+$(SEED) \
	  +verilator+rand+reset+2 +verilator+coverage+file+$(COV_DIR)/dat/$(1).dat \
	  +SEED=$(SEED) +BEAMS=$(BEAMS) $(COV_ARGS.$(1)) > $(COV_DIR)/logs/$(1).log 2>&1; rc=$$$$?; \
	if [ $$$$rc -eq 0 ] && grep -q '^TEST PASSED' $(COV_DIR)/logs/$(1).log && \
	  [ -f $(COV_DIR)/dat/$(1).dat ]; then \
	  echo PASS > $(COV_DIR)/results/$(1).result; \
	  echo "PASS $(1) in $$$$(($$$$(date +%s) - start)) s, $$$$(awk '{ printf "%d", $$$$1 + $$$$2 }' \
	    $(COV_DIR)/logs/$(1).cpu) s of CPU"; \
	else \
	  echo "FAIL rc $$$$rc" > $(COV_DIR)/results/$(1).result; rm -f $(COV_DIR)/dat/$(1).dat; \
	  echo "FAIL $(1) (rc $$$$rc, $(COV_DIR)/logs/$(1).log)"; \
	fi
endef

$(foreach test,$(COV_KNOWN),$(if $(filter cov-build-$(call cov_group,$(test)),$(cov_built)),,\
  $(eval cov_built += cov-build-$(call cov_group,$(test)))\
  $(eval $(call cov_build_rule,$(call cov_group,$(test)),$(COV_LIST.$(test)),$(COV_TOP.$(test))))))
$(foreach test,$(COV_KNOWN),$(eval $(call cov_run_rule,$(test),$(call cov_group,$(test)))))

.PHONY: coverage coverage-report coverage-times cov-test cov-runs

# The build of the longest listed run is made first and alone, because the longest chain waits
# for it and the other builds would share its cores. The other builds follow the first COV_JOBS
# runs, so that they are made while the long runs take the cores and not at the end.
COV_LONGEST := $(firstword $(filter $(COV_KNOWN),$(shell awk '!/^\#/ && $$2 ~ /^[0-9.]+$$/ \
  { print $$2, $$1 }' $(wildcard $(COV_TIMES)) | sort -k1,1gr | cut -d' ' -f2)))
COV_FIRST_BUILD := $(if $(COV_LONGEST),cov-build-$(call cov_group,$(COV_LONGEST)))
COV_HEAD := $(addprefix cov-run-,$(wordlist 1,$(COV_JOBS),$(COV_ORDER)))
cov-runs: $(COV_HEAD) $(addprefix cov-build-,$(COV_GROUPS)) \
  $(filter-out $(COV_HEAD),$(addprefix cov-run-,$(COV_ORDER)))

# Only passing runs are merged. The report fails on a failed or missing run that is not a known
# issue, on a total below the target, on a bad exclusion, on an unmet cover point that
# known_unmet.txt does not list, and on a listed point that is met. The runs stand on a recipe
# line of their own, because make -n still runs a line that holds the recursive make.
coverage:
	@$(MAKE) --no-print-directory -f $(COV_TOP_MAKEFILE) -f $(COV_SELF) cov-test \
	  BUILD=$(BUILD) SEED=$(SEED) BEAMS=$(BEAMS) COV_TESTS="$(COV_TESTS)"
	@$(MAKE) --no-print-directory -f $(COV_TOP_MAKEFILE) -f $(COV_SELF) coverage-report \
	  BUILD=$(BUILD) SEED=$(SEED) BEAMS=$(BEAMS) COV_TESTS="$(COV_TESTS)"

# cov-test makes the builds and the runs of COV_TESTS, and runs the tests whose build holds no
# RTL in the simulator, so that every test of COV_TESTS has a result in $(COV_DIR)/results. A
# failed run does not fail it. make test COVERAGE=1 counts the results.
cov-test:
	@for tool in verilator verilator_coverage $(COV_TIMER); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@[ -f $(COV_TIMES) ] || { echo "coverage: missing list of run times $(COV_TIMES)"; exit 1; }
	@rm -rf $(COV_DIR)/dat $(COV_DIR)/results $(COV_DIR)/logs $(COV_DIR)/annotated $(COV_DIR)/stamp; \
	mkdir -p $(COV_DIR)/results; \
	date +%s > $(COV_DIR)/start; \
	echo "coverage: $(words $(COV_KNOWN)) tests in $(words $(COV_GROUPS)) builds, compiler cache $(or $(COV_OBJCACHE),none)"
	@$(if $(COV_FIRST_BUILD),$(MAKE) --no-print-directory -f $(COV_TOP_MAKEFILE) -f $(COV_SELF) $(COV_FIRST_BUILD) \
	  BUILD=$(BUILD) SEED=$(SEED) BEAMS=$(BEAMS) COV_TESTS="$(COV_TESTS)" || true)
	@$(MAKE) --no-print-directory -f $(COV_TOP_MAKEFILE) -f $(COV_SELF) -k -j$(COV_JOBS) cov-runs \
	  BUILD=$(BUILD) SEED=$(SEED) BEAMS=$(BEAMS) COV_TESTS="$(COV_TESTS)" || true
	@$(if $(COV_NO_RTL),rm -rf $(BUILD)/results && mkdir -p $(BUILD)/results && \
	  python3 scripts/run_tests.py --jobs $(COV_JOBS) --times $(COV_TIMES) \
	    --make-arg SEED=$(SEED) --make-arg BEAMS=$(BEAMS) --make-arg BUILD=$(BUILD) $(COV_NO_RTL) && \
	  for test in $(COV_NO_RTL); do \
	    [ -f $(BUILD)/results/$$test.result ] && cp $(BUILD)/results/$$test.result $(COV_DIR)/results/; \
	  done; true)

# The merge and report take the data that cov-test left.
coverage-report:
	@for tool in verilator_coverage; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@[ -f $(COV_DIR)/start ] || { echo "coverage: no runs in $(COV_DIR)"; exit 1; }
	@start=$$(cat $(COV_DIR)/start); \
	dats=$$(ls $(COV_DIR)/dat/*.dat 2> /dev/null); status=0; \
	if [ -n "$$dats" ]; then \
	  verilator_coverage --write $(COV_DIR)/merged.dat $$dats > $(COV_DIR)/merge.log 2>&1 && \
	  verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat \
	    >> $(COV_DIR)/merge.log 2>&1 || \
	    { echo "coverage: merge failed ($(COV_DIR)/merge.log)"; status=1; }; \
	else \
	  rm -f $(COV_DIR)/merged.dat; \
	fi; \
	python3 $(COV_REPORT) --dat $(COV_DIR)/merged.dat --exclusions $(COV_EXCLUSIONS) \
	  --points $(COV_POINTS) --known-unmet $(COV_KNOWN_UNMET) \
	  --results $(COV_DIR)/results --known dv/known_issues.txt \
	  --tests "$(COV_KNOWN)" --unknown "$(COV_UNKNOWN)" --no-rtl "$(COV_NO_RTL)" \
	  --obj-dir $(COV_DIR)/obj --detail $(COV_DIR)/uncovered.txt \
	  > $(COV_DIR)/report.txt || status=1; \
	cat $(COV_DIR)/report.txt; \
	echo "coverage: wall time $$(($$(date +%s) - start)) s, CPU $$(cat $(COV_DIR)/logs/build.*.cpu 2> /dev/null | \
	  awk '{ sum += $$1 + $$2 } END { printf "%d", sum }') s in builds and $$(cat $(COV_DIR)/logs/*.cpu \
	  2> /dev/null | awk '{ sum += $$1 + $$2 } END { printf "%d", sum }') s in all"; \
	exit $$status

# The list takes the CPU seconds of every run of the last make coverage, passed or failed, and
# keeps the old time of a test that did not run there. Tests no longer in TESTS are dropped.
coverage-times:
	@set -e; \
	ls $(COV_DIR)/logs/*.cpu > /dev/null 2>&1 || { echo "coverage-times: no run logs in $(COV_DIR)/logs"; exit 1; }; \
	for file in $(COV_DIR)/logs/*.cpu; do \
	  case $$file in */build.*) continue ;; esac; \
	  tail -n 1 $$file | awk -v name=$$(basename $$file .cpu) '{ printf "%s %d\n", name, $$1 + $$2 + 0.5 }'; \
	done > $(COV_TIMES).new; \
	printf '%s\n' $(COV_KNOWN) > $(COV_TIMES).tests; \
	touch $(COV_TIMES); \
	{ echo "# Written by make coverage-times: CPU seconds of each run in make coverage, longest first"; \
	  awk 'FILENAME == ARGV[1] { known[$$1] = 1; next } \
	    FILENAME == ARGV[2] { seen[$$1] = 1 } \
	    $$1 in known && $$2 ~ /^[0-9.]+$$/ && (FILENAME == ARGV[2] || !($$1 in seen))' \
	    $(COV_TIMES).tests $(COV_TIMES).new $(COV_TIMES) | sort -k2,2nr -k1,1; \
	} > $(COV_TIMES).all; \
	mv $(COV_TIMES).all $(COV_TIMES); rm -f $(COV_TIMES).new $(COV_TIMES).tests; \
	echo "coverage-times: $$(grep -vc '^#' $(COV_TIMES)) runs in $(COV_TIMES)"

endif
endif
