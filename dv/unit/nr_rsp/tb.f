rtl/nr_pkg.sv
dv/unit/nr_common/nr_unit_pkg.sv
dv/unit/nr_common/nr_unit_clock.sv
rtl/common/nr_fifo.sv
rtl/common/nr_ram_sp.sv
rtl/common/nr_ram_1r1w.sv
rtl/nr_rsp/nr_rsp_check.sv
rtl/nr_rsp/nr_rsp_pipe.sv
rtl/nr_rsp/nr_rsp_xlat.sv
rtl/nr_rsp/nr_rsp_done.sv
rtl/nr_rsp/nr_rsp_queues.sv
rtl/nr_rsp/nr_rsp_place.sv
rtl/nr_rsp/nr_rsp.sv
dv/unit/nr_rsp/nr_rsp_tb.sv
dv/tb/nr_tb_dpi.cpp
