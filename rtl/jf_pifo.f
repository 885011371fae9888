+incdir+rtl/include
rtl/lib/jf_ram_1r1w.v
rtl/lib/jf_ram_1rw.v
rtl/lib/jf_fifo.v
rtl/jf_qm.v
rtl/jf_rank.v
rtl/jf_rank_clamp.v
rtl/jf_aft.v
rtl/jf_tree.v
rtl/jf_deq.v
rtl/jf_reclaim.v
rtl/jf_regs.v
rtl/jf_pifo_top.v
