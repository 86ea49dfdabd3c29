+define+DZG_POLAR_NMAX_LOG=10
+define+DZG_POLAR_LMAX=8
+define+DZG_POLAR_P=32
-f rtl/dzg_polar_files.f
