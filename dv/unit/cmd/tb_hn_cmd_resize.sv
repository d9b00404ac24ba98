// Ring and completion queue size changes

module tb_hn_cmd_resize;

  import hn_pkg::*;
  import hn_cmd_pkg::*;

  localparam longint CycleLimit = 20_000;
  localparam logic [AXI_ADDR_W-1:0] RingBase = AXI_ADDR_W'(40'h12_3456_0000);
  localparam logic [AXI_ADDR_W-1:0] QueueBase = AXI_ADDR_W'(40'h80_0000_1000);

  logic   clk;
  logic   rst_n;
  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) begin
      $display("tb_hn_cmd_resize: time limit reached");
      $display("tb_hn_cmd_resize: 0 passed, 1 failed");
      $finish;
    end
  end

  // Results
  int passed;
  int failed;

  function automatic void check(logic condition, string what);
    if (condition === 1'b1) begin
      passed++;
    end else begin
      failed++;
      $display("tb_hn_cmd_resize: FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Descriptor fetch
  logic [RING_INDEX_W-1:0] ring_size;
  logic ring_enable;
  logic job_valid;
  logic [RING_INDEX_W-1:0] ring_head;
  logic fetch_advance;
  logic alloc_valid;
  logic [SLOT_W-1:0] alloc_slot;
  hn_seq_t alloc_seq;
  logic [RING_INDEX_W-1:0] alloc_ring_index;
  logic alloc_last;
  logic read_request;
  hn_seq_t read_seq;
  logic [AXI_ADDR_W-1:0] read_address;
  logic [SLOTS-1:0][DESC_BEATS-1:0] beat_arrived;
  logic [SLOTS-1:0] head_arrived;
  hn_desc_flags_t [SLOTS-1:0] head_flags;
  logic [SLOTS-1:0][AXI_ADDR_W-1:0] head_weight_address;
  logic [SLOTS-1:0][31:0] head_weight_bytes;
  logic [SLOTS-1:0] head_weight_ok;
  logic issue_read_grant;
  logic decode_read_grant;
  logic ram_data_valid;
  logic ram_data_for_issue;
  logic [AXI_DATA_W-1:0] ram_data;

  hn_cmd_fetch u_fetch (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (1'b0),
      .ring_base          (RingBase),
      .ring_size          (ring_size),
      .ring_enable        (ring_enable),
      .job_valid          (job_valid),
      .job_seq            ('0),
      .ring_head          (ring_head),
      .job_end            (ring_head + 1'b1),
      .job_fetch_done     (1'b0),
      .fetch_block        (1'b0),
      .fetch_advance      (fetch_advance),
      .slot_free          ('1),
      .alloc_valid        (alloc_valid),
      .alloc_slot         (alloc_slot),
      .alloc_seq          (alloc_seq),
      .alloc_ring_index   (alloc_ring_index),
      .alloc_last         (alloc_last),
      .read_request       (read_request),
      .read_grant         (1'b1),
      .read_seq           (read_seq),
      .read_address       (read_address),
      .dma_cmd_desc_valid (1'b0),
      .dma_cmd_desc_beat  ('0),
      .slot_fetching      ('0),
      .beat_arrived       (beat_arrived),
      .head_arrived       (head_arrived),
      .head_flags         (head_flags),
      .head_weight_address(head_weight_address),
      .head_weight_bytes  (head_weight_bytes),
      .head_weight_ok     (head_weight_ok),
      .issue_read_valid   (1'b0),
      .issue_read_addr    ('0),
      .issue_read_parity  (1'b0),
      .issue_read_grant   (issue_read_grant),
      .decode_read_valid  (1'b0),
      .decode_read_addr   ('0),
      .decode_read_grant  (decode_read_grant),
      .ram_data_valid     (ram_data_valid),
      .ram_data_for_issue (ram_data_for_issue),
      .ram_data           (ram_data)
  );

  // Record writer
  logic [RING_INDEX_W-1:0] cq_size;
  logic [RING_INDEX_W-1:0] cq_head;
  logic record_valid;
  logic record_ready;
  hn_cmd_record_req_t record;
  logic write_request;
  logic write_grant;
  hn_seq_t write_seq;
  logic [AXI_ADDR_W-1:0] write_address;
  hn_record_t write_payload;
  logic write_done_valid;
  logic [RING_INDEX_W-1:0] cq_tail;
  logic record_error;
  logic event_completion;
  logic event_fault;
  logic event_record_error;
  logic records_writing;
  logic records_busy;

  hn_cmd_records u_records (
      .clk               (clk),
      .rst_n             (rst_n),
      .request_valid     (record_valid),
      .request_ready     (record_ready),
      .request           (record),
      .cq_base           (QueueBase),
      .cq_size           (cq_size),
      .cq_head           (cq_head),
      .clear_record_error(1'b0),
      .hold              (1'b0),
      .write_request     (write_request),
      .write_grant       (write_grant),
      .write_seq         (write_seq),
      .write_address     (write_address),
      .write_payload     (write_payload),
      .write_done_valid  (write_done_valid),
      .write_done_error  (1'b0),
      .cq_tail           (cq_tail),
      .record_error      (record_error),
      .event_completion  (event_completion),
      .event_fault       (event_fault),
      .event_record_error(event_record_error),
      .writing           (records_writing),
      .busy              (records_busy)
  );

  // Expected addresses from the ring and queue formulas
  function automatic logic [AXI_ADDR_W-1:0] descriptor_address(int index, int size);
    int position = index % size;
    return RingBase + AXI_ADDR_W'(longint'(position) * DESC_BYTES);
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] record_address(int index, int size);
    int position = index % size;
    return QueueBase + AXI_ADDR_W'(longint'(position) * RECORD_BYTES);
  endfunction

  // Check the descriptor read of a ring index in the current cycle
  task automatic expect_fetch(int index, int size, string what);
    logic [AXI_ADDR_W-1:0] expected;

    expected  = descriptor_address(index, size);
    ring_head = RING_INDEX_W'(index);
    #0;
    check(read_request === 1'b1, $sformatf("%s: descriptor %0d requested", what, index));
    check(read_address === expected, $sformatf(
          "%s: descriptor %0d of a %0d-entry ring read at %h, expected %h",
          what,
          index,
          size,
          read_address,
          expected
          ));
  endtask

  // Change the ring size while the ring is disabled and idle, then enable it a cycle later
  task automatic resize_ring(int size, int index);
    ring_enable = 1'b0;
    job_valid   = 1'b1;
    ring_head   = RING_INDEX_W'(index);
    wait_cycles(2);
    check(read_request === 1'b0, $sformatf("no descriptor read while disabled, size %0d", size));
    ring_size = RING_INDEX_W'(size);
    wait_cycles(1);
    ring_enable = 1'b1;
    expect_fetch(index, size, "first fetch after the size write");
    wait_cycles(1);
    expect_fetch(index + 1, size, "second fetch after the size write");
    wait_cycles(1);
    expect_fetch(index + size, size, "fetch one ring length on");
    wait_cycles(1);
  endtask

  task automatic run_ring();
    $display("tb_hn_cmd_resize: ring sizes");

    // Size written after reset with the ring enabled but idle, as the flow testbench does
    ring_enable = 1'b1;
    job_valid   = 1'b0;
    ring_size   = 16'd16;
    wait_cycles(1);
    job_valid = 1'b1;
    expect_fetch(5, 16, "enabled ring after a size write");
    wait_cycles(1);
    expect_fetch(21, 16, "enabled ring after a size write");
    wait_cycles(1);

    // Grow, shrink, the smallest ring and the largest ring
    resize_ring(32, 53);
    resize_ring(4, 53);
    resize_ring(1, 7);
    resize_ring(32'h8000, 40000);
    resize_ring(64, 65535);

    // A size written again with its own value changes nothing
    resize_ring(64, 130);
    job_valid = 1'b0;
    wait_cycles(1);
  endtask

  // Write one record and check its address
  task automatic write_record(int index, int size, string what);
    logic [AXI_ADDR_W-1:0] expected;

    record = '0;
    record.kind = RECORD_COMPLETION;
    record.job = JOB_SEQ_W'(index);
    record.ring_index = RING_INDEX_W'(index);
    record_valid = 1'b1;
    #0;
    while (!record_ready) @(negedge clk);
    @(negedge clk);
    record_valid = 1'b0;
    while (!write_request) @(negedge clk);
    expected = record_address(index, size);
    check(write_address === expected, $sformatf(
          "%s: record %0d of a %0d-entry queue written at %h, expected %h",
          what,
          index,
          size,
          write_address,
          expected
          ));
    write_grant = 1'b1;
    @(negedge clk);
    write_grant = 1'b0;
    write_done_valid = 1'b1;
    @(negedge clk);
    write_done_valid = 1'b0;
    wait_cycles(1);
    check(cq_tail == RING_INDEX_W'(index + 1), $sformatf(
          "%s: tail %0d after record %0d", what, cq_tail, index));
    cq_head = cq_tail;
  endtask

  task automatic run_queue();
    int index;

    $display("tb_hn_cmd_resize: completion queue sizes");
    index = 0;
    for (int size = 4; size <= 32'h8000; size = size * 8) begin
      wait_cycles(2);
      check(!records_busy, $sformatf("record writer idle before the size %0d write", size));
      cq_size = RING_INDEX_W'(size);
      for (int count = 0; count < 6; count++) begin
        write_record(index, size, $sformatf("size %0d", size));
        index++;
      end
    end
    cq_size = 16'd1;
    for (int count = 0; count < 3; count++) begin
      write_record(index, 1, "size 1");
      index++;
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    ring_size = 16'd1;
    ring_enable = 1'b0;
    job_valid = 1'b0;
    ring_head = '0;
    cq_size = 16'd1;
    cq_head = '0;
    record_valid = 1'b0;
    record = '0;
    write_grant = 1'b0;
    write_done_valid = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);

    run_ring();
    run_queue();

    $display("tb_hn_cmd_resize: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
