# Model self-tests and cross-checks against py3gpp
TESTS += model

.PHONY: test-model
test-model:
	@mkdir -p $(BUILD_DIR)/model
	$(PYTHON) -m pytest -q -p no:cacheprovider model/tests --junitxml=$(BUILD_DIR)/model/pytest.xml; \
	  status=$$?; \
	  if [ $$status -eq 5 ]; then echo "no model test ran"; exit 1; fi; \
	  exit $$status
