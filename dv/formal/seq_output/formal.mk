# Sequencer output buffer proof and its covers
FORMAL_TARGETS += formal-seq_output

.PHONY: formal-seq_output
formal-seq_output:
	@mkdir -p $(BUILD)/formal/seq_output
	cd dv/formal/seq_output && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/seq_output/prove seq_output.sby prove
	cd dv/formal/seq_output && TMPDIR=/tmp sby -f -d $(abspath $(BUILD))/formal/seq_output/cover seq_output.sby cover
