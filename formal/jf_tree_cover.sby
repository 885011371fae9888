# ============================================================================
# jf_tree_cover.sby : reachability within the tree bound
# ============================================================================

[options]
mode cover
depth 7
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D JF_CFG_SMALL -I . --top jf_tree_fv jf_tree_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
prep -top jf_tree_fv
async2sync

[files]
jf_tree_fv.sv
jf_tree_fv_shape.sv
