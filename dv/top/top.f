+incdir+dv/tb
+incdir+dv/top
dv/model/hn_ref_model_pkg.sv
dv/model/hn_mapping_model_pkg.sv
dv/model/hn_ecc_model_pkg.sv
dv/tb/hn_tb_base_pkg.sv
dv/tb/hn_tb_case_pkg.sv
dv/tb/hn_tb_layer_pkg.sv
dv/tb/hn_tb_axil_if.sv
dv/tb/hn_tb_env_pkg.sv
dv/tb/hn_tb_directed_pkg.sv
dv/tb/hn_tb_axi_mem.sv
dv/tb/hn_tb_axi_checker.sv
dv/tb/hn_tb_write_order_monitor.sv
dv/tb/hn_tb_pe_monitor.sv
dv/tb/hn_tb_probe.sv
dv/tb/hn_tb_cluster_probe.sv
dv/tb/hn_tb_bind.sv
dv/tb/hn_tb_directed_monitor.sv
dv/tb/hn_tb_perf_monitor.sv
dv/top/tb_hn_top.sv
