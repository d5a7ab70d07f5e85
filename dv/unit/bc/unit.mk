BC_RTL := $(RTL_DIR)/cnr_ram_1r1w.v $(RTL_DIR)/cnr_context_ram.v $(RTL_DIR)/cnr_fifo.v \
	$(RTL_DIR)/cnr_bc_intake.v $(RTL_DIR)/cnr_bc_queue.v $(RTL_DIR)/cnr_bc_search.v $(RTL_DIR)/cnr_bc_release.v \
	$(RTL_DIR)/cnr_burst_ctrl.v $(RTL_DIR)/sva/cnr_burst_ctrl_sva.sv $(RTL_DIR)/sva/cnr_bc_queue_sva.sv
BC_BUILD := $(BUILD)/unit/bc
BC_FORMAL := $(BUILD)/formal/bc
BC_HARNESS := dv/formal/common/bc_cmd_source.sv dv/formal/common/bc_acq_model.sv
BC_FORMAL_RTL := $(RTL_DIR)/cnr_ram_1r1w.v $(RTL_DIR)/cnr_context_ram.v $(RTL_DIR)/cnr_fifo.v \
	$(RTL_DIR)/cnr_bc_intake.v $(RTL_DIR)/cnr_bc_queue.v $(RTL_DIR)/cnr_bc_search.v \
	$(RTL_DIR)/cnr_bc_release.v $(RTL_DIR)/cnr_burst_ctrl.v $(RTL_DIR)/sva/cnr_burst_ctrl_sva.sv \
	$(RTL_DIR)/sva/cnr_bc_queue_sva.sv

.PHONY: test-bc formal-bc

test-bc:
	mkdir -p $(BC_BUILD)
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -I$(RTL_DIR) \
		--top-module tb_bc -Mdir $(BC_BUILD)/obj -o tb_bc $(BC_RTL) dv/unit/bc/tb_bc.sv \
		> $(BC_BUILD)/build.log 2>&1 || (cat $(BC_BUILD)/build.log; exit 1)
	$(BC_BUILD)/obj/tb_bc +verilator+rand+reset+2 +verilator+seed+7 > $(BC_BUILD)/run.log 2>&1; \
	  status=$$?; cat $(BC_BUILD)/run.log; test $$status -eq 0 && ! grep -q "^FAIL" $(BC_BUILD)/run.log

formal-bc:
	mkdir -p $(BC_FORMAL)
	@status=0; \
	(cd dv/formal/bc && TMPDIR=/tmp $(SBY) -f -d $(abspath $(BC_FORMAL))/bmc bc.sby bmc) || status=1; \
	$(VERILATOR) --binary --timing --assert -Wno-fatal -DFORMAL -DCNR_INVARIANTS -DCNR_BC_TIME -I$(RTL_DIR) \
		--top-module bc_random -Mdir $(BC_FORMAL)/random -o bc_random $(BC_FORMAL_RTL) $(BC_HARNESS) \
		dv/formal/bc/bc_formal.sv dv/formal/bc/bc_random.sv > $(BC_FORMAL)/random.log 2>&1 || \
		{ cat $(BC_FORMAL)/random.log; status=1; }; \
	for seed in 1 2 3 4 5 6; do \
	  $(BC_FORMAL)/random/bc_random +verilator+rand+reset+2 +verilator+seed+$$seed +tlast_rate=$$((3 * seed)) \
	    +flush_rate=$$((100 * seed)) || { echo "FAIL bc_random: seed $$seed"; status=1; }; \
	done; exit $$status

BC_OUT_FORMAL := $(abspath $(BUILD))/formal/bc_out
BC_OUT_BOUND := 96
BC_OUT_FORMAL_RTL := $(BC_FORMAL_RTL) $(RTL_DIR)/cnr_output_arb.v $(RTL_DIR)/cnr_output_desc.v \
	$(RTL_DIR)/cnr_output.v $(RTL_DIR)/sva/cnr_window_sva.sv

.PHONY: formal-bc-out

# bounded runs of burst control with the output unit, then the same harness under random stimulus
formal-bc-out:
	mkdir -p $(BC_OUT_FORMAL)
	@status=0; \
	for task in free steady window; do \
	  (cd dv/formal/bc_out && TMPDIR=/tmp $(SBY) -f -d $(BC_OUT_FORMAL)/$$task bc_out.sby $$task) || status=1; \
	done; \
	$(VERILATOR) --binary --timing --assert -Wno-fatal -DFORMAL -DCNR_INVARIANTS -I$(RTL_DIR) \
		--top-module bc_out_random -Mdir $(BC_OUT_FORMAL)/random -o bc_out_random $(BC_OUT_FORMAL_RTL) $(BC_HARNESS) \
		dv/formal/bc_out/bc_out_formal.sv dv/formal/bc_out/bc_out_random.sv > $(BC_OUT_FORMAL)/random.log 2>&1 || \
		{ cat $(BC_OUT_FORMAL)/random.log; status=1; }; \
	for seed in 1 2 3 4 5 6; do \
	  $(BC_OUT_FORMAL)/random/bc_out_random +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +flush_rate=$$((100 * seed)) +stall_rate=$$((seed + 1)) || { echo "FAIL bc_out_random: seed $$seed"; status=1; }; \
	done; \
	$(VERILATOR) --binary --timing --assert -Wno-fatal -DFORMAL -DCNR_INVARIANTS -DCNR_BC_OUT_FAIR -DCNR_WINDOW_BOUND=$(BC_OUT_BOUND) \
		-I$(RTL_DIR) --top-module bc_out_random -Mdir $(BC_OUT_FORMAL)/fair -o bc_out_random $(BC_OUT_FORMAL_RTL) $(BC_HARNESS) \
		dv/formal/bc_out/bc_out_formal.sv dv/formal/bc_out/bc_out_random.sv > $(BC_OUT_FORMAL)/fair.log 2>&1 || \
		{ cat $(BC_OUT_FORMAL)/fair.log; status=1; }; \
	for seed in 1 2 3; do \
	  $(BC_OUT_FORMAL)/fair/bc_out_random +verilator+rand+reset+2 +verilator+seed+$$seed +cycles=1000000 \
	    +flush_rate=$$((100 * seed)) || { echo "FAIL bc_out_random fair: seed $$seed"; status=1; }; \
	done; exit $$status
