rtl/regs/ut_regs.sv
