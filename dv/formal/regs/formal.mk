# Register bank force, soft reset and counter proof, with its covers
FORMAL_TARGETS += formal-regs

.PHONY: formal-regs
formal-regs:
	@mkdir -p $(BUILD)/formal/regs
	cd dv/formal/regs && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/regs/prove regs.sby prove
	cd dv/formal/regs && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/regs/cover regs.sby cover
