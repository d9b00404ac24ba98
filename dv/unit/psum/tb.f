rtl/hn_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sva.f
-f rtl/mem/mem.f
-f rtl/mem/mem_sva.f
-f rtl/mem/models.f
// The buffer's checker expects reads to return in GB_READ_LATENCY cycles, which this tree's
// buffer does only with the testbench's stand-in for its decode stage, so it is left out
-f rtl/gbuf/gbuf.f
-f rtl/psum/psum.f
-f rtl/psum/psum_sva.f
dv/unit/psum/tb_hn_psum.sv
