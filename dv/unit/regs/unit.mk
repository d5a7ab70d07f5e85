REGS_UNIT := dv/unit/regs
REGS_BUILD := $(BUILD)/unit/regs
REGS_TESTS := reset_values access busy counter stats races reset_first_cycle

.PHONY: test-regs
test-regs:
	@mkdir -p $(REGS_BUILD)
	$(if $(VECTORS_READY),,$(PYTHON) $(REGS_UNIT)/gen_regs.py --out $(REGS_BUILD))
	$(VERILATOR) --binary --timing --assert -Wall --x-assign unique --x-initial unique --build-jobs 2 -I$(RTL_DIR) \
	  -Mdir $(REGS_BUILD)/obj --top-module tb_regs -o tb_regs $(REGS_UNIT)/tb_regs.sv $(RTL_DIR)/cnr_regs_loop.v $(RTL_DIR)/cnr_regs.v \
	  $(RTL_DIR)/cnr_ram_1r1w.v $(RTL_DIR)/sva/cnr_regs_sva.sv
	@status=0; for t in $(REGS_TESTS); do \
	  $(REGS_BUILD)/obj/tb_regs +test=$$t +seed=1 +dir=$(REGS_BUILD) +verilator+rand+reset+2 || status=1; \
	done; exit $$status
