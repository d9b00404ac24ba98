+incdir+dv/tb
rtl/hn_pkg.sv
dv/model/hn_ref_model_pkg.sv
dv/model/hn_mapping_model_pkg.sv
dv/tb/hn_tb_base_pkg.sv
dv/tb/hn_tb_case_pkg.sv
dv/tb/hn_tb_layer_pkg.sv
dv/unit/gen/tb_hn_gen.sv
