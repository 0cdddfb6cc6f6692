// Gate optimization is off for this testbench, because Verilator's gate
// pass spent over 95 % of the verilation on the inlined test sequence
-fno-gate
rtl/nr_pkg.sv
dv/unit/nr_common/nr_unit_pkg.sv
dv/unit/nr_common/nr_unit_clock.sv
rtl/common/nr_fifo.sv
rtl/common/nr_ram_1r1w.sv
rtl/nr_rtx/nr_rtx_pkg.sv
rtl/nr_rtx/nr_rtx_freelist.sv
rtl/nr_rtx/nr_rtx_store.sv
rtl/nr_rtx/nr_rtx_place.sv
rtl/nr_rtx/nr_rtx_queues.sv
rtl/nr_rtx/nr_rtx_timer.sv
rtl/nr_rtx/nr_rtx_defer.sv
rtl/nr_rtx/nr_rtx_owed.sv
rtl/nr_rtx/nr_rtx_records.sv
rtl/nr_rtx/nr_rtx_slots.sv
rtl/nr_rtx/nr_rtx_pipe.sv
rtl/nr_rtx/nr_rtx_loop.sv
rtl/nr_rtx/nr_rtx_decide.sv
rtl/nr_rtx/nr_rtx.sv
dv/unit/nr_rtx/nr_rtx_tb.sv
