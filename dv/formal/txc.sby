[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 32

[engines]
smtbmc yices

[script]
read_slang fv_assert.sv fv_assume.sv fv_cover.sv
read_slang --ignore-assertions --top fv_txc adl_pkg.sv adl_txc.sv fv_txc.sv
prep -top fv_txc

[files]
dv/formal/fv_assert.sv
dv/formal/fv_assume.sv
dv/formal/fv_cover.sv
dv/formal/fv_txc.sv
rtl/adl_pkg.sv
rtl/adl_txc.sv
