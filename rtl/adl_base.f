// packages
rtl/adl_pkg.sv
rtl/adl_sig_h3_pkg.sv

// wrappers
rtl/adl_reset_sync.sv
rtl/adl_clock_gate.sv
rtl/adl_sram_1rw.sv

// macro models for simulation and lint
rtl/sim/fakeram_256x128.sv
rtl/sim/fakeram7_64x256.sv

// tags and data
rtl/adl_tag.sv
rtl/adl_data.sv

// load and store pipeline
rtl/adl_pipe_load.sv
rtl/adl_pipe_sbuf.sv
rtl/adl_pipe_dqueue.sv
rtl/adl_pipe_drain.sv
rtl/adl_pipe.sv

// misses
rtl/adl_miss_mshr.sv
rtl/adl_miss_wait.sv
rtl/adl_miss_fill.sv
rtl/adl_miss_victim.sv
rtl/adl_miss_wb.sv
rtl/adl_miss_fabric.sv
rtl/adl_miss.sv

// snoops, transactions, signature and registers
rtl/adl_snoop.sv
rtl/adl_txc.sv
rtl/adl_sig.sv
rtl/adl_regs.sv

// top
rtl/adl_l1.sv
