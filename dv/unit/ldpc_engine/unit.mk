LDPC_ENGINE_UNIT := dv/unit/ldpc_engine
LDPC_ENGINE_BUILD := $(BUILD)/unit/ldpc_engine
LDPC_ENGINE_RTL := $(addprefix $(RTL_DIR)/,cnr_ram_1r1w.v cnr_ldpc_code_rom.v cnr_ldpc_engine_shifter.v \
  cnr_ldpc_engine_issue.v cnr_ldpc_engine_minsum.v cnr_ldpc_engine_update.v cnr_ldpc_engine_loader.v \
  cnr_ldpc_engine_output.v cnr_ldpc_engine.v)
LDPC_ENGINE_SVA := $(RTL_DIR)/sva/cnr_ldpc_engine_sva.sv
LDPC_ENGINE_SOURCES := $(LDPC_ENGINE_RTL) $(LDPC_ENGINE_SVA) $(LDPC_ENGINE_UNIT)/tb_ldpc_engine.sv
LDPC_ENGINE_FLAGS := --binary --timing --assert -Wall -Wno-fatal --build-jobs 2 -CFLAGS -O0 -I$(RTL_DIR) \
  --top-module tb_ldpc_engine -o tb_ldpc_engine
LDPC_ENGINE_VECTORS := $(PYTHON) $(LDPC_ENGINE_UNIT)/make_vectors.py

# test: vector case, bench options
LDPC_ENGINE_TESTS := codes:+refuse=20+stall=40+table=$(LDPC_ENGINE_BUILD)/cycles.txt \
  alone:+refuse=50+stall=200 limits:+refuse=0+stall=0 reset:+refuse=10+stall=20+reset=3000
LDPC_ENGINE_HAZARD_TESTS := hazard:+refuse=20+stall=40+budget=0

.PHONY: test-ldpc-engine
test-ldpc-engine:
	@mkdir -p $(LDPC_ENGINE_BUILD)
	$(VERILATOR) $(LDPC_ENGINE_FLAGS) -Mdir $(LDPC_ENGINE_BUILD)/obj $(LDPC_ENGINE_SOURCES) \
	  > $(LDPC_ENGINE_BUILD)/build.log 2>&1 || { tail -n 30 $(LDPC_ENGINE_BUILD)/build.log; exit 1; }
	$(VERILATOR) $(LDPC_ENGINE_FLAGS) -I$(LDPC_ENGINE_UNIT) '+define+CNR_LDPC_CODES_FILE="cnr_ldpc_codes_hazard.vh"' \
	  -Mdir $(LDPC_ENGINE_BUILD)/hazard_obj $(LDPC_ENGINE_SOURCES) \
	  > $(LDPC_ENGINE_BUILD)/hazard_build.log 2>&1 || { tail -n 30 $(LDPC_ENGINE_BUILD)/hazard_build.log; exit 1; }
	@status=0; \
	for t in $(LDPC_ENGINE_TESTS) $(LDPC_ENGINE_HAZARD_TESTS); do \
	  name=$${t%%:*}; options=$$(echo $${t#*:} | sed 's/+/ +/g'); case=$$name; \
	  test $$name = reset && case=codes; \
	  binary=$(LDPC_ENGINE_BUILD)/obj/tb_ldpc_engine; test $$name = hazard && binary=$(LDPC_ENGINE_BUILD)/hazard_obj/tb_ldpc_engine; \
	  $(LDPC_ENGINE_VECTORS) $$case $(LDPC_ENGINE_BUILD)/$$name || { echo "FAIL $$name: no vectors"; status=1; continue; }; \
	  echo "ldpc engine: $$name"; \
	  $$binary +vectors=$(LDPC_ENGINE_BUILD)/$$name $$options +seed=1 +verilator+rand+reset+2 +verilator+seed+1 \
	    > $(LDPC_ENGINE_BUILD)/$$name.log 2>&1; \
	  rc=$$?; tail -n 20 $(LDPC_ENGINE_BUILD)/$$name.log; \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS" $(LDPC_ENGINE_BUILD)/$$name.log || grep -q "^FAIL" $(LDPC_ENGINE_BUILD)/$$name.log; then \
	    echo "FAIL ldpc engine $$name"; status=1; fi; \
	done; exit $$status

