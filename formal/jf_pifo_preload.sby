# ============================================================================
# jf_pifo_preload.sby : whole block, small build, after six fixed beats
# ============================================================================

[tasks]
accounting nodes heap window: shape
queues generations: queue

[options]
mode bmc
shape: depth 28
queue: depth 27
timeout 600

[engines]
abc bmc3

[script]
accounting: read_slang -D JF_CFG_SMALL -D JF_FV_ACCOUNTING -I . -G PRELOAD=6 --top jf_pifo_fv jf_pifo_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
nodes: read_slang -D JF_CFG_SMALL -D JF_FV_NODES -I . -G PRELOAD=6 --top jf_pifo_fv jf_pifo_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
heap: read_slang -D JF_CFG_SMALL -D JF_FV_HEAP -I . -G PRELOAD=6 --top jf_pifo_fv jf_pifo_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
window: read_slang -D JF_CFG_SMALL -D JF_FV_WINDOW -I . -G PRELOAD=6 --top jf_pifo_fv jf_pifo_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
queues: read_slang -D JF_CFG_SMALL -D JF_FV_QUEUES -I . -G PRELOAD=6 --top jf_pifo_fv jf_pifo_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
generations: read_slang -D JF_CFG_SMALL -D JF_FV_GENERATIONS -I . -G PRELOAD=6 --top jf_pifo_fv jf_pifo_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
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
