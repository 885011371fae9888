# ============================================================================
# jf_tree.sby : PIFO tree alone, small build, bounded from reset
# ============================================================================

[tasks]
host
sp

[options]
mode bmc
depth 7
timeout 600

[engines]
# CaDiCaL decides the last step of the SP task about ten times faster than
# the default solver of bmc3, which is slower on the deeper jobs.
abc bmc3 -c

[script]
host: read_slang -D JF_CFG_SMALL -I . --top jf_tree_fv jf_tree_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
sp: read_slang -D JF_CFG_SMALL -I . -G SP_MODE=1 --top jf_tree_fv jf_tree_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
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
