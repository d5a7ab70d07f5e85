ACQ_DIR := $(BUILD)/unit/acq
ACQ_RTL := $(addprefix $(RTL_DIR)/,cnr_ram_1r1w.v cnr_context_ram.v cnr_acq_sum.v cnr_acq_delay.v \
  cnr_acq_hist.v cnr_acq_corr.v cnr_acq_track.v cnr_acq_freq.v cnr_acq_est.v cnr_acq.v)
ACQ_TABLES := $(RTL_DIR)/cnr_farrow_tables.vh $(RTL_DIR)/cnr_eta_table.vh
ACQ_SVA := $(RTL_DIR)/sva/cnr_context_ram_sva.sv $(RTL_DIR)/sva/cnr_acq_sva.sv
ACQ_TESTS := random bursts abutting edge isolation throughput strong

.PHONY: test-acq test-acq-false-alarm

$(ACQ_DIR)/obj/Vtb_acq: $(ACQ_RTL) $(ACQ_SVA) $(ACQ_TABLES) dv/unit/acq/tb_acq.sv $(ACQ_DIR)/verilator.cmd
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wall -Wno-DECLFILENAME -I$(RTL_DIR) --top-module tb_acq \
	  -Mdir $(ACQ_DIR)/obj -o Vtb_acq $(ACQ_RTL) $(ACQ_SVA) dv/unit/acq/tb_acq.sv > $(ACQ_DIR)/build.log

test-acq: | $(ACQ_DIR)
	@$(MAKE) --no-print-directory $(ACQ_DIR)/obj/Vtb_acq
	@status=0; for t in $(ACQ_TESTS); do \
	  $(PYTHON) dv/unit/acq/gen_acq.py --test $$t --out $(ACQ_DIR)/$$t > $(ACQ_DIR)/$$t.gen.log || status=1; \
	  $(ACQ_DIR)/obj/Vtb_acq +dir=$(ACQ_DIR)/$$t +test=$$t $$(test $$t = random && echo +max_found=2) || status=1; \
	done; exit $$status

# 10^6 noise-only positions on 32 carriers, a few minutes
test-acq-false-alarm: | $(ACQ_DIR)
	@$(MAKE) --no-print-directory $(ACQ_DIR)/obj/Vtb_acq
	@$(PYTHON) dv/unit/acq/gen_acq.py --test false_alarm --out $(ACQ_DIR)/false_alarm
	@$(ACQ_DIR)/obj/Vtb_acq +dir=$(ACQ_DIR)/false_alarm +test=false_alarm +max_found=2

$(ACQ_DIR):
	@mkdir -p $@
