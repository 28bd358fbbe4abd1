# Mutant draw's operator table, and the mutant table against the tree
TESTS += mutant_draw

.PHONY: test-mutant_draw
test-mutant_draw:
	@mkdir -p $(BUILD_DIR)/mutant_draw
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/mutants --basetemp=$(BUILD_DIR)/mutant_draw/tmp \
	  --junitxml=$(BUILD_DIR)/mutant_draw/pytest.xml; \
	  status=$$?; \
	  if [ $$status -eq 5 ]; then echo "no mutant draw test ran"; exit 1; fi; \
	  exit $$status
