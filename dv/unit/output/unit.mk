OUTPUT_UNIT := dv/unit/output
OUTPUT_BUILD := $(BUILD)/unit/output
OUTPUT_TESTS := soft_free soft_backpressure soft_overflow flush_mid_payload truncated_padding retire_order \
  reset_mid_traffic desc_packing position_wrap empty_windows
OUTPUT_SOURCES := $(OUTPUT_UNIT)/tb_output.sv $(RTL_DIR)/cnr_output.v $(RTL_DIR)/cnr_output_arb.v \
  $(RTL_DIR)/cnr_output_desc.v $(RTL_DIR)/cnr_context_ram.v $(RTL_DIR)/cnr_ram_1r1w.v $(RTL_DIR)/cnr_fifo.v \
  $(RTL_DIR)/sva/cnr_output_sva.sv $(RTL_DIR)/sva/cnr_output_arb_sva.sv $(RTL_DIR)/sva/cnr_context_ram_sva.sv \
  $(RTL_DIR)/sva/cnr_fifo_sva.sv

.PHONY: test-output
test-output:
	@mkdir -p $(OUTPUT_BUILD)
	$(VERILATOR) --binary --timing --assert -Wall --x-assign unique --x-initial unique --build-jobs 2 -I$(RTL_DIR) \
	  -Mdir $(OUTPUT_BUILD)/obj --top-module tb_output -o tb_output $(OUTPUT_SOURCES)
	@status=0; for t in $(OUTPUT_TESTS); do \
	  $(OUTPUT_BUILD)/obj/tb_output +test=$$t +seed=1 +verilator+rand+reset+2 || status=1; \
	done; exit $$status
