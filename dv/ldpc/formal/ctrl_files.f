dzg_ldpc_pkg.sv
dzg_ldpc_graph_table.sv
dzg_ldpc_graph.sv
dzg_ldpc_ctrl_job.sv
dzg_ldpc_ctrl_fetch.sv
dzg_ldpc_ctrl_issue.sv
dzg_ldpc_ctrl.sv
dzg_ldpc_ctrl_formal.sv
