rtl/post/hn_post_pkg.sv
rtl/post/hn_post_ring_fifo.sv
rtl/post/hn_post_head_fifo.sv
rtl/post/hn_post_multiply.sv
rtl/post/hn_post_lane.sv
rtl/post/hn_post_param_cache.sv
rtl/post/hn_post_front.sv
rtl/post/hn_post_gather.sv
rtl/post/hn_post_pair.sv
rtl/post/hn_post_write_port.sv
rtl/post/hn_post_group.sv
rtl/post/hn_post.sv
