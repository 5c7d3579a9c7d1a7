[tasks]
base
sig
cover

[options]
base: mode prove
base: depth 8
sig: mode prove
sig: depth 8
cover: mode cover
cover: depth 16

[engines]
# yices did not finish the base case of the conflict checks in 30 minutes, bitwuzla takes about one
smtbmc bitwuzla

[script]
# yosys cannot read the concurrent assertions of the units, so the units are
# read with assertions ignored and every proof obligation is an instance of
# fv_assert, fv_assume or fv_cover, read on its own beforehand
read_slang fv_assert.sv fv_assume.sv fv_cover.sv
base: read_slang --ignore-assertions --top fv_snoop adl_pkg.sv adl_snoop.sv fv_snoop.sv
cover: read_slang --ignore-assertions --top fv_snoop adl_pkg.sv adl_snoop.sv fv_snoop.sv
sig: read_slang --ignore-assertions -G SigBuild=1 --top fv_snoop adl_pkg.sv adl_snoop.sv fv_snoop.sv
prep -top fv_snoop

[files]
dv/formal/fv_assert.sv
dv/formal/fv_assume.sv
dv/formal/fv_cover.sv
dv/formal/fv_snoop.sv
rtl/adl_pkg.sv
rtl/adl_snoop.sv
