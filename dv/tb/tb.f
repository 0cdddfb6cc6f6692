// top: nr_tb_top
--timescale 1ps/1ps
+incdir+dv/tb
dv/tb/nr_tb_pkg.sv
dv/tb/nr_tb_axil_master.sv
dv/tb/nr_tb_axi_mem.sv
dv/tb/nr_tb_mac.sv
dv/tb/nr_tb_host_watch.sv
dv/tb/nr_tb_msix.sv
dv/tb/nr_tb_node.sv
dv/tb/nr_tb_flow.sv
dv/tb/nr_tb_rows.sv
dv/tb/nr_tb_drops.sv
dv/tb/nr_tb_lanes.sv
dv/tb/nr_tb_answers.sv
dv/tb/nr_tb_driver.sv
dv/tb/nr_tb_check.sv
dv/tb/nr_tb_test.sv
dv/tb/nr_tb_top.sv
dv/tb/nr_tb_dpi.cpp
dv/tb/nr_tb_ref_dpi.cpp
dv/refmodel/nr_refmodel.c
