# Slew limiter and slip proof
FORMAL_TARGETS += formal-tr_slew

.PHONY: formal-tr_slew
formal-tr_slew:
	@mkdir -p $(BUILD)/formal/tr_slew
	cd dv/formal/tr_slew && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/tr_slew/prove tr_slew.sby
