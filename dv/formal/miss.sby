[tasks]
prove
cover
progress

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 24
progress: mode bmc
progress: depth 32

[engines]
# abc takes the progress check to depth 32 in about 180 s of CPU
prove: smtbmc yices
cover: smtbmc yices
progress: abc bmc3

[script]
# yosys cannot read the concurrent assertions of the units, so the units are
# read with assertions ignored and every proof obligation is an instance of
# fv_assert, fv_assume or fv_cover, read on its own beforehand
read_slang fv_assert.sv fv_assume.sv fv_cover.sv
prove: read_slang --ignore-assertions --top fv_miss adl_pkg.sv adl_miss_mshr.sv adl_miss_wait.sv adl_miss_fill.sv adl_miss_victim.sv adl_miss_wb.sv adl_miss_fabric.sv adl_miss.sv fv_miss.sv
cover: read_slang --ignore-assertions --top fv_miss adl_pkg.sv adl_miss_mshr.sv adl_miss_wait.sv adl_miss_fill.sv adl_miss_victim.sv adl_miss_wb.sv adl_miss_fabric.sv adl_miss.sv fv_miss.sv
progress: read_slang --ignore-assertions -G Progress=1 --top fv_miss adl_pkg.sv adl_miss_mshr.sv adl_miss_wait.sv adl_miss_fill.sv adl_miss_victim.sv adl_miss_wb.sv adl_miss_fabric.sv adl_miss.sv fv_miss.sv
prep -top fv_miss

[files]
dv/formal/fv_assert.sv
dv/formal/fv_assume.sv
dv/formal/fv_cover.sv
dv/formal/fv_miss.sv
rtl/adl_pkg.sv
rtl/adl_miss_mshr.sv
rtl/adl_miss_wait.sv
rtl/adl_miss_fill.sv
rtl/adl_miss_victim.sv
rtl/adl_miss_wb.sv
rtl/adl_miss_fabric.sv
rtl/adl_miss.sv
