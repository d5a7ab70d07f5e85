GATESYN ?= gatesyn
POPPY ?= poppy

# synthesis reads each shipped build and refuses latches, loops, undriven and multiply driven nets
.PHONY: elab
elab:
	@set -e; for n in $(SHIPPED); do \
	  echo "elab: $(RTL_DIR)/cnr_rx_$$n.f"; \
	  $(GATESYN) lint --top cnr_rx --rules chip --no-latches --check-all -F $(RTL_DIR)/cnr_rx_$$n.f; \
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
