rtl/hn_pkg.sv
-f rtl/common/common.f
-f rtl/mem/mem.f
-f rtl/regs/regs.f
-f rtl/cmd/cmd.f
-f rtl/dma/dma.f
-f rtl/gbuf/gbuf.f
-f rtl/wpath/wpath.f
-f rtl/noc/noc.f
-f rtl/cluster/cluster.f
-f rtl/psum/psum.f
-f rtl/post/post.f
-f rtl/power/power.f
rtl/hn_top.sv
