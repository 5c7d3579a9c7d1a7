rtl/adl_pkg.sv
rtl/adl_pipe_dqueue.sv
