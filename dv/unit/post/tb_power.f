rtl/hn_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sva.f
-f rtl/power/power.f
-f rtl/power/power_sva.f
dv/unit/post/tb_hn_power.sv
