+define+JF_CFG_SMALL
-f rtl/jf_pifo.f
