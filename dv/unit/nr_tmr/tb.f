rtl/nr_pkg.sv
dv/unit/nr_common/nr_unit_pkg.sv
dv/unit/nr_common/nr_unit_clock.sv
rtl/common/nr_fifo.sv
rtl/common/nr_ram_1r1w.sv
rtl/nr_tmr/nr_tmr_clock.sv
rtl/nr_tmr/nr_tmr_hold.sv
rtl/nr_tmr/nr_tmr_heads.sv
rtl/nr_tmr/nr_tmr_place.sv
rtl/nr_tmr/nr_tmr_expiry.sv
rtl/nr_tmr/nr_tmr_ram.sv
rtl/nr_tmr/nr_tmr_store.sv
rtl/nr_tmr/nr_tmr.sv
dv/unit/nr_tmr/nr_tmr_check.sv
dv/unit/nr_tmr/nr_tmr_tb.sv
