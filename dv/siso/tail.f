rtl/dzg_pkg.sv
rtl/dzg_tail.sv
dv/siso/tb_dzg_tail.sv
