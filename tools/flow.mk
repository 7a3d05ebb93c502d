# Tool commands of the flow. Only this folder names the synthesis, layout, simulation
# and equivalence tools.
POPPY ?= poppy
GATESYN ?= gatesyn

# sim_test: $(1) test name, $(2) file list, $(3) top module, $(4) extra options and plusargs.
# A test passes only when the simulator exits 0 and the log holds a line starting "TEST PASSED".
# sim_test_hook, when the Makefile defines it, adds targets of its own for the same test.
define sim_test
test-$(1):
	@mkdir -p $(BUILD)/results $(BUILD)/logs
	@$(POPPY) sim -f $(2) --top $(3) --seed $(SEED) +SEED=$(SEED) +BEAMS=$(BEAMS) $(4) \
	  > $(BUILD)/logs/$(1).log 2>&1; rc=$$$$?; \
	if [ $$$$rc -eq 0 ] && grep -q '^TEST PASSED' $(BUILD)/logs/$(1).log; then \
	  echo PASS > $(BUILD)/results/$(1).result; echo "PASS $(1)"; \
	else \
	  echo FAIL > $(BUILD)/results/$(1).result; echo "FAIL $(1) (rc $$$$rc, $(BUILD)/logs/$(1).log)"; exit 1; \
	fi
$(if $(sim_test_hook),$(call sim_test_hook,$(1),$(2),$(3),$(4)))
endef

# sim_random_state: registers of the modules $(1) and below start from values drawn from SEED.
sim_random_state = --two-state=random:$(SEED) $(foreach module,$(1),--two-state-module $(module))

# Elaboration check of one build: $(1) file list, $(2) top module. It refuses latches, loops,
# undriven and multiply driven nets.
elab_check = $(GATESYN) lint --top $(2) --rules chip --no-latches -f $(1)
ELAB_TOOLS := $(GATESYN)

# FLOW TOOLS
LAYPNR ?= laypnr
EQCHECK ?= eqcheck
FLOW_TOOLS := $(POPPY) $(GATESYN) $(LAYPNR) $(EQCHECK)

.PHONY: check-flow-tools
check-flow-tools:
	@for tool in $(FLOW_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	  echo "$$tool: $$($$tool --version 2>&1 | head -n 1)"; \
	done
