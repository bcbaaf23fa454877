# DFE look-ahead proof
FORMAL_TARGETS += formal-dfe

.PHONY: formal-dfe
formal-dfe:
	mkdir -p build/dfe
	cd dv/formal/dfe && TMPDIR=/tmp sby -f -d $(CURDIR)/build/dfe/formal dfe.sby
