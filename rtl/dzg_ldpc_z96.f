+define+DZG_LDPC_ZMAX=96
-f rtl/dzg_ldpc_files.f
