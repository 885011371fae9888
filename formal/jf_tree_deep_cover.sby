# ============================================================================
# jf_tree_deep_cover.sby : forwarding between RAM levels after fifteen pushes
# ============================================================================

[tasks]
host
sp

[options]
mode cover
depth 23
timeout 600

[engines]
smtbmc yices

[script]
host: read_slang -D JF_CFG_SMALL -D JF_CFG_SMALL_DEEP -I . -G PRELOAD=15 -G LAST_LOW=1 --top jf_tree_fv jf_tree_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
sp: read_slang -D JF_CFG_SMALL -D JF_CFG_SMALL_DEEP -I . -G SP_MODE=1 -G PRELOAD=15 -G LAST_LOW=1 --top jf_tree_fv jf_tree_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
prep -top jf_tree_fv
async2sync

[files]
jf_tree_fv.sv
jf_tree_fv_shape.sv
