# =============================================================================
# nr_cq.sby
# Completion queue bounded proof and cover
# =============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
cover: vcd_sim on
depth 13

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -f rtl/nr_top.f nr_cq_formal.sv --top nr_cq_formal
prep -top nr_cq_formal

[files]
rtl
dv/formal/nr_cq_formal.sv
