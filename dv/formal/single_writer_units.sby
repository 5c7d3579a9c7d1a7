[tasks]
base
sig
cover
race

[options]
base: mode bmc
base: depth 9
sig: mode bmc
sig: depth 9
cover: mode cover
cover: depth 15
race: mode cover
race: depth 11
vcd_sim on

[engines]
# Boolector, yices and abc bmc3 were slower from the first steps of the
# bounded proofs, and abc pdr proved nothing in 14 minutes, so they run
# bitwuzla alone. Bitwuzla found no answer at step 10 of the cover task in
# 15 minutes, where boolector takes seconds.
base: smtbmc bitwuzla
sig: smtbmc bitwuzla
race: smtbmc bitwuzla
cover: smtbmc boolector

[script]
# the units that hold and change line state, with the pipes, data array,
# transaction controller and signature replaced by harness inputs
read_slang fv_assert.sv fv_assume.sv fv_cover.sv
base: read_slang --ignore-assertions --top fv_single_writer_units adl_pkg.sv fakeram7_64x256.sv adl_sram_1rw.sv adl_tag.sv adl_miss_mshr.sv adl_miss_wait.sv adl_miss_fill.sv adl_miss_victim.sv adl_miss_wb.sv adl_miss_fabric.sv adl_miss.sv adl_snoop.sv fv_single_writer_units.sv
cover: read_slang --ignore-assertions --top fv_single_writer_units adl_pkg.sv fakeram7_64x256.sv adl_sram_1rw.sv adl_tag.sv adl_miss_mshr.sv adl_miss_wait.sv adl_miss_fill.sv adl_miss_victim.sv adl_miss_wb.sv adl_miss_fabric.sv adl_miss.sv adl_snoop.sv fv_single_writer_units.sv
sig: read_slang --ignore-assertions -G SigBuild=1 --top fv_single_writer_units adl_pkg.sv fakeram7_64x256.sv adl_sram_1rw.sv adl_tag.sv adl_miss_mshr.sv adl_miss_wait.sv adl_miss_fill.sv adl_miss_victim.sv adl_miss_wb.sv adl_miss_fabric.sv adl_miss.sv adl_snoop.sv fv_single_writer_units.sv
race: read_slang --ignore-assertions -G Race=1 --top fv_single_writer_units adl_pkg.sv fakeram7_64x256.sv adl_sram_1rw.sv adl_tag.sv adl_miss_mshr.sv adl_miss_wait.sv adl_miss_fill.sv adl_miss_victim.sv adl_miss_wb.sv adl_miss_fabric.sv adl_miss.sv adl_snoop.sv fv_single_writer_units.sv
prep -top fv_single_writer_units
flatten
# Set 0 holds the watched line. Its line state and pseudo-LRU load arbitrary
# values in the reset cycle for the warm start, and the state of every other
# set is free in every cycle.
abstract -state -initstates 1 -rtlilslice 15:0 w:u_tag.mesi_q
abstract -state -initstates 1 -rtlilslice 6:0 w:u_tag.lru_q
abstract -state -rtlilslice 1023:16 w:u_tag.mesi_q
abstract -state -rtlilslice 511:8 w:u_tag.r_q
abstract -state -rtlilslice 511:8 w:u_tag.w_q
abstract -state -rtlilslice 447:7 w:u_tag.lru_q
splitcells
opt_clean

[files]
dv/formal/fv_assert.sv
dv/formal/fv_assume.sv
dv/formal/fv_cover.sv
dv/formal/fv_single_writer_units.sv
dv/formal/fakeram7_64x256.sv
rtl/adl_pkg.sv
rtl/adl_sram_1rw.sv
rtl/adl_tag.sv
rtl/adl_miss_mshr.sv
rtl/adl_miss_wait.sv
rtl/adl_miss_fill.sv
rtl/adl_miss_victim.sv
rtl/adl_miss_wb.sv
rtl/adl_miss_fabric.sv
rtl/adl_miss.sv
rtl/adl_snoop.sv
