+incdir+rtl/include
rtl/lib/jf_or_mux.v
rtl/lib/jf_ram_1r1w.v
rtl/lib/jf_ram_1rw.v
rtl/lib/jf_fifo.v
rtl/jf_qm_store.v
rtl/jf_qm_free.v
rtl/jf_qm_pipe.v
rtl/jf_qm_commit.v
rtl/jf_qm.v
rtl/jf_rank_window.v
rtl/jf_rank_clamp.v
rtl/jf_rank.v
rtl/jf_aft.v
rtl/jf_tree_cmp.v
rtl/jf_tree_argmin.v
rtl/jf_tree_node.v
rtl/jf_tree_mode_copy.v
rtl/jf_tree_ahead.v
rtl/jf_tree_level.v
rtl/jf_tree_ff.v
rtl/jf_tree.v
rtl/jf_deq.v
rtl/jf_reclaim_fifo.v
rtl/jf_reclaim.v
rtl/jf_regs_count_table.v
rtl/jf_regs_axil.v
rtl/jf_regs.v
rtl/jf_pifo_top.v
