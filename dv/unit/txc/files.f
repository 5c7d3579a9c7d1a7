rtl/adl_pkg.sv
rtl/adl_txc.sv
dv/unit/txc/tb_txc.sv
