MF_UNIT := dv/unit/mf
MF_BUILD := $(BUILD)/unit/mf

.PHONY: test-mf
test-mf:
	@mkdir -p $(MF_BUILD)
	$(PYTHON) $(MF_UNIT)/gen_mf.py --out $(MF_BUILD)
	$(VERILATOR) --binary --timing --assert -Wall -I$(RTL_DIR) -Mdir $(MF_BUILD)/obj --top-module tb_mf -o tb_mf \
	  $(MF_UNIT)/tb_mf.sv $(RTL_DIR)/cnr_mf.v $(RTL_DIR)/sva/cnr_mf_sva.sv $(RTL_DIR)/cnr_context_ram.v \
	  $(RTL_DIR)/cnr_ram_1r1w.v $(RTL_DIR)/sva/cnr_context_ram_sva.sv
	$(MF_BUILD)/obj/tb_mf +dir=$(MF_BUILD)
