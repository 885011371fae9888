# ============================================================================
# jf_tree_preload.sby : PIFO tree alone, small build, after ten pushes
# ============================================================================

[tasks]
host
sp

[options]
mode bmc
depth 16
timeout 600

[engines]
abc bmc3

[script]
host: read_slang -D JF_CFG_SMALL -I . -G PRELOAD=10 --top jf_tree_fv jf_tree_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
sp: read_slang -D JF_CFG_SMALL -I . -G SP_MODE=1 -G PRELOAD=10 --top jf_tree_fv jf_tree_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
prep -top jf_tree_fv
async2sync
flatten
memory_map
opt -full
techmap
opt -fast
setundef -anyseq
opt_clean

[files]
jf_tree_fv.sv
jf_tree_fv_shape.sv
