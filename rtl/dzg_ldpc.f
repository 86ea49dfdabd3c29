+define+DZG_LDPC_ZMAX=384
-f rtl/dzg_ldpc_files.f
