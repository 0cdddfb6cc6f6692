// top: nr_common_tb
--timescale 1ns/100ps
-f rtl/common.f
dv/unit/nr_common/nr_unit_pkg.sv
dv/unit/nr_common/nr_unit_clock.sv
dv/unit/nr_common/nr_buffer_check.sv
dv/unit/nr_common/nr_ram_check.sv
dv/unit/nr_common/nr_arb_check.sv
dv/unit/nr_common/nr_common_tb.sv
