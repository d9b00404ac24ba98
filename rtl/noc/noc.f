rtl/noc/hn_noc_fifo.sv
rtl/noc/hn_router.sv
rtl/noc/hn_mesh.sv
rtl/noc/hn_feeder_sum.sv
rtl/noc/hn_feeder.sv
rtl/noc/hn_feeders.sv
