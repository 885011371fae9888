+define+JF_SHP_CFG_SMALL
-f rtl/shaper/jf_shp.f
