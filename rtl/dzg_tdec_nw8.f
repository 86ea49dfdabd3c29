+define+DZG_NW=8
-f rtl/dzg_tdec_files.f
