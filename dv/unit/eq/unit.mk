EQ_UNIT := dv/unit/eq
EQ_BUILD := $(BUILD)/unit/eq
EQ_SOURCES := $(RTL_DIR)/cnr_eq_slicer.v $(RTL_DIR)/cnr_eq_ffsum.v $(RTL_DIR)/cnr_eq_lms.v $(RTL_DIR)/cnr_eq_symbol.v $(RTL_DIR)/cnr_eq.v \
	$(RTL_DIR)/cnr_context_ram.v $(RTL_DIR)/cnr_ram_1r1w.v $(RTL_DIR)/sva/cnr_eq_sva.sv
EQ_TESTS := postcursor lms freeze back_to_back pilots
EQ_TAP_BUILDS := 8 4

.PHONY: test-eq
test-eq:
	@mkdir -p $(EQ_BUILD)
	@status=0; \
	for taps in $(EQ_TAP_BUILDS); do \
	  $(PYTHON) $(EQ_UNIT)/gen_eq_vectors.py $(EQ_BUILD)/vec$$taps $$taps || exit 1; \
	  $(VERILATOR) --binary --timing --assert -Wall -I$(RTL_DIR) -GFF_TAPS=$$taps --top-module tb_eq \
	    -Mdir $(EQ_BUILD)/obj$$taps -o tb_eq $(EQ_UNIT)/tb_eq.sv $(EQ_SOURCES) > $(EQ_BUILD)/build$$taps.log 2>&1 \
	    || { echo "FAIL eq build with $$taps taps"; cat $(EQ_BUILD)/build$$taps.log; exit 1; }; \
	  for test in $(EQ_TESTS); do \
	    $(EQ_BUILD)/obj$$taps/tb_eq +test=$$test +dir=$(EQ_BUILD)/vec$$taps > $(EQ_BUILD)/$$test$$taps.log 2>&1 \
	      || status=1; \
	    grep -E '^(PASS|FAIL)' $(EQ_BUILD)/$$test$$taps.log | sed "s/$$/ ($$taps taps)/" \
	      || { echo "FAIL $$test: no verdict ($$taps taps)"; status=1; }; \
	  done; \
	done; \
	exit $$status
