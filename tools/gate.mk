# the synthesized netlist of the whole block in the simulator, with the kit's cell models
GATE_BUILD := $(BUILD)/gate
GATE_NETLIST ?= $(SYNTH_BUILD)/cnr_rx_32/cnr_rx.v
GATE_CELL_MODELS := $(wildcard $(SYNTH_PLATFORM)/verilog/stdcell/*_$(SYNTH_VT)_*.v) \
  $(SYNTH_PLATFORM)/verilog/stdcell/empty.v
GATE_MACRO_MODELS := $(wildcard $(RTL_DIR)/macros/*.v)
GATE_TESTS ?= one_qpsk_burst
GATE_THREADS ?= 1
SIM_GATE_CMD = $(POPPY) sim -nospecify --threads $(GATE_THREADS) -f {flist} --top {top} --seed {seed}

.PHONY: gate-list sim-gate sim-gate-reset-x

# the netlist's top takes another name, so that the shell can carry the parameters of cnr_rx
gate-list:
	@test -f $(GATE_NETLIST) || { echo "gate-list: no netlist $(GATE_NETLIST) (make synth)"; exit 1; }
	@mkdir -p $(GATE_BUILD)
	@sed 's/^module cnr_rx\b/module cnr_rx_gates/' $(GATE_NETLIST) > $(GATE_BUILD)/cnr_rx_gates.v
	@grep -q '^module cnr_rx_gates' $(GATE_BUILD)/cnr_rx_gates.v || { echo "gate-list: no module cnr_rx"; exit 1; }
	@printf '%s\n' +incdir+$(abspath $(RTL_DIR)) +define+CNR_TB_PORTS_ONLY $(abspath dv/gate/cnr_rx_gate_shell.v) \
	  $(abspath $(GATE_BUILD)/cnr_rx_gates.v) $(GATE_CELL_MODELS) $(abspath $(GATE_MACRO_MODELS)) \
	  > $(GATE_BUILD)/cnr_rx_gates.f

# one top-level test on the netlist in four states from unknown values. --two-state=random runs at the
# plain pace and had accepted no command after 20 minutes, where four states take under 10 for the test.
sim-gate: gate-list
	$(TB_RUN) --tool sim --sim-cmd '$(SIM_GATE_CMD)' --error-pattern '$(SIM_ERROR_PATTERN)' \
		--dut $(GATE_BUILD)/cnr_rx_gates.f --build $(GATE_BUILD)/tb $(GATE_TESTS)

# the netlist from unknown values through reset, in four states
sim-gate-reset-x: gate-list
	@mkdir -p $(GATE_BUILD)/reset-x
	$(POPPY) sim -nospecify --threads $(GATE_THREADS) --timescale 1ns/1ps -f $(GATE_BUILD)/cnr_rx_gates.f \
		dv/gate/cnr_reset_x_tb.sv --top cnr_reset_x_tb > $(GATE_BUILD)/reset-x/run.log 2>&1; \
	  status=$$?; grep -E "^(PASS|FAIL|MISMATCH)|ERROR" $(GATE_BUILD)/reset-x/run.log; \
	  grep -q "^PASS cnr_reset_x" $(GATE_BUILD)/reset-x/run.log && test $$status -eq 0
