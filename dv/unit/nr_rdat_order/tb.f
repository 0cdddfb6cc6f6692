// top: nr_rdat_tb
+define+NR_RDAT_ORDER
rtl/nr_pkg.sv
dv/unit/nr_common/nr_unit_pkg.sv
dv/unit/nr_common/nr_unit_clock.sv
rtl/common/nr_fifo.sv
rtl/common/nr_prio_arb.sv
rtl/common/nr_rr_arb.sv
rtl/common/nr_ram_sp.sv
rtl/common/nr_ram_1r1w.sv
rtl/nr_rdat/nr_rdat_intake.sv
rtl/nr_rdat/nr_rdat_fetch.sv
rtl/nr_rdat/nr_rdat_read.sv
rtl/nr_rdat/nr_rdat_respq.sv
rtl/nr_rdat/nr_rdat_limit.sv
rtl/nr_rdat/nr_rdat_exec.sv
rtl/nr_rdat/nr_rdat_lane.sv
rtl/nr_rdat/nr_rdat_pack.sv
rtl/nr_rdat/nr_rdat_pool.sv
rtl/nr_rdat/nr_rdat_ring.sv
rtl/nr_rdat/nr_rdat_replay.sv
rtl/nr_rdat/nr_rdat.sv
dv/unit/nr_rdat/nr_rdat_tb.sv
dv/tb/nr_tb_dpi.cpp
