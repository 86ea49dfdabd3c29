+define+DZG_LDPC_GLS
dv/gls/dzg_gls_reset_checker.sv
dv/ldpc/gls/dzg_ldpc.sv
