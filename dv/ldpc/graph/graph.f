rtl/dzg_ldpc_pkg.sv
rtl/dzg_ldpc_graph_table.sv
rtl/dzg_ldpc_graph.sv
dv/ldpc/checkers/dzg_ldpc_graph_checker.sv
dv/ldpc/graph/tb_dzg_ldpc_graph.sv
