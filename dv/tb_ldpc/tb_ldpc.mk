LDPC_TB_DIR := dv/tb_ldpc
LDPC_TB_TESTS ?= random
LDPC_TB_SEED ?=
LDPC_TB_FLAGS ?=
LDPC_TB_COVERAGE_FLAGS := --coverage-line --coverage-user
LDPC_TB_RUN = $(PYTHON) $(LDPC_TB_DIR)/run_ldpc.py --build $(BUILD)/tb-ldpc --rtl $(RTL_DIR) $(if $(LDPC_TB_SEED),--seed $(LDPC_TB_SEED)) \
	--verilator-flags='$(strip $(if $(COVERAGE_DATA),$(LDPC_TB_COVERAGE_FLAGS)) $(LDPC_TB_FLAGS))' \
	--plusargs='$(if $(COVERAGE_DATA),+verilator+coverage+file+$(abspath $(COVERAGE_DATA))/{test}.dat)'

.PHONY: test-ldpc-top lint-tb-ldpc

test-ldpc-top:
	$(LDPC_TB_RUN) $(LDPC_TB_TESTS)

# one test by name, as the test list runs them
test-ldpc-top-%:
	@$(if $(COVERAGE_DATA),mkdir -p $(COVERAGE_DATA))
	$(LDPC_TB_RUN) $*

lint-tb-ldpc:
	$(VERILATOR) --lint-only -Wall --timing --assert --timescale 1ns/1ps -I$(RTL_DIR) -I$(LDPC_TB_DIR) \
		--top-module tb_ldpc -F $(RTL_DIR)/cnr_ldpc_32.f $(LDPC_TB_DIR)/tb_ldpc.sv $(LDPC_TB_DIR)/tb_ldpc_cover.sv

# outside CI: the throughput and latency figures, and the RTL against the model on 1,000 codewords of
# every code (about an hour on two processes)
LDPC_TARGET_TESTS := $(foreach z,24 48 96,throughput_z$(z)_one throughput_z$(z)_mixed) latency \
	$(foreach c,0 1 2 4 5 6 8 9 10 12 13 14,exact_code$(c))
.PHONY: ldpc-targets
ldpc-targets:
	nice -n 10 $(LDPC_TB_RUN) $(LDPC_TARGET_TESTS)
