rtl/hn_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sva.f
-f rtl/gbuf/gbuf.f
-f rtl/gbuf/gbuf_sva.f
-f rtl/post/post.f
-f rtl/post/post_sva.f
dv/unit/post/tb_hn_post.sv
