TARGETS_DIR := dv/targets
TARGETS_FIGURES := arrival detect false-alarm loss-qpsk loss-8psk capture
TARGETS_SCREENS := capture-beyond capture-limit capture-decode
TARGETS_REDUCED_SCREENS := capture-decode
TARGETS_PROCESSES ?= 3
TARGETS_DUT ?=
TARGETS_VERILATOR_FLAGS ?=
SCREEN_PREAMBLE ?=
SCREEN_LEVEL ?=
SCREEN_SIZE ?=
TARGETS_RUN = $(PYTHON) $(TARGETS_DIR)/run_targets.py $(if $(TB_JOBS),--jobs $(TB_JOBS)) \
	$(if $(TARGETS_VERILATOR_FLAGS),--verilator-flags='$(TARGETS_VERILATOR_FLAGS)')

.PHONY: targets $(addprefix targets-,$(TARGETS_FIGURES) $(TARGETS_SCREENS)) \
  $(addprefix test-targets-,$(TARGETS_FIGURES) $(TARGETS_REDUCED_SCREENS)) test-targets-build

# the specification's counts in the simulator, outside CI. SIM_TOP_CMD comes from tools/
targets: $(addprefix targets-,$(TARGETS_FIGURES))

$(addprefix targets-,$(TARGETS_FIGURES)): targets-%:
	$(TARGETS_RUN) --build $(BUILD)/tb-sim --tool sim --sim-cmd '$(SIM_TOP_CMD)' \
		--error-pattern '$(SIM_ERROR_PATTERN)' --full $*

# long screens of the capture check in the simulator, outside CI and make targets, in parts that run
# TARGETS_PROCESSES at a time, on the RTL of this tree or of the rtl/ folder in TARGETS_DUT. SCREEN_PREAMBLE
# is a length or mixed, SCREEN_LEVEL the Es/N0 (3, 5, 7 or 10 dB) and SCREEN_SIZE the bursts per sign, each
# the screen's own default when empty
$(addprefix targets-,$(TARGETS_SCREENS)): targets-%:
	$(TARGETS_RUN) --build $(BUILD)/tb-sim --tool sim --sim-cmd '$(SIM_TOP_CMD)' \
		--error-pattern '$(SIM_ERROR_PATTERN)' --full --processes $(TARGETS_PROCESSES) \
		$(if $(SCREEN_PREAMBLE),--preamble $(SCREEN_PREAMBLE)) $(if $(SCREEN_LEVEL),--level $(SCREEN_LEVEL)) \
		$(if $(SCREEN_SIZE),--size $(SCREEN_SIZE)) $(if $(TARGETS_DUT),--dut $(TARGETS_DUT)) $*

# reduced counts in Verilator, in the test list
$(addprefix test-targets-,$(TARGETS_FIGURES) $(TARGETS_REDUCED_SCREENS)): test-targets-%:
	$(TARGETS_RUN) --build $(BUILD)/tb-verilator $*

# the Verilator bench build of the reduced runs, which the test runner makes before them
test-targets-build:
	$(TARGETS_RUN) --build $(BUILD)/tb-verilator --build-only
