# Echo canceller slip proof, bounded. Too slow for make formal, so it runs on its own.
.PHONY: formal-ec_slip
formal-ec_slip:
	@mkdir -p $(BUILD)/formal/ec_slip
	cd dv/formal/ec_slip && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/ec_slip/prove ec_slip.sby
