# =============================================================================
# nr_tmr.sby
# Timer wheel bounded proof and cover
# =============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
cover: vcd_sim on
bmc: depth 28
cover: depth 28

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -f rtl/nr_top.f nr_tmr_formal.sv --top nr_tmr_formal
prep -top nr_tmr_formal

[files]
rtl
dv/formal/nr_tmr_formal.sv
