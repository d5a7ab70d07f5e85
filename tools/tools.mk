GATESYN ?= gatesyn
POPPY ?= poppy

# synthesis reads each shipped build and refuses latches, loops, undriven and multiply driven nets,
# and a read that can pass the end of its array (SV-276), which the reader only warns of
.PHONY: elab
elab:
	@set -e; mkdir -p $(BUILD); for n in $(SHIPPED); do \
	  echo "elab: $(RTL_DIR)/cnr_rx_$$n.f"; \
	  $(GATESYN) lint --top cnr_rx --rules chip --no-latches --check-all -F $(RTL_DIR)/cnr_rx_$$n.f \
	    > $(BUILD)/elab_$$n.log 2>&1 || { cat $(BUILD)/elab_$$n.log; exit 1; }; \
	  cat $(BUILD)/elab_$$n.log; \
	  if grep -q "SV-276" $(BUILD)/elab_$$n.log; then echo "elab: read past the end of an array"; exit 1; fi; \
	done
	@set -e; mkdir -p $(BUILD); for n in $(LDPC_SHIPPED); do \
	  echo "elab: $(RTL_DIR)/cnr_ldpc_$$n.f"; \
	  $(GATESYN) lint --top cnr_ldpc --rules chip --no-latches --check-all -F $(RTL_DIR)/cnr_ldpc_$$n.f \
	    > $(BUILD)/elab_ldpc_$$n.log 2>&1 || { cat $(BUILD)/elab_ldpc_$$n.log; exit 1; }; \
	  cat $(BUILD)/elab_ldpc_$$n.log; \
	  if grep -q "SV-276" $(BUILD)/elab_ldpc_$$n.log; then echo "elab: read past the end of an array"; exit 1; fi; \
	done

# top-level tests in the simulator, from a random two-state start of the design
SIM_TOP_CMD = $(POPPY) sim -f {flist} --top {top} --seed {seed} --two-state=random:{seed} --two-state-module {dut}
SIM_ERROR_PATTERN = [ProcAssertFail]

include tools/synth.mk
include tools/pnr.mk
include tools/gate.mk

# the team tools that the checks call; a missing one fails the run
.PHONY: tools-check
tools-check:
	@for tool in $(GATESYN) $(POPPY); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
