rtl/dzg_pkg.sv
rtl/dzg_ram_1r1w.sv
rtl/dzg_siso_acs.sv
rtl/dzg_siso_bmu.sv
rtl/dzg_siso_lifo.sv
rtl/dzg_siso_llr.sv
rtl/dzg_siso_start.sv
rtl/dzg_siso.sv
rtl/dzg_tail.sv
rtl/dzg_nii_store.sv
-f dv/macros/macros.f
dv/checkers/dzg_siso_checker.sv
dv/checkers/dzg_nii_store_checker.sv
dv/siso/tb_dzg_siso.sv
