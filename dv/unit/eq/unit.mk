EQ_UNIT := dv/unit/eq
EQ_BUILD := $(BUILD)/unit/eq
EQ_SOURCES := $(RTL_DIR)/cnr_eq_slicer.v $(RTL_DIR)/cnr_eq_ffsum.v $(RTL_DIR)/cnr_eq_lms.v $(RTL_DIR)/cnr_eq_symbol.v $(RTL_DIR)/cnr_eq.v \
	$(RTL_DIR)/cnr_context_ram.v $(RTL_DIR)/cnr_ram_1r1w.v $(RTL_DIR)/sva/cnr_eq_sva.sv
EQ_TESTS := postcursor lms freeze back_to_back
EQ_PILOT_TESTS := pilots
EQ_TAP_BUILDS := 8 4

# bench build and runs in folder $(1) for the tests in $(2), at every tap count
define eq_bench
	@mkdir -p $(1)
	@status=0; \
	for taps in $(EQ_TAP_BUILDS); do \
	  $(if $(VECTORS_READY),,$(PYTHON) $(EQ_UNIT)/gen_eq_vectors.py $(1)/vec$$taps $$taps || exit 1;) \
	  $(VERILATOR) --binary --timing --assert -Wall -I$(RTL_DIR) -GFF_TAPS=$$taps --top-module tb_eq \
	    -Mdir $(1)/obj$$taps -o tb_eq $(EQ_UNIT)/tb_eq.sv $(EQ_SOURCES) > $(1)/build$$taps.log 2>&1 \
	    || { echo "FAIL eq build with $$taps taps"; cat $(1)/build$$taps.log; exit 1; }; \
	  for test in $(2); do \
	    $(1)/obj$$taps/tb_eq +test=$$test +dir=$(1)/vec$$taps > $(1)/$$test$$taps.log 2>&1 \
	      || status=1; \
	    { grep -E '^(PASS|FAIL)' $(1)/$$test$$taps.log || echo "FAIL $$test: no verdict"; } \
	      | sed "s/$$/ ($$taps taps)/"; \
	    grep -q '^PASS' $(1)/$$test$$taps.log || status=1; \
	  done; \
	done; \
	exit $$status
endef

.PHONY: test-eq test-eq-pilots
test-eq:
	$(call eq_bench,$(EQ_BUILD),$(EQ_TESTS))

# pilot blocks adapt with the training step, as on every known symbol
test-eq-pilots:
	$(call eq_bench,$(EQ_BUILD)/pilots,$(EQ_PILOT_TESTS))
