TESTS += model_selfcheck model_qr_bound

MODEL_CHECKS := rsqrt child_order search_llrs bias schedule channel_timing timing_table pack gen_case

.PHONY: test-model_selfcheck test-model_qr_bound
test-model_selfcheck:
	@dv/scripts/run_test.sh model_selfcheck $(PYTHON) dv/model/test_model.py $(MODEL_CHECKS)

test-model_qr_bound:
	@dv/scripts/run_test.sh model_qr_bound $(PYTHON) dv/model/test_model.py qr_bound
