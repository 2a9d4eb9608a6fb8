+incdir+rtl/include
+incdir+dv/tests
dv/tb/vhn_tb_pkg.sv
dv/tb/vhn_ref_model.sv
dv/tb/vhn_link_bfm.sv
dv/tb/vhn_socket_bfm.sv
dv/tb/vhn_axi_mem.sv
dv/tb/vhn_apb_bfm.sv
dv/tb/vhn_global_chk.sv
dv/tb/tb.sv
