rtl/noc/sva/hn_router_checker.sv
rtl/noc/sva/hn_mesh_checker.sv
rtl/noc/sva/hn_feeder_checker.sv
rtl/noc/sva/hn_feeders_checker.sv
rtl/noc/sva/hn_noc_bind.sv
