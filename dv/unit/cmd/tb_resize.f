rtl/hn_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sva.f
-f rtl/mem/mem.f
-f rtl/mem/mem_sva.f
-f rtl/mem/models.f
-f rtl/cmd/cmd.f
-f rtl/cmd/cmd_sva.f
dv/unit/cmd/tb_hn_cmd_resize.sv
