# ============================================================================
# jf_pifo_cover.sby : reachability of tree and dequeue events
# ============================================================================

[options]
mode cover
depth 24
timeout 600
vcd_sim on

[engines]
# Bitwuzla reaches the deepest cover about four times sooner than Yices.
# It is slow to give the values for a trace, so the traces are simulated.
smtbmc bitwuzla

[script]
read_slang -D JF_CFG_SMALL -I . --top jf_pifo_fv jf_pifo_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
prep -top jf_pifo_fv
async2sync

[files]
jf_pifo_fv.sv
jf_tree_fv_shape.sv
