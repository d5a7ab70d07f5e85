TB_DIR := dv/tb
TB_TESTS ?= one_qpsk_burst
TB_SEED ?=
TB_DUT ?=
TB_VERILATOR_FLAGS ?=
TB_PLUSARGS ?=
TB_JOBS ?=
TB_RUN = $(PYTHON) $(TB_DIR)/run_top.py $(if $(TB_SEED),--seed $(TB_SEED)) $(if $(TB_DUT),--dut $(TB_DUT)) \
	$(if $(TB_JOBS),--jobs $(TB_JOBS)) \
	$(if $(TB_VERILATOR_FLAGS),--verilator-flags='$(TB_VERILATOR_FLAGS)') $(if $(TB_PLUSARGS),--plusargs='$(TB_PLUSARGS)')
TB_SOURCES := $(addprefix $(TB_DIR)/,cnr_tb_source.sv cnr_tb_cmd_driver.sv cnr_tb_sink.sv \
	cnr_tb_axis_check.sv cnr_tb_scoreboard.sv cnr_tb_stream.sv cnr_tb_probe.sv cnr_tb.sv)

# with COVERAGE_DATA set, the Verilator bench also counts line, branch and cover points, and every test
# writes its data into that folder
TB_COVERAGE_FLAGS := --coverage-line --coverage-user dv/coverage/cnr_rx_cover.sv
TB_VERILATOR_RUN = $(PYTHON) $(TB_DIR)/run_top.py --tool verilator --build $(BUILD)/tb-verilator \
	$(if $(TB_SEED),--seed $(TB_SEED)) $(if $(TB_DUT),--dut $(TB_DUT)) $(if $(TB_JOBS),--jobs $(TB_JOBS)) \
	--verilator-flags='$(strip $(if $(COVERAGE_DATA),$(TB_COVERAGE_FLAGS)) $(TB_VERILATOR_FLAGS))' \
	--plusargs='$(strip $(if $(COVERAGE_DATA),+verilator+coverage+file+$(abspath $(COVERAGE_DATA))/{test}.dat) \
	$(TB_PLUSARGS))'

.PHONY: test-top sim-top lint-tb tb-build

# the CI set, in Verilator from random initial state with assertions on
test-top:
	$(TB_VERILATOR_RUN) $(TB_TESTS)

# the same tests in the simulator, whose command line SIM_TOP_CMD comes from tools/
sim-top:
	$(TB_RUN) --tool sim --sim-cmd '$(SIM_TOP_CMD)' --error-pattern '$(SIM_ERROR_PATTERN)' \
		--build $(BUILD)/tb-sim $(TB_TESTS)

lint-tb:
	$(VERILATOR) --lint-only -Wall --timing --assert --timescale 1ns/1ps -I$(RTL_DIR) -I$(TB_DIR) \
		--top-module cnr_tb -F $(RTL_DIR)/cnr_rx_32.f $(TB_SOURCES)

# one top-level test by name, as the test list runs them
test-top-%:
	$(TB_VERILATOR_RUN) $*

# the Verilator bench builds of the tests in TB_TESTS, which the test runner makes before the tests
tb-build:
	$(TB_VERILATOR_RUN) --build-only $(TB_TESTS)
