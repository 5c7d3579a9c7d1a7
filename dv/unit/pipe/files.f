rtl/adl_pkg.sv
rtl/adl_pipe_sbuf.sv
rtl/adl_pipe_load.sv
rtl/adl_pipe_dqueue.sv
rtl/adl_pipe_drain.sv
rtl/adl_pipe.sv
