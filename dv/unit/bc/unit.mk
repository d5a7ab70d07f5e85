BC_RTL := $(RTL_DIR)/cnr_ram_1r1w.v $(RTL_DIR)/cnr_context_ram.v $(RTL_DIR)/cnr_fifo.v \
	$(RTL_DIR)/cnr_bc_intake.v $(RTL_DIR)/cnr_bc_search.v $(RTL_DIR)/cnr_bc_release.v \
	$(RTL_DIR)/cnr_burst_ctrl.v $(RTL_DIR)/sva/cnr_burst_ctrl_sva.sv
BC_BUILD := $(BUILD)/unit/bc
BC_FORMAL := $(BUILD)/formal/bc

.PHONY: test-bc formal-bc

test-bc:
	mkdir -p $(BC_BUILD)
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -I$(RTL_DIR) \
		--top-module tb_bc -Mdir $(BC_BUILD)/obj -o tb_bc $(BC_RTL) dv/unit/bc/tb_bc.sv \
		> $(BC_BUILD)/build.log 2>&1 || (cat $(BC_BUILD)/build.log; exit 1)
	$(BC_BUILD)/obj/tb_bc +verilator+rand+reset+2 +verilator+seed+7 | tee $(BC_BUILD)/run.log
	! grep -q "^FAIL" $(BC_BUILD)/run.log

formal-bc:
	mkdir -p $(BC_FORMAL)
	cp dv/formal/bc/bc.sby $(BC_FORMAL)/
	cd $(BC_FORMAL) && sby -f bc.sby
