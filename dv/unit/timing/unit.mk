TIMING_DIR := dv/unit/timing
TIMING_OUT := $(BUILD)/unit/timing
TIMING_RTL := $(addprefix $(RTL_DIR)/,cnr_context_ram.v cnr_ram_1r1w.v cnr_farrow.v cnr_timing_diff.v \
  cnr_timing_nco.v cnr_timing_arrival.v cnr_timing_seq.v cnr_timing_lock.v cnr_timing_line.v \
  cnr_timing_loop.v cnr_timing_estimator.v cnr_timing.v sva/cnr_timing_nco_sva.sv sva/cnr_timing_sva.sv)
TIMING_CASES := clean pilots drift control arrival
FORMAL_NCO_OUT := $(abspath $(BUILD))/formal/nco
SBY ?= sby

.PHONY: test-timing test-timing-strong formal-nco

$(TIMING_OUT)/vectors/preamble.hex $(TIMING_OUT)/strong_vectors/preamble.hex: $(TIMING_OUT)/%/preamble.hex: \
  $(TIMING_DIR)/gen_timing_vectors.py $(RTL_DIR)/gen_farrow_tables.py
	$(PYTHON) $(TIMING_DIR)/gen_timing_vectors.py --out $(TIMING_OUT)/$*

# the strong bursts run on a build and vectors of their own, because the test runner starts both targets at
# once and two builds in one folder break each other's precompiled headers
$(TIMING_OUT)/obj/Vtb_timing $(TIMING_OUT)/strong_obj/Vtb_timing: $(TIMING_OUT)/%/Vtb_timing: $(TIMING_DIR)/tb_timing.sv \
  $(TIMING_RTL) $(RTL_DIR)/cnr_farrow_tables.vh $(RTL_DIR)/cnr_defs.vh $(TIMING_OUT)/verilator.cmd
	@mkdir -p $(TIMING_OUT)/$*
	$(VERILATOR) --binary --timing --assert -Wall -I$(RTL_DIR) -Mdir $(TIMING_OUT)/$* --top-module tb_timing -j 2 \
	  $(TIMING_DIR)/tb_timing.sv $(TIMING_RTL)

$(TIMING_OUT)/lock_obj/Vtb_timing_lock: $(TIMING_DIR)/tb_timing_lock.sv $(RTL_DIR)/cnr_timing_lock.v $(RTL_DIR)/cnr_defs.vh \
  $(TIMING_OUT)/verilator.cmd
	@mkdir -p $(TIMING_OUT)/lock_obj
	$(VERILATOR) --binary --timing --assert -Wall -I$(RTL_DIR) -Mdir $(TIMING_OUT)/lock_obj --top-module tb_timing_lock -j 2 \
	  $(TIMING_DIR)/tb_timing_lock.sv $(RTL_DIR)/cnr_timing_lock.v

# the committed table must match its generator
test-timing: $(TIMING_OUT)/obj/Vtb_timing $(TIMING_OUT)/lock_obj/Vtb_timing_lock $(TIMING_OUT)/vectors/preamble.hex
	$(PYTHON) $(RTL_DIR)/gen_farrow_tables.py --out $(TIMING_OUT)/cnr_farrow_tables.vh
	@cmp $(TIMING_OUT)/cnr_farrow_tables.vh $(RTL_DIR)/cnr_farrow_tables.vh \
	  && echo "PASS timing_tables" || { echo "FAIL timing_tables: rtl/cnr_farrow_tables.vh differs from its generator"; exit 1; }
	$(TIMING_OUT)/lock_obj/Vtb_timing_lock +vectors=$(TIMING_OUT)/vectors
	@status=0; for c in $(TIMING_CASES); do \
	  $(TIMING_OUT)/obj/Vtb_timing +case=$$c +vectors=$(TIMING_OUT)/vectors || status=1; \
	done; exit $$status

# bursts above twice the unit radius, which the timing unit gets when the burst's gain is too high
test-timing-strong: $(TIMING_OUT)/strong_obj/Vtb_timing $(TIMING_OUT)/strong_vectors/preamble.hex
	$(TIMING_OUT)/strong_obj/Vtb_timing +case=strong +vectors=$(TIMING_OUT)/strong_vectors

formal-nco:
	@mkdir -p $(FORMAL_NCO_OUT)
	@status=0; for t in prove advance cover; do \
	  (cd dv/formal/nco && $(SBY) -f -d $(FORMAL_NCO_OUT)/$$t nco.sby $$t) || status=1; \
	done; exit $$status
