# ============================================================================
# jf_tree_deep.sby : PIFO tree alone, two RAM levels, after fifteen pushes
# ============================================================================

[tasks]
host_outputs
host_order
host_ff_nodes
host_ram_nodes
sp_outputs
sp_order
sp_ff_nodes
sp_ram_nodes

[options]
mode bmc
depth 22
timeout 600

[engines]
abc bmc3

[script]
host_outputs: read_slang -D JF_CFG_SMALL -D JF_CFG_SMALL_DEEP -D JF_FV_OUTPUTS -I . -G PRELOAD=15 -G LAST_LOW=1 --top jf_tree_fv jf_tree_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
host_order: read_slang -D JF_CFG_SMALL -D JF_CFG_SMALL_DEEP -D JF_FV_ORDER -I . -G PRELOAD=15 -G LAST_LOW=1 --top jf_tree_fv jf_tree_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
host_ff_nodes: read_slang -D JF_CFG_SMALL -D JF_CFG_SMALL_DEEP -D JF_FV_FF_NODES -I . -G PRELOAD=15 -G LAST_LOW=1 --top jf_tree_fv jf_tree_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
host_ram_nodes: read_slang -D JF_CFG_SMALL -D JF_CFG_SMALL_DEEP -D JF_FV_RAM_NODES -I . -G PRELOAD=15 -G LAST_LOW=1 --top jf_tree_fv jf_tree_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
sp_outputs: read_slang -D JF_CFG_SMALL -D JF_CFG_SMALL_DEEP -D JF_FV_OUTPUTS -I . -G SP_MODE=1 -G PRELOAD=15 -G LAST_LOW=1 --top jf_tree_fv jf_tree_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
sp_order: read_slang -D JF_CFG_SMALL -D JF_CFG_SMALL_DEEP -D JF_FV_ORDER -I . -G SP_MODE=1 -G PRELOAD=15 -G LAST_LOW=1 --top jf_tree_fv jf_tree_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
sp_ff_nodes: read_slang -D JF_CFG_SMALL -D JF_CFG_SMALL_DEEP -D JF_FV_FF_NODES -I . -G SP_MODE=1 -G PRELOAD=15 -G LAST_LOW=1 --top jf_tree_fv jf_tree_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
sp_ram_nodes: read_slang -D JF_CFG_SMALL -D JF_CFG_SMALL_DEEP -D JF_FV_RAM_NODES -I . -G SP_MODE=1 -G PRELOAD=15 -G LAST_LOW=1 --top jf_tree_fv jf_tree_fv.sv jf_tree_fv_shape.sv -f rtl_files.f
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
