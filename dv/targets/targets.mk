TARGETS_DIR := dv/targets
TARGETS_FIGURES := arrival detect false-alarm loss-qpsk loss-8psk capture
TARGETS_VERILATOR_FLAGS ?=
TARGETS_RUN = $(PYTHON) $(TARGETS_DIR)/run_targets.py \
	$(if $(TARGETS_VERILATOR_FLAGS),--verilator-flags='$(TARGETS_VERILATOR_FLAGS)')

.PHONY: targets targets-build $(addprefix targets-,$(TARGETS_FIGURES)) \
	$(addprefix test-targets-,$(TARGETS_FIGURES)) $(addprefix sim-targets-,$(TARGETS_FIGURES))

# the specification's counts, outside CI. The runs share one bench build, so make -j can run them side by side
targets: $(addprefix targets-,$(TARGETS_FIGURES))

targets-build:
	$(TARGETS_RUN) --build $(BUILD)/tb-verilator build

$(addprefix targets-,$(TARGETS_FIGURES)): targets-%: targets-build
	$(TARGETS_RUN) --build $(BUILD)/tb-verilator --full --prebuilt $*

# reduced counts, in the test list
$(addprefix test-targets-,$(TARGETS_FIGURES)): test-targets-%:
	$(TARGETS_RUN) --build $(BUILD)/tb-verilator $*

# reduced counts in the simulator, whose command line SIM_TOP_CMD comes from tools/
$(addprefix sim-targets-,$(TARGETS_FIGURES)): sim-targets-%:
	$(TARGETS_RUN) --build $(BUILD)/tb-sim --tool sim --sim-cmd '$(SIM_TOP_CMD)' \
		--error-pattern '$(SIM_ERROR_PATTERN)' $*
