LDPC_BANK_FORMAL := $(abspath $(BUILD))/formal/ldpc_bank
LDPC_BANK_DIR := dv/formal/ldpc_bank
LDPC_BANK_RTL := $(RTL_DIR)/cnr_ram_1r1w.v $(RTL_DIR)/cnr_context_ram.v $(RTL_DIR)/cnr_fifo.v \
	$(RTL_DIR)/cnr_ldpc_regs.v $(RTL_DIR)/cnr_ldpc_demap.v $(RTL_DIR)/cnr_ldpc_intake_cmd.v \
	$(RTL_DIR)/cnr_ldpc_intake_pack.v $(RTL_DIR)/cnr_ldpc_intake.v $(RTL_DIR)/cnr_ldpc_pool.v \
	$(RTL_DIR)/cnr_ldpc_sched.v $(RTL_DIR)/cnr_ldpc_output.v $(RTL_DIR)/cnr_ldpc.v \
	$(RTL_DIR)/sva/cnr_ldpc_sva.sv $(RTL_DIR)/sva/cnr_ldpc_intake_sva.sv $(RTL_DIR)/sva/cnr_ldpc_pool_sva.sv \
	$(RTL_DIR)/sva/cnr_ldpc_sched_sva.sv $(RTL_DIR)/sva/cnr_ldpc_output_sva.sv $(RTL_DIR)/sva/cnr_ldpc_bank_sva.sv
LDPC_BANK_HARNESS := $(LDPC_BANK_DIR)/ldpc_pool_ram.sv $(LDPC_BANK_DIR)/ldpc_engine_model.sv \
	$(LDPC_BANK_DIR)/ldpc_bank_formal.sv $(LDPC_BANK_DIR)/ldpc_bank_random.sv

# bounds of the fair random runs, in cycles with both sinks ready
LDPC_BANK_BOUNDS := -DCNR_LDPC_DISPATCH_BOUND=1600 -DCNR_LDPC_RETURN_BOUND=1800 -DCNR_LDPC_STATUS_BOUND=2600

.PHONY: formal-ldpc-order formal-ldpc-dispatch formal-ldpc-stream formal-ldpc-random

# bounded runs at 1 and 2 engines: the top checker (slots and status order), the unit checkers (dispatch
# bound and scheduler invariants) and the stream model (status count per closure)
formal-ldpc-order:
	mkdir -p $(LDPC_BANK_FORMAL)
	@status=0; for task in top_e1 top_e2; do \
	  (cd $(LDPC_BANK_DIR) && TMPDIR=/tmp $(SBY) -f -d $(LDPC_BANK_FORMAL)/$$task ldpc_bank.sby $$task) || status=1; \
	done; exit $$status

formal-ldpc-dispatch:
	mkdir -p $(LDPC_BANK_FORMAL)
	@status=0; for task in units_e1 units_e2; do \
	  (cd $(LDPC_BANK_DIR) && TMPDIR=/tmp $(SBY) -f -d $(LDPC_BANK_FORMAL)/$$task ldpc_bank.sby $$task) || status=1; \
	done; exit $$status

formal-ldpc-stream:
	mkdir -p $(LDPC_BANK_FORMAL)
	@status=0; for task in stream_e1 stream_e2; do \
	  (cd $(LDPC_BANK_DIR) && TMPDIR=/tmp $(SBY) -f -d $(LDPC_BANK_FORMAL)/$$task ldpc_bank.sby $$task) || status=1; \
	done; exit $$status

# the harness under random stimulus with every property as a concurrent assertion
formal-ldpc-random:
	mkdir -p $(LDPC_BANK_FORMAL)
	@status=0; \
	for engines in 1 2; do \
	  $(VERILATOR) --binary --timing --assert -Wno-fatal -I$(RTL_DIR) -DCNR_LDPC_FORMAL_RESET \
	    -DCNR_LDPC_FORMAL_ENGINES=$$engines --top-module ldpc_bank_random -Mdir $(LDPC_BANK_FORMAL)/random_e$$engines \
	    -o ldpc_bank_random $(LDPC_BANK_RTL) $(LDPC_BANK_HARNESS) > $(LDPC_BANK_FORMAL)/random_e$$engines.log 2>&1 || \
	    { cat $(LDPC_BANK_FORMAL)/random_e$$engines.log; status=1; continue; }; \
	  for seed in 1 2 3; do \
	    $(LDPC_BANK_FORMAL)/random_e$$engines/ldpc_bank_random +verilator+rand+reset+2 +verilator+seed+$$seed \
	      +cycles=300000 +stall_rate=$$seed +tlast_rate=$$((100 * seed)) +reset_rate=100000 || \
	      { echo "FAIL ldpc_bank_random e$$engines: seed $$seed"; status=1; }; \
	  done; \
	  $(VERILATOR) --binary --timing --assert -Wno-fatal -I$(RTL_DIR) -DCNR_LDPC_FORMAL_FAIR $(LDPC_BANK_BOUNDS) \
	    -DCNR_LDPC_FORMAL_ENGINES=$$engines --top-module ldpc_bank_random -Mdir $(LDPC_BANK_FORMAL)/fair_e$$engines \
	    -o ldpc_bank_random $(LDPC_BANK_RTL) $(LDPC_BANK_HARNESS) > $(LDPC_BANK_FORMAL)/fair_e$$engines.log 2>&1 || \
	    { cat $(LDPC_BANK_FORMAL)/fair_e$$engines.log; status=1; continue; }; \
	  for seed in 1 2 3; do \
	    $(LDPC_BANK_FORMAL)/fair_e$$engines/ldpc_bank_random +verilator+rand+reset+2 +verilator+seed+$$seed \
	      +cycles=1000000 +tlast_rate=$$((100 * seed)) +cmd_rate=$$((10 * seed)) || \
	      { echo "FAIL ldpc_bank_random fair e$$engines: seed $$seed"; status=1; }; \
	  done; \
	done; exit $$status
