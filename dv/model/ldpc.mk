LDPC_MEASURE := dv/model/ldpc_measure

.PHONY: test-ldpc-model ldpc-impl-loss

test-ldpc-model:
	$(PYTHON) $(LDPC_MEASURE)/check_model.py

# outside CI, long: one curve of N = 2304 takes about a quarter of an hour on one process
ldpc-impl-loss:
	nice -n 10 $(PYTHON) $(LDPC_MEASURE)/impl_loss.py --jobs 2 --out $(BUILD)/ldpc_impl_loss.json
