rtl/post/sva/hn_post_checker.sv
rtl/post/sva/hn_post_ring_fifo_checker.sv
rtl/post/sva/hn_post_head_fifo_checker.sv
rtl/post/sva/hn_post_group_checker.sv
rtl/post/sva/hn_post_write_port_checker.sv
rtl/post/sva/hn_post_param_cache_checker.sv
rtl/post/sva/hn_post_pair_checker.sv
rtl/post/sva/hn_post_gather_checker.sv
rtl/post/sva/hn_post_bind.sv
