# Known-issue waivers of run_test.py

SCRIPTS_BUILD := $(BUILD)/scripts

$(SCRIPTS_BUILD)/waivers/done: dv/scripts/run_test.py dv/scripts/test_waivers.py doc/known_issues.rst
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) run_test-waivers -- $(PYTHON) dv/scripts/test_waivers.py
	@touch $@

.PHONY: test-scripts
UNIT_TESTS += test-scripts
test-scripts: $(SCRIPTS_BUILD)/waivers/done
