rtl/adl_pkg.sv
rtl/sim/fakeram_256x128.sv
rtl/sim/fakeram7_64x256.sv
rtl/adl_sram_1rw.sv
rtl/adl_clock_gate.sv
rtl/adl_tag.sv
