LDPC_ENGINE_UNIT := dv/unit/ldpc_engine
LDPC_ENGINE_BUILD := $(BUILD)/unit/ldpc_engine
LDPC_ENGINE_RTL := $(addprefix $(RTL_DIR)/,cnr_ram_1r1w.v cnr_ldpc_code_rom.v cnr_ldpc_engine_shifter.v \
  cnr_ldpc_engine_issue.v cnr_ldpc_engine_minsum.v cnr_ldpc_engine_update.v cnr_ldpc_engine_loader.v \
  cnr_ldpc_engine_output.v cnr_ldpc_engine.v)
LDPC_ENGINE_SVA := $(RTL_DIR)/sva/cnr_ldpc_engine_sva.sv $(RTL_DIR)/sva/cnr_ldpc_engine_shifter_sva.sv
LDPC_ENGINE_SOURCES := $(LDPC_ENGINE_RTL) $(LDPC_ENGINE_SVA) $(LDPC_ENGINE_UNIT)/tb_ldpc_engine.sv
# The settle code, mostly the shifters' muxes, runs once and takes the longest to optimize, so only the
# code that runs every cycle is compiled with -O1.
LDPC_ENGINE_FLAGS := --binary --timing --assert -Wall -Wno-fatal --build-jobs 2 -I$(RTL_DIR) \
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 \
  --top-module tb_ldpc_engine -o tb_ldpc_engine
LDPC_ENGINE_VECTORS := $(PYTHON) $(LDPC_ENGINE_UNIT)/make_vectors.py

# test: vector case, bench options
LDPC_ENGINE_TESTS := codes:+refuse=20+stall=40+table=$(LDPC_ENGINE_BUILD)/cycles.txt \
  alone:+refuse=50+stall=200 limits:+refuse=0+stall=1500+held=1 reset:+refuse=10+stall=20+reset=3000
LDPC_ENGINE_HAZARD_TESTS := hazard:+refuse=20+stall=40+budget=0+deep=1

# cases to run, by name, separated by spaces or commas; empty, both benches are built and no case runs
LDPC_ENGINE_CASES ?= codes alone limits reset hazard
LDPC_ENGINE_COMMA := ,
override LDPC_ENGINE_CASES := $(subst $(LDPC_ENGINE_COMMA), ,$(LDPC_ENGINE_CASES))
LDPC_ENGINE_SELECTED := $(foreach t,$(LDPC_ENGINE_TESTS) $(LDPC_ENGINE_HAZARD_TESTS),\
  $(if $(filter $(firstword $(subst :, ,$(t))),$(LDPC_ENGINE_CASES)),$(t)))
LDPC_ENGINE_UNKNOWN := $(filter-out $(foreach t,$(LDPC_ENGINE_TESTS) $(LDPC_ENGINE_HAZARD_TESTS),\
  $(firstword $(subst :, ,$(t)))),$(LDPC_ENGINE_CASES))
LDPC_ENGINE_MAIN_BUILD := $(if $(strip $(LDPC_ENGINE_CASES)),$(filter-out hazard,$(LDPC_ENGINE_CASES)),all)
LDPC_ENGINE_HAZARD_BUILD := $(if $(strip $(LDPC_ENGINE_CASES)),$(filter hazard,$(LDPC_ENGINE_CASES)),all)

.PHONY: test-ldpc-engine
test-ldpc-engine:
	$(if $(LDPC_ENGINE_UNKNOWN),@echo "no ldpc engine case $(LDPC_ENGINE_UNKNOWN)"; exit 1)
	@mkdir -p $(LDPC_ENGINE_BUILD)
	$(if $(LDPC_ENGINE_MAIN_BUILD),$(VERILATOR) $(LDPC_ENGINE_FLAGS) -Mdir $(LDPC_ENGINE_BUILD)/obj $(LDPC_ENGINE_SOURCES) \
	  > $(LDPC_ENGINE_BUILD)/build.log 2>&1 || { tail -n 30 $(LDPC_ENGINE_BUILD)/build.log; exit 1; })
	$(if $(LDPC_ENGINE_HAZARD_BUILD),$(VERILATOR) $(LDPC_ENGINE_FLAGS) -I$(LDPC_ENGINE_UNIT) '+define+CNR_LDPC_CODES_FILE="cnr_ldpc_codes_hazard.vh"' \
	  -Mdir $(LDPC_ENGINE_BUILD)/hazard_obj $(LDPC_ENGINE_SOURCES) \
	  > $(LDPC_ENGINE_BUILD)/hazard_build.log 2>&1 || { tail -n 30 $(LDPC_ENGINE_BUILD)/hazard_build.log; exit 1; })
	@status=0; made=; \
	for t in $(LDPC_ENGINE_SELECTED); do \
	  name=$${t%%:*}; options=$$(echo $${t#*:} | sed 's/+/ +/g'); case=$$name; \
	  test $$name = reset && case=codes; \
	  binary=$(LDPC_ENGINE_BUILD)/obj/tb_ldpc_engine; test $$name = hazard && binary=$(LDPC_ENGINE_BUILD)/hazard_obj/tb_ldpc_engine; \
	  case " $$made " in *" $$case "*) ;; *) made="$$made $$case"; \
	    $(LDPC_ENGINE_VECTORS) $$case $(LDPC_ENGINE_BUILD)/$$case || { echo "FAIL $$name: no vectors"; status=1; continue; };; \
	  esac; \
	  echo "ldpc engine: $$name"; \
	  $$binary +vectors=$(LDPC_ENGINE_BUILD)/$$case $$options +seed=1 +verilator+rand+reset+2 +verilator+seed+1 \
	    > $(LDPC_ENGINE_BUILD)/$$name.log 2>&1; \
	  rc=$$?; tail -n 20 $(LDPC_ENGINE_BUILD)/$$name.log; \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS" $(LDPC_ENGINE_BUILD)/$$name.log || grep -q "^FAIL" $(LDPC_ENGINE_BUILD)/$$name.log; then \
	    echo "FAIL ldpc engine $$name"; status=1; fi; \
	done; exit $$status

# the shifter against the reference rotation at every lifting size and shift
LDPC_SHIFTER_FORMAL := $(abspath $(BUILD))/formal/ldpc_shifter

.PHONY: formal-ldpc-shifter
formal-ldpc-shifter:
	@mkdir -p $(LDPC_SHIFTER_FORMAL)
	@status=0; for task in bmc cover; do \
	  (cd dv/formal/ldpc_shifter && TMPDIR=/tmp $(SBY) -f -d $(LDPC_SHIFTER_FORMAL)/$$task ldpc_shifter.sby $$task) || status=1; \
	done; exit $$status
