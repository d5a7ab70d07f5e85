# layout of each unit under the stock OpenROAD flow, with laypnr in place of openroad
LAYPNR ?= laypnr
EQCHECK ?= eqcheck
PNR_BUILD := $(BUILD)/pnr
PNR_UNITS ?= $(SYNTH_UNIT_MODULES)
PNR_CORES ?= 3
PNR_CONFIG := $(abspath pnr/config.mk)
PNR_RUN = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
  WORK_HOME=$(abspath $(PNR_BUILD)) OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-check
# one unit after another, each laid out and proved, then one check of the reports of every unit, so
# that a unit left out of PNR_UNITS or a failed run fails the check on its missing reports
pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit-$$unit pnr-eq-$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-check || status=1; \
	exit $$status

pnr-check:
	@$(PYTHON) pnr/check_layout.py --build $(PNR_BUILD) $(SYNTH_UNIT_MODULES)

# synthesis of the unit, then the whole flow from a clean folder
pnr-unit-%:
	@$(MAKE) --no-print-directory synth-unit-$* SYNTH_THREADS=$(PNR_CORES)
	@rm -rf $(foreach part,results logs reports objects,$(PNR_BUILD)/$(part)/asap7/cnr_rx/$*)
	@mkdir -p $(PNR_BUILD)
	@start=$$(date +%s); \
	$(PNR_RUN) PNR_TOP=$* PNR_NETLIST=$(abspath $(SYNTH_BUILD)/$*/$*.v) finish \
	  > $(PNR_BUILD)/$*.log 2>&1 || { tail -n 30 $(PNR_BUILD)/$*.log; exit 1; }; \
	echo "seconds $$(( $$(date +%s) - start ))" > $(PNR_BUILD)/reports/asap7/cnr_rx/$*/6_runtime.rpt

# the routed netlist against the unit's RTL, with the macros compared at their pins; eqcheck refuses
# inputs in its working folder, so they go one folder below
PNR_EQ_BUDGET ?= 1800

pnr-eq-%:
	@rm -rf $(PNR_BUILD)/eq/$* && mkdir -p $(PNR_BUILD)/eq/$*/in
	@cd $(PNR_BUILD)/eq/$*/in && \
	  $(GATESYN) ref --top $* --threads $(PNR_CORES) $(addprefix --lib ,$(SYNTH_MACRO_LIBS)) -D CNR_RAM_MACROS=1 \
	    $(addprefix -G ,$(SYNTH_PARAMS_$*)) -F $(abspath $(RTL_DIR))/$(SYNTH_FILE_LIST) \
	    --findings ref.found -o ref.v > ref.log 2>&1 || { tail -n 20 ref.log; exit 1; }
	@cp $(PNR_BUILD)/results/asap7/cnr_rx/$*/6_final.v $(PNR_BUILD)/eq/$*/in/net.v
	@cp -r $(SYNTH_BUILD)/$*/stages $(PNR_BUILD)/eq/$*/in/stages
	@for lib in $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS); do \
	  case $$lib in *.gz) zcat $$lib ;; *) cat $$lib ;; esac > $(PNR_BUILD)/eq/$*/in/$$(basename $$lib .gz); \
	done
	@cd $(PNR_BUILD)/eq/$* && { \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$*'"; \
	  echo "verilog_design2_top: '$*'"; \
	  echo "liberty_files: [$$(cd in && ls *.lib | sed 's|^|in/|' | paste -sd, | sed 's/,/, /g')]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $$(grep -qE '^(x|undriven|full_case|parallel_case) ' in/ref.found && echo dont_care || echo free)"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "budget_wall_s: $(PNR_EQ_BUDGET)"; \
	  echo "report_json: report.json"; \
	} > job.yaml
	@cd $(PNR_BUILD)/eq/$* && start=$$(date +%s); \
	if $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; then verdict=equivalent; else verdict="not proved (exit $$?)"; fi; \
	{ echo "equivalence $$verdict"; echo "seconds $$(( $$(date +%s) - start ))"; } > result.txt; \
	tail -n 3 eqcheck.log; cat result.txt
