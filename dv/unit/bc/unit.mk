BC_RTL := $(RTL_DIR)/cnr_ram_1r1w.v $(RTL_DIR)/cnr_context_ram.v $(RTL_DIR)/cnr_fifo.v \
	$(RTL_DIR)/cnr_bc_intake.v $(RTL_DIR)/cnr_bc_queue.v $(RTL_DIR)/cnr_bc_search.v $(RTL_DIR)/cnr_bc_release.v \
	$(RTL_DIR)/cnr_burst_ctrl.v $(RTL_DIR)/sva/cnr_burst_ctrl_sva.sv $(RTL_DIR)/sva/cnr_bc_queue_sva.sv
BC_BUILD := $(BUILD)/unit/bc
BC_FORMAL := $(BUILD)/formal/bc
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
	$(VERILATOR) --binary --timing --assert -Wno-fatal -DFORMAL -DCNR_BC_TIME -I$(RTL_DIR) \
		--top-module bc_random -Mdir $(BC_FORMAL)/random -o bc_random $(BC_FORMAL_RTL) \
		dv/formal/bc/bc_formal.sv dv/formal/bc/bc_random.sv > $(BC_FORMAL)/random.log 2>&1 || \
		{ cat $(BC_FORMAL)/random.log; status=1; }; \
	for seed in 1 2 3 4 5 6; do \
	  $(BC_FORMAL)/random/bc_random +verilator+rand+reset+2 +verilator+seed+$$seed +tlast_rate=$$((3 * seed)) \
	    +flush_rate=$$((100 * seed)) || { echo "FAIL bc_random: seed $$seed"; status=1; }; \
	done; exit $$status
