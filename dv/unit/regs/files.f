rtl/adl_pkg.sv
rtl/adl_regs.sv
dv/unit/regs/tb_regs.sv
dv/unit/regs/adl_regs_header.c
