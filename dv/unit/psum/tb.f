rtl/hn_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sva.f
-f rtl/mem/mem.f
-f rtl/mem/mem_sva.f
-f rtl/mem/models.f
-f rtl/gbuf/gbuf.f
-f rtl/gbuf/gbuf_sva.f
-f rtl/psum/psum.f
-f rtl/psum/psum_sva.f
dv/unit/psum/tb_hn_psum.sv
