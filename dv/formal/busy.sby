[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
# the drain-busy term of sb_empty_o adds nothing to the store-buffer state,
# which is the reason a mutant of that term is waived in the mutant table
read_slang fv_assert.sv fv_assume.sv fv_cover.sv
read_slang --ignore-assertions --top fv_busy adl_pkg.sv adl_pipe_sbuf.sv adl_pipe_load.sv adl_pipe_dqueue.sv adl_pipe_drain.sv adl_pipe.sv fv_busy.sv
prep -top fv_busy

[files]
dv/formal/fv_assert.sv
dv/formal/fv_assume.sv
dv/formal/fv_cover.sv
dv/formal/fv_busy.sv
rtl/adl_pkg.sv
rtl/adl_pipe_sbuf.sv
rtl/adl_pipe_load.sv
rtl/adl_pipe_dqueue.sv
rtl/adl_pipe_drain.sv
rtl/adl_pipe.sv
