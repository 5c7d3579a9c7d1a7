rtl/adl_pkg.sv
rtl/adl_snoop.sv
dv/unit/snoop/tb_snoop.sv
