LDPC_MEASURE := dv/model/ldpc_measure
LDPC_BUILD := $(BUILD)/ldpc

.PHONY: test-ldpc-codes ldpc-code-family ldpc-code-designs

# the committed code tables against a fresh run of their generator, then the codes as parsed
test-ldpc-codes:
	@mkdir -p $(LDPC_BUILD)
	$(PYTHON) $(RTL_DIR)/gen_ldpc_codes.py -o $(LDPC_BUILD)/cnr_ldpc_codes.vh \
	  --hazard $(LDPC_BUILD)/cnr_ldpc_codes_hazard.vh --report $(LDPC_BUILD)/codes_report.txt
	cmp $(RTL_DIR)/cnr_ldpc_codes.vh $(LDPC_BUILD)/cnr_ldpc_codes.vh
	cmp dv/unit/ldpc_engine/cnr_ldpc_codes_hazard.vh $(LDPC_BUILD)/cnr_ldpc_codes_hazard.vh
	$(PYTHON) $(LDPC_MEASURE)/check_codes.py

# frame error rates of the code family, outside CI (about an hour on two processes)
ldpc-code-family:
	@mkdir -p $(LDPC_BUILD)
	nice -n 10 $(PYTHON) $(LDPC_MEASURE)/code_family.py --processes 2 --output $(LDPC_BUILD)/code_family.txt

# alternative shift designs of some codes at the normal approximation plus 1.1 dB, outside CI
LDPC_DESIGN_CODES ?= 0 4 8 12
ldpc-code-designs:
	nice -n 10 $(PYTHON) $(LDPC_MEASURE)/code_designs.py --processes 2 --codes $(LDPC_DESIGN_CODES)

.PHONY: test-ldpc-model ldpc-impl-loss

test-ldpc-model:
	$(PYTHON) $(LDPC_MEASURE)/check_model.py

# outside CI: a few hours on two processes
ldpc-impl-loss:
	nice -n 10 $(PYTHON) $(LDPC_MEASURE)/impl_loss.py --jobs 2 --out $(BUILD)/ldpc_impl_loss.json
