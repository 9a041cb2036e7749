# Reference model self-tests and the accuracy measure.

.PHONY: test-model accuracy

test-model: | $(LOGS)
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model/test_model.py dv/model/test_select.py 2>&1 | tee $(LOGS)/test_model.log

accuracy: | $(LOGS)
	$(PYTHON) dv/model/accuracy.py 2>&1 | tee $(LOGS)/test_accuracy.log
