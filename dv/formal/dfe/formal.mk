# DFE look-ahead proof
FORMAL_TARGETS += formal-dfe

.PHONY: formal-dfe
formal-dfe:
	@mkdir -p $(BUILD)/formal/dfe
	cd dv/formal/dfe && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/dfe/prove dfe.sby
