CARRIER_UNIT := dv/unit/carrier
CARRIER_BUILD := $(BUILD)/unit/carrier
CARRIER_SOURCES := $(RTL_DIR)/cnr_eq_slicer.v $(RTL_DIR)/cnr_eq_ffsum.v $(RTL_DIR)/cnr_eq_lms.v \
	$(RTL_DIR)/cnr_eq_symbol.v $(RTL_DIR)/cnr_eq.v \
	$(RTL_DIR)/cnr_carrier_sincos.v $(RTL_DIR)/cnr_carrier_detect.v \
	$(RTL_DIR)/cnr_carrier_loop.v $(RTL_DIR)/cnr_carrier_cordic.v $(RTL_DIR)/cnr_carrier_fine.v $(RTL_DIR)/cnr_carrier_status.v \
	$(RTL_DIR)/cnr_carrier.v $(RTL_DIR)/cnr_context_ram.v $(RTL_DIR)/cnr_ram_1r1w.v $(RTL_DIR)/sva/cnr_eq_sva.sv \
	$(RTL_DIR)/sva/cnr_carrier_sva.sv $(RTL_DIR)/sva/cnr_carrier_input_sva.sv
CARRIER_TESTS := plus2 minus2 over slip2 slip1 clean qturn1 qturn2 qslip2 qslip1 shared openq open8 lastlock stepdown stepup \
	guard32in guard32out guard40in guard40out guard48in guard48out guard56in guard56out guard64in guard64out guardlow \
	guard32high guard40high guard48high guard56high guardedgeout guardedgein guardloud \
	guardloudin guardloudout guardbelow guardequal guard64noisy guard128noisy \
	clock32below clock32at clock48below clock48at clock8psk32 clockbpsk40 clockbpsk48 clock160 clock168 \
	sharedhigh sharedlow

.PHONY: test-carrier
test-carrier:
	@mkdir -p $(CARRIER_BUILD)
	@$(if $(VECTORS_READY),,$(PYTHON) $(CARRIER_UNIT)/gen_carrier_vectors.py $(CARRIER_BUILD)/vec)
	@$(VERILATOR) --binary --timing --assert -Wall -I$(RTL_DIR) --top-module tb_carrier -Mdir $(CARRIER_BUILD)/obj \
	  -o tb_carrier $(CARRIER_UNIT)/tb_carrier.sv $(CARRIER_SOURCES) > $(CARRIER_BUILD)/build.log 2>&1 \
	  || { echo "FAIL carrier build"; cat $(CARRIER_BUILD)/build.log; exit 1; }
	@status=0; \
	for test in $(CARRIER_TESTS); do \
	  $(CARRIER_BUILD)/obj/tb_carrier +test=$$test +dir=$(CARRIER_BUILD)/vec > $(CARRIER_BUILD)/$$test.log 2>&1 \
	    || status=1; \
	  grep -E '^(PASS|FAIL)' $(CARRIER_BUILD)/$$test.log || { echo "FAIL $$test: no verdict"; status=1; }; \
	done; \
	exit $$status
