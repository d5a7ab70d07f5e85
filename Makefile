BUILD ?= build
RTL_DIR := rtl
VERILATOR ?= verilator
SLANG ?= slang
SBY ?= sby
PYTHON ?= python3

# a compiler cache in the build folder, so that the Verilator runtime and unchanged bench files compile once a run
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

# shipped builds and the parameter sets that are tested besides them
SHIPPED := 32 16 64
LINT_VARIANTS := -GMAX_PREAMBLE=64 -GMAX_PREAMBLE=256 -GFF_TAPS=4
LDPC_SHIPPED := 32 16 64 32_e1 32_e4
LDPC_LINT_VARIANTS := -GCMD_DEPTH=32

.PHONY: all lint test elab formal signoff mutants clean
all: lint test elab signoff

lint:
	@set -e; for n in $(SHIPPED); do \
	  echo "lint: $(RTL_DIR)/cnr_rx_$$n.f"; \
	  $(VERILATOR) --lint-only -Wall $(RTL_DIR)/lint_waivers.vlt -F $(RTL_DIR)/cnr_rx_$$n.f --top-module cnr_rx; \
	  $(SLANG) -q --error-limit=20 -F $(RTL_DIR)/cnr_rx_$$n.f --top cnr_rx; \
	done
	@set -e; for g in $(LINT_VARIANTS); do \
	  echo "lint: $(RTL_DIR)/cnr_rx_32.f $$g"; \
	  $(VERILATOR) --lint-only -Wall $(RTL_DIR)/lint_waivers.vlt -F $(RTL_DIR)/cnr_rx_32.f --top-module cnr_rx $$g; \
	done
	@set -e; for n in $(LDPC_SHIPPED); do \
	  echo "lint: $(RTL_DIR)/cnr_ldpc_$$n.f"; \
	  $(VERILATOR) --lint-only -Wall $(RTL_DIR)/lint_waivers.vlt -F $(RTL_DIR)/cnr_ldpc_$$n.f --top-module cnr_ldpc; \
	  $(SLANG) -q --error-limit=20 -F $(RTL_DIR)/cnr_ldpc_$$n.f --top cnr_ldpc; \
	done
	@set -e; for g in $(LDPC_LINT_VARIANTS); do \
	  echo "lint: $(RTL_DIR)/cnr_ldpc_32.f $$g"; \
	  $(VERILATOR) --lint-only -Wall $(RTL_DIR)/lint_waivers.vlt -F $(RTL_DIR)/cnr_ldpc_32.f --top-module cnr_ldpc $$g; \
	done

# the benches build with coverage, and make coverage reports their data
test:
	@$(PYTHON) dv/run_tests.py --list dv/tests.txt --known dv/known_failures.txt --logs $(BUILD)/logs \
	  --coverage $(BUILD)/coverage

formal:
	@$(PYTHON) dv/run_tests.py --list dv/formal.txt --known dv/known_failures.txt --logs $(BUILD)/logs

# the window proof of burst control with the output unit runs past half an hour on a slow machine
signoff:
	@$(PYTHON) dv/run_tests.py --list dv/signoff.txt --known dv/known_failures.txt --logs $(BUILD)/logs \
	  --timeout 3600

mutants:
	@$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants

clean:
	rm -rf $(BUILD)

# a bench's Verilator command, rewritten only when it changes, so that a binary made by a file rule is
# built again when coverage is switched on or off
.PHONY: FORCE
%/verilator.cmd: FORCE
	@mkdir -p $(@D)
	@echo '$(VERILATOR)' | cmp -s - $@ || echo '$(VERILATOR)' > $@

include tools/tools.mk
-include $(wildcard dv/unit/*/unit.mk)
-include $(wildcard dv/tb/tb.mk)
-include $(wildcard dv/tb_ldpc/tb_ldpc.mk)
-include $(wildcard dv/model/model.mk)
-include $(wildcard dv/model/ldpc.mk)
-include $(wildcard dv/formal/ldpc_bank/ldpc_bank.mk)
-include $(wildcard dv/coverage/coverage.mk)
-include $(wildcard dv/targets/targets.mk)
