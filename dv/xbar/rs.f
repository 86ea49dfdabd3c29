rtl/dzg_reset_sync.sv
dv/xbar/dzg_reset_sync_tb.sv
