+incdir+dv/tests
dv/tb/tb_pkg.sv
dv/tb/tb_model_pkg.sv
dv/tb/tb_core.sv
dv/tb/tb_home.sv
dv/tb/tb_peer.sv
dv/tb/tb_apb.sv
dv/tb/adl_single_writer_check.sv
dv/tb/tb_top.sv
