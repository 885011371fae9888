# ============================================================================
# jf_tree_cover.sby : reachability after the preamble of ten pushes
# ============================================================================

[tasks]
host
sp

[options]
mode cover
depth 16
timeout 600

[engines]
smtbmc yices

[script]
host: read_slang -D JF_CFG_SMALL -I . -G PRELOAD=10 --top jf_tree_fv jf_tree_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
sp: read_slang -D JF_CFG_SMALL -I . -G SP_MODE=1 -G PRELOAD=10 --top jf_tree_fv jf_tree_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
prep -top jf_tree_fv
async2sync

[files]
jf_tree_fv.sv
jf_tree_fv_shape.sv
