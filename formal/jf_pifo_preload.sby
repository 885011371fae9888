# ============================================================================
# jf_pifo_preload.sby : whole block, small build, after six fixed beats
# ============================================================================

[options]
mode bmc
depth 28
timeout 600

[engines]
abc bmc3

[script]
read_slang -D JF_CFG_SMALL -I . -G PRELOAD=6 --top jf_pifo_fv jf_pifo_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
prep -top jf_pifo_fv
async2sync
flatten
memory_map
opt -full
techmap
opt -fast
setundef -anyseq
opt_clean

[files]
jf_pifo_fv.sv
jf_tree_fv_shape.sv
