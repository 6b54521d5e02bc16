MODEL_BUILD := $(BUILD)/model
MODEL_TESTS := fft cordic tables ingress fine_sync pss_invariant detect dmrs float meas meas_log tracking block \
  pss cand search search_control
MODEL_RUN := env PYTHONPATH=dv/py $(PYTHON) -m ffmodel

UNIT_TESTS += $(addprefix test-model-,$(MODEL_TESTS))

.PHONY: $(addprefix test-model-,$(MODEL_TESTS))

$(addprefix test-model-,$(MODEL_TESTS)): test-model-%:
	@mkdir -p $(MODEL_BUILD)
	@$(RUN_TEST) test-model-$* $(MODEL_BUILD)/test-model-$*.log \
	  env PYTHONPATH=dv/py FFMODEL_WORK=$(MODEL_BUILD)/work $(PYTHON) dv/py/tests/run.py $*
