rtl/nr_pkg.sv
dv/unit/nr_common/nr_unit_pkg.sv
dv/unit/nr_common/nr_unit_clock.sv
rtl/common/nr_fifo.sv
rtl/common/nr_skid.sv
rtl/common/nr_ram_1r1w.sv
rtl/common/nr_ram_sp.sv
rtl/nr_ctx/nr_ctx_pkg.sv
rtl/nr_ctx/nr_ctx_outq.sv
rtl/nr_ctx/nr_ctx_out.sv
rtl/nr_ctx/nr_ctx_park.sv
rtl/nr_ctx/nr_ctx_fetch.sv
rtl/nr_ctx/nr_ctx_wb.sv
rtl/nr_ctx/nr_ctx_host.sv
rtl/nr_ctx/nr_ctx_map.sv
rtl/nr_ctx/nr_ctx_miss.sv
rtl/nr_ctx/nr_ctx_cmd.sv
rtl/nr_ctx/nr_ctx_decide.sv
rtl/nr_ctx/nr_ctx_issue.sv
rtl/nr_ctx/nr_ctx_view.sv
rtl/nr_ctx/nr_ctx_decision.sv
rtl/nr_ctx/nr_ctx.sv
dv/unit/nr_ctx/nr_ctx_check.sv
dv/unit/nr_ctx/nr_ctx_tb.sv
