# =============================================================================
# nr_mpt.sby
# Key table deregistration bounded proof and cover
# =============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
cover: vcd_sim on
depth 14

[engines]
bmc: smtbmc --keep-going bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -f rtl/nr_top.f nr_mpt_formal.sv --top nr_mpt_formal
prep -top nr_mpt_formal

[files]
rtl
dv/formal/nr_mpt_formal.sv
