-f rtl/common/common_sva.f
-f rtl/mem/mem_sva.f
-f rtl/regs/regs_sva.f
-f rtl/cmd/cmd_sva.f
-f rtl/dma/dma_sva.f
-f rtl/gbuf/gbuf_sva.f
-f rtl/wpath/wpath_sva.f
-f rtl/noc/noc_sva.f
-f rtl/cluster/cluster_sva.f
-f rtl/psum/psum_sva.f
-f rtl/post/post_sva.f
-f rtl/power/power_sva.f
rtl/common/sva/hn_reset_ready_bind.sv
