rtl/hn_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sva.f
-f rtl/mem/mem.f
-f rtl/mem/mem_sva.f
-f rtl/mem/models.f
-f rtl/noc/noc.f
-f rtl/noc/noc_sva.f
-f rtl/wpath/wpath.f
-f rtl/wpath/wpath_sva.f
dv/unit/noc/tb_hn_mesh_unit.sv
dv/unit/noc/tb_hn_feeder_unit.sv
dv/unit/noc/tb_hn_wpath_unit.sv
dv/unit/noc/tb_hn_noc.sv
