# ============================================================================
# jf_pifo_preload_cover.sby : reachability after six fixed beats
# ============================================================================

[options]
mode cover
depth 28
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D JF_CFG_SMALL -I . -G PRELOAD=6 --top jf_pifo_fv jf_pifo_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
prep -top jf_pifo_fv
async2sync

[files]
jf_pifo_fv.sv
jf_tree_fv_shape.sv
