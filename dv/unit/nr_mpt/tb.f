rtl/nr_pkg.sv
dv/unit/nr_common/nr_unit_pkg.sv
dv/unit/nr_common/nr_unit_clock.sv
rtl/common/nr_fifo.sv
rtl/common/nr_skid.sv
rtl/common/nr_prio_arb.sv
rtl/common/nr_rr_arb.sv
rtl/common/nr_ram_macro.sv
rtl/common/nr_ram_sp.sv
rtl/common/nr_ram_1r1w.sv
rtl/nr_mpt/nr_mpt_walk.sv
rtl/nr_mpt/nr_mpt_xlat.sv
rtl/nr_mpt/nr_mpt.sv
dv/unit/nr_mpt/nr_mpt_tb.sv
