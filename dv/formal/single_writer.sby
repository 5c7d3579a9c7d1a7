[tasks]
base
sig
cover

[options]
base: mode bmc
base: depth 12
sig: mode bmc
sig: depth 12
cover: mode cover
cover: depth 21
vcd_sim on

[engines]
# Bitwuzla finishes first on every task. Yices and abc bmc3 stalled on step 4,
# where the warm start first reaches the pipes, and boolector on step 9.
smtbmc bitwuzla

[script]
# the whole block in a reduced configuration, with the data macros and the
# clock gate replaced by formal stand-ins; the simulation checks at the end of
# adl_l1 are left out through SYNTHESIS
read_slang fv_assert.sv fv_assume.sv fv_cover.sv
base: read_slang --ignore-assertions -D SYNTHESIS --top fv_single_writer adl_pkg.sv adl_sig_h3_pkg.sv adl_reset_sync.sv fv_clock_gate.sv fakeram_256x128.sv fakeram7_64x256.sv adl_sram_1rw.sv adl_tag.sv adl_data.sv adl_pipe_load.sv adl_pipe_sbuf.sv adl_pipe_dqueue.sv adl_pipe_drain.sv adl_pipe.sv adl_miss_mshr.sv adl_miss_wait.sv adl_miss_fill.sv adl_miss_victim.sv adl_miss_wb.sv adl_miss_fabric.sv adl_miss.sv adl_snoop.sv adl_txc.sv adl_sig.sv adl_regs.sv adl_l1.sv fv_single_writer.sv
cover: read_slang --ignore-assertions -D SYNTHESIS -G Focus=1 --top fv_single_writer adl_pkg.sv adl_sig_h3_pkg.sv adl_reset_sync.sv fv_clock_gate.sv fakeram_256x128.sv fakeram7_64x256.sv adl_sram_1rw.sv adl_tag.sv adl_data.sv adl_pipe_load.sv adl_pipe_sbuf.sv adl_pipe_dqueue.sv adl_pipe_drain.sv adl_pipe.sv adl_miss_mshr.sv adl_miss_wait.sv adl_miss_fill.sv adl_miss_victim.sv adl_miss_wb.sv adl_miss_fabric.sv adl_miss.sv adl_snoop.sv adl_txc.sv adl_sig.sv adl_regs.sv adl_l1.sv fv_single_writer.sv
sig: read_slang --ignore-assertions -D SYNTHESIS -G SigBuild=1 --top fv_single_writer adl_pkg.sv adl_sig_h3_pkg.sv adl_reset_sync.sv fv_clock_gate.sv fakeram_256x128.sv fakeram7_64x256.sv adl_sram_1rw.sv adl_tag.sv adl_data.sv adl_pipe_load.sv adl_pipe_sbuf.sv adl_pipe_dqueue.sv adl_pipe_drain.sv adl_pipe.sv adl_miss_mshr.sv adl_miss_wait.sv adl_miss_fill.sv adl_miss_victim.sv adl_miss_wb.sv adl_miss_fabric.sv adl_miss.sv adl_snoop.sv adl_txc.sv adl_sig.sv adl_regs.sv adl_l1.sv fv_single_writer.sv
prep -top fv_single_writer
flatten
# warm start: line state and pseudo-LRU are free through the reset cycle and
# the two synchronizer cycles, and the harness limits them to legal values
abstract -state -initstates 3 w:u_dut.u_tag.mesi_q w:u_dut.u_tag.lru_q
# split wide cells by use, so the line data that no property reads is dropped
splitcells
opt_clean

[files]
dv/formal/fv_assert.sv
dv/formal/fv_assume.sv
dv/formal/fv_cover.sv
dv/formal/fv_single_writer.sv
dv/formal/fv_clock_gate.sv
dv/formal/fakeram_256x128.sv
dv/formal/fakeram7_64x256.sv
rtl/adl_pkg.sv
rtl/adl_sig_h3_pkg.sv
rtl/adl_reset_sync.sv
rtl/adl_sram_1rw.sv
rtl/adl_tag.sv
rtl/adl_data.sv
rtl/adl_pipe_load.sv
rtl/adl_pipe_sbuf.sv
rtl/adl_pipe_dqueue.sv
rtl/adl_pipe_drain.sv
rtl/adl_pipe.sv
rtl/adl_miss_mshr.sv
rtl/adl_miss_wait.sv
rtl/adl_miss_fill.sv
rtl/adl_miss_victim.sv
rtl/adl_miss_wb.sv
rtl/adl_miss_fabric.sv
rtl/adl_miss.sv
rtl/adl_snoop.sv
rtl/adl_txc.sv
rtl/adl_sig.sv
rtl/adl_regs.sv
rtl/adl_l1.sv
