rtl/adl_pkg.sv
rtl/adl_sig_h3_pkg.sv
rtl/adl_clock_gate.sv
rtl/adl_sig.sv
rtl/adl_snoop.sv
dv/unit/snoop/tb_snoop.sv
