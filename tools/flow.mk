# Tool commands of the flow. Only this folder names the synthesis, layout, simulation
# and equivalence tools.
POPPY ?= poppy
GATESYN ?= gatesyn

# sim_test: $(1) test name, $(2) file list, $(3) top module, $(4) extra options and plusargs.
# A test passes only when the simulator exits 0 and the log holds a line starting "TEST PASSED".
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
endef
