INGEST_UNIT := dv/unit/ingest
INGEST_BUILD := $(BUILD)/unit/ingest
INGEST_VFLAGS := --binary --timing --assert -Wall -I$(RTL_DIR)
INGEST_COMMON := $(RTL_DIR)/cnr_context_ram.v $(RTL_DIR)/cnr_ram_1r1w.v $(RTL_DIR)/sva/cnr_context_ram_sva.sv

.PHONY: test-ingest formal-context_ram
test-ingest:
	@mkdir -p $(INGEST_BUILD)
	$(PYTHON) $(INGEST_UNIT)/gen_ingest.py --out $(INGEST_BUILD)
	$(PYTHON) $(INGEST_UNIT)/gen_replay.py --out $(INGEST_BUILD)
	$(VERILATOR) $(INGEST_VFLAGS) -Mdir $(INGEST_BUILD)/obj_ingest --top-module tb_ingest -o tb_ingest \
	  $(INGEST_UNIT)/tb_ingest.sv $(RTL_DIR)/cnr_ingest.v $(RTL_DIR)/sva/cnr_ingest_sva.sv $(INGEST_COMMON)
	$(VERILATOR) $(INGEST_VFLAGS) -Mdir $(INGEST_BUILD)/obj_replay --top-module tb_replay -o tb_replay \
	  $(INGEST_UNIT)/tb_replay.sv $(RTL_DIR)/cnr_replay.v $(RTL_DIR)/cnr_derotator.v $(RTL_DIR)/cnr_sincos.v \
	  $(RTL_DIR)/cnr_ram_sp.v $(RTL_DIR)/sva/cnr_replay_sva.sv $(INGEST_COMMON)
	$(INGEST_BUILD)/obj_ingest/tb_ingest +dir=$(INGEST_BUILD)
	$(INGEST_BUILD)/obj_replay/tb_replay +dir=$(INGEST_BUILD)

formal-context_ram:
	@mkdir -p $(BUILD)/formal
	$(SBY) -f --prefix $(BUILD)/formal/context_ram dv/formal/context_ram/context_ram.sby bmc prove cover
