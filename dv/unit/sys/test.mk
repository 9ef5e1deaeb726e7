# ============================================================================
# test.mk : system unit tests
# ============================================================================

SYS_TB    := dv/unit/sys
SYS_LISTS := $(RTL_ROOT)/lib/lib.f $(RTL_ROOT)/sys/sys.f
SYS_EXTRA := $(SYS_TB)/tb_sys.vlt $(RTL_ROOT)/checkers/brn_sys_checker.sv \
             $(RTL_ROOT)/checkers/brn_sys_bind.sv \
             $(RTL_ROOT)/checkers/brn_cover_sys.sv $(RTL_ROOT)/checkers/brn_cover_sys_bind.sv \
             --vpi -CFLAGS -I$(CURDIR)/$(SYS_TB) -CFLAGS -std=c++17

$(eval $(call verilated_test,test-sys,brn_sys,$(SYS_LISTS),$(SYS_TB)/tb_sys.cpp,$(SYS_EXTRA)))

# ---- Register header ---------------------------------------------------------

# The C check of the register header runs ahead of the testbench. Its expected values
# are written from the specification's tables into the build folder.
SYS_HEADER_DIR := $(BUILD)/test/test-sys-header
SYS_HEADER_BIN := $(SYS_HEADER_DIR)/tb_brn_regs

.PHONY: test-sys-header
test-sys-header:
	@mkdir -p $(SYS_HEADER_DIR)
	python3 scripts/gen_reg_table.py --c $(SYS_HEADER_DIR)/brn_regs_expected.h
	$(CC) -std=c99 -pedantic -Wall -Wextra -Werror -O1 -Isw/include -I$(SYS_HEADER_DIR) \
	  -o $(SYS_HEADER_BIN) $(SYS_TB)/tb_brn_regs.c
	$(SYS_HEADER_BIN)

test-sys: test-sys-header

UNIT_TESTS += test-sys
