rtl/adl_pkg.sv
rtl/adl_miss_victim.sv
rtl/adl_miss_mshr.sv
rtl/adl_miss_wait.sv
rtl/adl_miss_fill.sv
rtl/adl_miss_wb.sv
rtl/adl_miss_fabric.sv
rtl/adl_miss.sv
dv/unit/miss/tb_miss.sv
