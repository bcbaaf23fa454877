# Register header check: dfy_regs.h against the register map in dfy_pkg

REGS_BUILD := $(BUILD)/regs-header

.PHONY: test-regs-header
UNIT_TESTS += test-regs-header

$(REGS_BUILD)/sv/Vdfy_regs_dump: rtl/dfy_pkg.sv dv/regs/dfy_regs_dump.sv
	@mkdir -p $(REGS_BUILD)
	$(VERILATOR) --binary -Wall -Wno-fatal --top-module dfy_regs_dump -Mdir $(REGS_BUILD)/sv \
		rtl/dfy_pkg.sv dv/regs/dfy_regs_dump.sv > $(REGS_BUILD)/verilator.log 2>&1

$(REGS_BUILD)/c_dump: include/dfy_regs.h dv/regs/dfy_regs_dump.c
	@mkdir -p $(REGS_BUILD)
	$(CC) -std=c99 -Wall -Wextra -Werror -Iinclude -o $@ dv/regs/dfy_regs_dump.c

test-regs-header: $(REGS_BUILD)/sv/Vdfy_regs_dump $(REGS_BUILD)/c_dump
	$(REGS_BUILD)/sv/Vdfy_regs_dump | grep -E '^[A-Z]' | sort > $(REGS_BUILD)/pkg.txt
	$(REGS_BUILD)/c_dump | sort > $(REGS_BUILD)/header.txt
	$(RUN_TEST) regs-header -- sh -c 'if diff $(REGS_BUILD)/pkg.txt $(REGS_BUILD)/header.txt; \
		then echo "TEST regs-header PASS"; \
		else echo "TEST regs-header FAIL: dfy_regs.h differs from dfy_pkg (lines above)"; exit 1; fi'
