# Self-checks of the decoder's reference models, and the slow accuracy run outside the test list
TESTS += ldpc_model_selfcheck
LDPC_TESTS += ldpc_model_selfcheck

.PHONY: test-ldpc_model_selfcheck ldpc-accuracy

test-ldpc_model_selfcheck:
	@dv/scripts/run_test.sh ldpc_model_selfcheck $(PYTHON) dv/ldpc/model/test_model.py

ldpc-accuracy:
	@mkdir -p $(BUILD)/ldpc_model
	$(PYTHON) dv/ldpc/accuracy/accuracy.py 2>&1 | tee $(BUILD)/ldpc_model/accuracy.log; \
	  exit $${PIPESTATUS[0]}
