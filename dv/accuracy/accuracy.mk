# Slow, so kept out of the test list
.PHONY: accuracy
accuracy:
	@mkdir -p $(BUILD)/accuracy
	$(PYTHON) dv/accuracy/accuracy.py 2>&1 | tee $(BUILD)/accuracy/accuracy.log; exit $${PIPESTATUS[0]}
