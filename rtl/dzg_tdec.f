+define+DZG_NW=32
-f rtl/dzg_tdec_files.f
