# Izmir-SPS build: lint, test, elab and the sign-off steps.
SEED ?= 1
BEAMS ?= 2
BUILD ?= build
QUICK ?= 0

TOP := izs_top
RTL_F := rtl/izs_top.f
TB_F := dv/tb/tb_top.f

TESTS :=
QUICK_TESTS :=

include tools/flow.mk

# TEST FRAGMENTS
include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/tb/top.mk

.PHONY: all lint test elab test-list clean

all: lint test elab

test-list:
	@echo $(TESTS)

# The summary fails on any test without a PASS result unless dv/known_issues.txt names it.
ifeq ($(QUICK),1)
RUN_TESTS := $(QUICK_TESTS)
else
RUN_TESTS := $(TESTS)
endif

test:
	@rm -rf $(BUILD)/results && mkdir -p $(BUILD)/results
	@status=0; for t in $(RUN_TESTS); do \
	  $(MAKE) --no-print-directory test-$$t SEED=$(SEED) BEAMS=$(BEAMS) || true; \
	done; \
	sh dv/summarize.sh $(BUILD)/results dv/known_issues.txt $(RUN_TESTS)

clean:
	rm -rf $(BUILD)
