+incdir+rtl/shaper/include
rtl/lib/jf_or_mux.v
rtl/lib/jf_ram_1r1w.v
rtl/lib/jf_ram_1rw.v
rtl/lib/jf_fifo.v
rtl/shaper/jf_shp_qm_store.v
rtl/shaper/jf_shp_qm_pipe.v
rtl/shaper/jf_shp_qm.v
rtl/shaper/jf_shp_pace.v
rtl/shaper/jf_shp_sched.v
rtl/shaper/jf_shp_pieo_scan.v
rtl/shaper/jf_shp_pieo_emin.v
rtl/shaper/jf_shp_pieo_build.v
rtl/shaper/jf_shp_pieo_read.v
rtl/shaper/jf_shp_pieo_ptr.v
rtl/shaper/jf_shp_pieo.v
rtl/shaper/jf_shp_deq.v
rtl/shaper/jf_shp_flush_walk.v
rtl/shaper/jf_shp_flush.v
rtl/shaper/jf_shp_regs_count.v
rtl/shaper/jf_shp_regs.v
rtl/shaper/jf_shp_top.v
