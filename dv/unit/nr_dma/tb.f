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
rtl/nr_dma/nr_dma_align.sv
rtl/nr_dma/nr_dma_done.sv
rtl/nr_dma/nr_dma_ram_fifo.sv
rtl/nr_dma/nr_dma_rd.sv
rtl/nr_dma/nr_dma_epoch.sv
rtl/nr_dma/nr_dma_rob_space.sv
rtl/nr_dma/nr_dma_rob.sv
rtl/nr_dma/nr_dma_wr.sv
rtl/nr_dma/nr_dma.sv
dv/unit/nr_dma/nr_dma_read_check.sv
dv/unit/nr_dma/nr_dma_tb.sv
