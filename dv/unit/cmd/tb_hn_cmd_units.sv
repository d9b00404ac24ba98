// Command processor unit testbench

module tb_hn_cmd_units;

  import hn_pkg::*;
  import hn_cmd_pkg::*;

  localparam longint CycleLimit = 200_000;
  localparam int RouteFirstBeat = DESC_OFF_ACT_ROUTES / AXI_BEAT_BYTES;
  localparam int WeightRouteBeat = DESC_OFF_WEIGHT_ROUTES / AXI_BEAT_BYTES;
  localparam int RoutesPerBeat = AXI_BEAT_BYTES / DESC_ROUTE_BYTES;
  localparam int SmallMesh = 2;
  localparam logic [AXI_ADDR_W-1:0] QueueBase = AXI_ADDR_W'(40'h80_0000_1000);

  logic   clk;
  logic   rst_n;
  string  case_name;

  // Clock, cycle count and time limit
  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) begin
      $display("tb_hn_cmd_units: time limit reached");
      $display("tb_hn_cmd_units: 0 passed, 1 failed");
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
      $display("tb_hn_cmd_units: FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Record writer
  logic records_request_valid;
  logic records_request_ready;
  hn_cmd_record_req_t records_request;
  logic [RING_INDEX_W-1:0] records_cq_size;
  logic [RING_INDEX_W-1:0] records_cq_head;
  logic records_clear_error;
  logic records_write_request;
  logic records_write_grant;
  hn_seq_t records_write_seq;
  logic [AXI_ADDR_W-1:0] records_write_address;
  hn_record_t records_write_payload;
  logic records_write_done_valid;
  logic records_write_done_error;
  logic [RING_INDEX_W-1:0] records_cq_tail;
  logic records_error;
  logic records_event_completion;
  logic records_event_fault;
  logic records_event_error;
  logic records_writing;
  logic records_busy;

  hn_cmd_records u_records (
      .clk               (clk),
      .rst_n             (rst_n),
      .request_valid     (records_request_valid),
      .request_ready     (records_request_ready),
      .request           (records_request),
      .cq_base           (QueueBase),
      .cq_size           (records_cq_size),
      .cq_head           (records_cq_head),
      .clear_record_error(records_clear_error),
      .hold              (1'b0),
      .write_request     (records_write_request),
      .write_grant       (records_write_grant),
      .write_seq         (records_write_seq),
      .write_address     (records_write_address),
      .write_payload     (records_write_payload),
      .write_done_valid  (records_write_done_valid),
      .write_done_error  (records_write_done_error),
      .cq_tail           (records_cq_tail),
      .record_error      (records_error),
      .event_completion  (records_event_completion),
      .event_fault       (records_event_fault),
      .event_record_error(records_event_error),
      .writing           (records_writing),
      .busy              (records_busy)
  );

  // Semaphore poller
  logic sem_candidate_valid;
  logic [SLOT_W-1:0] sem_candidate_slot;
  logic [AXI_ADDR_W-1:0] sem_candidate_address;
  logic [31:0] sem_candidate_value;
  hn_seq_t sem_candidate_seq;
  logic sem_read_request;
  logic sem_read_grant;
  hn_seq_t sem_read_seq;
  logic [AXI_ADDR_W-1:0] sem_read_address;
  logic sem_read_done;
  logic sem_value_valid;
  logic [31:0] sem_value;
  logic sem_passed;
  logic [SLOT_W-1:0] sem_slot;
  logic sem_busy;

  hn_cmd_sem u_sem (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (1'b0),
      .candidate_valid  (sem_candidate_valid),
      .candidate_slot   (sem_candidate_slot),
      .candidate_blocked(1'b0),
      .candidate_address(sem_candidate_address),
      .candidate_value  (sem_candidate_value),
      .candidate_seq    (sem_candidate_seq),
      .read_request     (sem_read_request),
      .read_grant       (sem_read_grant),
      .read_seq         (sem_read_seq),
      .read_address     (sem_read_address),
      .read_done        (sem_read_done),
      .dma_cmd_sem_valid(sem_value_valid),
      .dma_cmd_sem_value(sem_value),
      .passed           (sem_passed),
      .slot             (sem_slot),
      .busy             (sem_busy)
  );

  // Fault sequence
  logic fault_ready;
  hn_cmd_record_req_t fault_record;
  logic fault_active;
  logic fault_sources_stop;
  logic fault_flush;
  logic fault_flush_next;
  logic fault_cancel_valid;
  hn_seq_t fault_cancel_seq;
  logic fault_clear;
  logic fault_record_valid;
  logic fault_record_ready;
  hn_cmd_record_req_t fault_record_out;
  logic fault_job_skip;
  logic fault_issue_busy;
  logic fault_records_writing;

  hn_cmd_fault u_fault (
      .clk            (clk),
      .rst_n          (rst_n),
      .fault_ready    (fault_ready),
      .fault_record   (fault_record),
      .issue_busy     (fault_issue_busy),
      .records_writing(fault_records_writing),
      .dma_cmd_idle   (1'b1),
      .active         (fault_active),
      .sources_stop   (fault_sources_stop),
      .flush          (fault_flush),
      .flush_next     (fault_flush_next),
      .cancel_valid   (fault_cancel_valid),
      .cancel_seq     (fault_cancel_seq),
      .clear          (fault_clear),
      .record_valid   (fault_record_valid),
      .record_ready   (fault_record_ready),
      .record         (fault_record_out),
      .job_skip       (fault_job_skip)
  );

  // Check the early flush leads the flush by one cycle
  logic fault_flush_next_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_flush_next_q <= 1'b0;
    end else begin
      if (fault_flush !== fault_flush_next_q) check(1'b0, "flush differs from the early flush");
      fault_flush_next_q <= fault_flush_next;
    end
  end

  // DMA command issue, with only the two write requesters that meet at the write port
  logic issue_signal_pending;
  logic issue_signal_taken;
  logic issue_signal_request;
  logic issue_signal_grant;
  hn_seq_t issue_signal_seq;
  logic [AXI_ADDR_W-1:0] issue_signal_address;
  logic [31:0] issue_signal_value;
  logic issue_record_pending;
  logic issue_record_taken;
  logic issue_record_request;
  logic issue_record_grant;
  hn_seq_t issue_record_seq;
  logic [AXI_ADDR_W-1:0] issue_record_address;
  hn_record_t issue_record_payload;
  logic issue_write_valid;
  logic issue_write_ready;
  hn_dma_write_cmd_t issue_write_cmd;
  logic issue_busy;

  /* verilator lint_off PINCONNECTEMPTY */
  hn_cmd_issue u_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (1'b0),
      .fetch_request      (1'b0),
      .fetch_grant        (),
      .fetch_seq          ('0),
      .fetch_address      ('0),
      .weights_request    (1'b0),
      .weights_grant      (),
      .weights_seq        ('0),
      .weights_address    ('0),
      .weights_bytes      ('0),
      .sem_read_request   (1'b0),
      .sem_read_grant     (),
      .sem_read_seq       ('0),
      .sem_read_address   ('0),
      .load_request       (1'b0),
      .load_grant         (),
      .load_seq           ('0),
      .load_slot          ('0),
      .load_xfer          ('0),
      .store_request      (1'b0),
      .store_grant        (),
      .store_seq          ('0),
      .store_slot         ('0),
      .signal_request     (issue_signal_request),
      .signal_grant       (issue_signal_grant),
      .signal_seq         (issue_signal_seq),
      .signal_address     (issue_signal_address),
      .signal_value       (issue_signal_value),
      .record_request     (issue_record_request),
      .record_grant       (issue_record_grant),
      .record_seq         (issue_record_seq),
      .record_address     (issue_record_address),
      .record_payload     (issue_record_payload),
      .ram_read_valid     (),
      .ram_read_addr      (),
      .ram_read_parity    (),
      .ram_data_valid     (1'b0),
      .ram_data_for_issue (1'b0),
      .ram_data           ('0),
      .cmd_dma_read_valid (),
      .dma_cmd_read_ready (1'b1),
      .cmd_dma_read_cmd   (),
      .cmd_dma_write_valid(issue_write_valid),
      .dma_cmd_write_ready(issue_write_ready),
      .cmd_dma_write_cmd  (issue_write_cmd),
      .busy               (issue_busy)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Route check of the 2x2 build
  logic route_start;
  logic route_beat_valid;
  logic [DESC_BEAT_W-1:0] route_beat_index;
  logic [AXI_DATA_W-1:0] route_beat_data;
  logic route_beat_fail;

  hn_cmd_route_check #(
      .MESH_DIM(SmallMesh)
  ) u_route_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .start     (route_start),
      .mapping   ('0),
      .placements('0),
      .beat_valid(route_beat_valid),
      .beat_index(route_beat_index),
      .beat_data (route_beat_data),
      .beat_fail (route_beat_fail)
  );

  // Feeder program bound
  hn_layer_t feeder_layer;
  logic feeder_beat_valid;
  logic [DESC_BEAT_W-1:0] feeder_beat_index;
  logic [AXI_DATA_W-1:0] feeder_beat_data;
  logic feeder_beat_fail;
  logic feeder_busy;

  hn_cmd_feeder_check u_feeder_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .layer     (feeder_layer),
      .beat_valid(feeder_beat_valid),
      .beat_index(feeder_beat_index),
      .beat_data (feeder_beat_data),
      .beat_fail (feeder_beat_fail),
      .busy      (feeder_busy)
  );

  // Look-ahead rule of the feeder programs
  hn_layer_t lookahead_layer;
  hn_mapping_t lookahead_mapping;
  logic lookahead_beat_valid;
  logic [DESC_BEAT_W-1:0] lookahead_beat_index;
  logic [AXI_DATA_W-1:0] lookahead_beat_data;
  logic lookahead_beat_fail;
  logic lookahead_busy;

  hn_cmd_lookahead_check u_lookahead_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .layer     (lookahead_layer),
      .mapping   (lookahead_mapping),
      .beat_valid(lookahead_beat_valid),
      .beat_index(lookahead_beat_index),
      .beat_data (lookahead_beat_data),
      .beat_fail (lookahead_beat_fail),
      .busy      (lookahead_busy)
  );

  // Layer, region and scratchpad rules
  logic layer_start;
  hn_layer_t layer_layer;
  hn_mapping_t layer_mapping;
  logic layer_done;
  logic layer_fail_shape;
  logic layer_fail_region;
  logic layer_fail_scratchpad;
  logic layer_fail_unsupported;

  hn_cmd_layer_check u_layer_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (1'b0),
      .start           (layer_start),
      .layer           (layer_layer),
      .mapping         (layer_mapping),
      .placements      ('0),
      .done            (layer_done),
      .fail_shape      (layer_fail_shape),
      .fail_region     (layer_fail_region),
      .fail_scratchpad (layer_fail_scratchpad),
      .fail_unsupported(layer_fail_unsupported)
  );

  // Record writes: count the events
  int completion_events;
  int fault_events;
  int record_error_events;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      completion_events <= 0;
      fault_events <= 0;
      record_error_events <= 0;
    end else begin
      completion_events <= completion_events + int'(records_event_completion);
      fault_events <= fault_events + int'(records_event_fault);
      record_error_events <= record_error_events + int'(records_event_error);
    end
  end

  // Issue: drop each request once granted, and take the write commands that the DMA accepts
  hn_dma_write_cmd_t taken_cmds[$];

  assign issue_signal_request = issue_signal_pending && !issue_signal_taken;
  assign issue_record_request = issue_record_pending && !issue_record_taken;

  always_ff @(posedge clk) begin
    issue_signal_taken <= issue_signal_pending && (issue_signal_taken || issue_signal_grant);
    issue_record_taken <= issue_record_pending && (issue_record_taken || issue_record_grant);
    if (issue_write_valid && issue_write_ready) begin
      taken_cmds.push_back(issue_write_cmd);
    end
  end

  function automatic hn_cmd_record_req_t make_record(hn_record_type_e kind, int job, int index);
    hn_cmd_record_req_t record;
    record = '0;
    record.kind = kind;
    record.code = (kind == RECORD_FAULT) ? FAULT_ILLEGAL_DESC : FAULT_NONE;
    record.job = JOB_SEQ_W'(job);
    record.ring_index = RING_INDEX_W'(index);
    record.detail = 32'(FIELD_ROUTE);
    record.descriptors = 32'(index + 1);
    record.seq = '{job: JOB_SEQ_W'(job), desc: DESC_SEQ_W'({6'(index), 2'b00})};
    return record;
  endfunction

  // Queue one record request and wait until the writer takes it
  task automatic push_record(hn_cmd_record_req_t record);
    records_request <= record;
    records_request_valid <= 1'b1;
    @(posedge clk);
    while (!records_request_ready) begin
      @(posedge clk);
    end
    @(negedge clk);
    records_request_valid <= 1'b0;
  endtask

  // Wait for the write request, hold the grant back, then answer with a response
  task automatic serve_record(int grant_delay, int response_delay, logic error,
                              logic clear_with_response, output hn_record_t payload,
                              output logic [AXI_ADDR_W-1:0] address);
    int waited;
    waited = 0;
    while (!records_write_request && waited < 100) begin
      wait_cycles(1);
      waited++;
    end
    check(records_write_request, "record writer raised no write request");
    payload = records_write_payload;
    address = records_write_address;
    for (int step = 0; step < grant_delay; step++) begin
      wait_cycles(1);
      check(records_write_request, "write request dropped while the grant was held back");
      check(records_write_payload == payload, "record payload changed while waiting for the grant");
    end
    records_write_grant <= 1'b1;
    wait_cycles(1);
    records_write_grant <= 1'b0;
    check(!records_write_request, "write request still raised after its grant");
    wait_cycles(response_delay);
    records_write_done_valid <= 1'b1;
    records_write_done_error <= error;
    records_clear_error <= clear_with_response;
    wait_cycles(1);
    records_write_done_valid <= 1'b0;
    records_write_done_error <= 1'b0;
    records_clear_error <= 1'b0;
    wait_cycles(3);
  endtask

  // Records: grant held back, a failed record write and the clear of the sticky error
  task automatic run_records();
    hn_cmd_record_req_t first;
    hn_cmd_record_req_t second;
    hn_cmd_record_req_t third;
    hn_record_t payload;
    logic [AXI_ADDR_W-1:0] address;
    int tail_before;

    $display("tb_hn_cmd_units: records with the write grant held back");
    first = make_record(RECORD_COMPLETION, 3, 7);
    push_record(first);
    serve_record(6, 4, 1'b0, 1'b0, payload, address);
    check(address == QueueBase, $sformatf("first record at 0x%0x", address));
    check(payload.kind == RECORD_COMPLETION && payload.job == 16'd3 && payload.ring_index == 16'd7,
          "first record fields");
    check(payload.descriptors == 32'd8, "first record descriptor count");
    check(records_cq_tail == 16'd1, $sformatf("tail %0d after one record", records_cq_tail));
    check(completion_events == 1, "one completion event");
    check(!records_error, "no record error after an OKAY response");

    $display("tb_hn_cmd_units: fault record whose write fails");
    second = make_record(RECORD_FAULT, 3, 8);
    tail_before = int'(records_cq_tail);
    push_record(second);
    serve_record(0, 2, 1'b1, 1'b0, payload, address);
    check(address == QueueBase + AXI_ADDR_W'(tail_before * RECORD_BYTES), $sformatf(
          "second record at 0x%0x", address));
    check(payload.kind == RECORD_FAULT && payload.code == FAULT_ILLEGAL_DESC,
          "second record fields");
    check(records_error, "record error set by a failed record write");
    check(record_error_events == 1, "one record error event");
    check(fault_events == 0, "no fault event for a failed fault record");

    $display("tb_hn_cmd_units: record error clear");
    records_clear_error <= 1'b1;
    wait_cycles(1);
    records_clear_error <= 1'b0;
    wait_cycles(1);
    check(!records_error, "record error cleared");

    $display("tb_hn_cmd_units: failure and clear of the record error in one cycle");
    third = make_record(RECORD_COMPLETION, 4, 9);
    push_record(third);
    serve_record(1, 1, 1'b1, 1'b1, payload, address);
    check(records_error, "the failure wins over a clear in the same cycle");
    check(record_error_events == 2, "second record error event");
    records_clear_error <= 1'b1;
    wait_cycles(1);
    records_clear_error <= 1'b0;
    wait_cycles(1);
    check(!records_error, "record error cleared again");
    check(completion_events == 1, "no completion event for a failed record");
  endtask

  // Timestamp: move the low half near its wrap, then queue one record at each cycle around the carry
  task automatic run_timestamp();
    hn_record_t payload;
    logic [AXI_ADDR_W-1:0] address;
    logic [63:0] expected;
    logic [31:0] high;
    int lead;

    high = '0;
    for (int offset = -2; offset <= 2; offset++) begin
      // Hold the low half for one edge, so that it counts on from the forced value
      @(negedge clk);
      force u_records.time_low_q = 32'hFFFF_FFF0;
      @(negedge clk);
      release u_records.time_low_q;
      lead = 16 + offset;
      records_cq_head <= records_cq_tail;
      wait_cycles(lead);
      expected = {high, 32'hFFFF_FFF0} + 64'(lead);
      $display("tb_hn_cmd_units: record queued at timestamp 0x%016x", expected);
      records_request <= make_record(RECORD_COMPLETION, 5, 10 + offset);
      records_request_valid <= 1'b1;
      @(posedge clk);
      check(records_request_ready, "record queue full before the timestamp record");
      @(negedge clk);
      records_request_valid <= 1'b0;
      serve_record(0, 1, 1'b0, 1'b0, payload, address);
      check(payload.timestamp == expected, $sformatf(
            "record queued %0d cycles from the low-half wrap has timestamp 0x%016x, expected 0x%016x",
            offset,
            payload.timestamp,
            expected
            ));
      high++;
    end
  endtask

  // Semaphore: read grant held back, a mismatch, the poll interval and a late read response
  task automatic run_sem();
    longint grant_cycle;
    longint request_cycle;
    int passes;

    $display("tb_hn_cmd_units: semaphore poll with the read grant held back");
    sem_candidate_slot <= SLOT_W'(2);
    sem_candidate_address <= AXI_ADDR_W'(40'h12_3456_7890);
    sem_candidate_value <= 32'h0000_0003;
    sem_candidate_seq <= '{job: 16'd6, desc: 8'h14};
    sem_candidate_valid <= 1'b1;
    passes = 0;
    wait_cycles(2);
    check(sem_read_request, "no semaphore read request");
    for (int step = 0; step < 8; step++) begin
      wait_cycles(1);
      check(sem_read_request, "semaphore read request dropped before its grant");
      check(sem_read_address == AXI_ADDR_W'(40'h12_3456_7890), "semaphore read address");
      check(sem_read_seq == '{job: 16'd6, desc: 8'h14}, "semaphore read sequence");
    end
    sem_read_grant <= 1'b1;
    wait_cycles(1);
    sem_read_grant <= 1'b0;
    grant_cycle = cycle;
    check(!sem_read_request, "semaphore read request after its grant");

    // Answer with a value that does not match
    wait_cycles(5);
    sem_value_valid <= 1'b1;
    sem_value <= 32'h0000_0002;
    sem_read_done <= 1'b1;
    wait_cycles(1);
    sem_value_valid <= 1'b0;
    sem_read_done   <= 1'b0;
    check(!sem_passed, "semaphore passed on a value that does not match");

    // Wait for the next poll
    request_cycle = 0;
    for (int step = 0; step < 200 && request_cycle == 0; step++) begin
      passes += int'(sem_passed);
      if (sem_read_request) begin
        request_cycle = cycle;
      end else begin
        wait_cycles(1);
      end
    end
    check(request_cycle != 0, "no second semaphore read");
    check(
        request_cycle - grant_cycle >= longint'(SEM_POLL_INTERVAL) - 1 &&
          request_cycle - grant_cycle <= longint'(SEM_POLL_INTERVAL) + 2,
        $sformatf(
        "second semaphore read %0d cycles after the first grant, expected about %0d",
        request_cycle - grant_cycle,
        SEM_POLL_INTERVAL
        ));
    sem_read_grant <= 1'b1;
    wait_cycles(1);
    sem_read_grant <= 1'b0;

    // Answer with the matching value, and the read completion three cycles later
    wait_cycles(2);
    sem_value_valid <= 1'b1;
    sem_value <= 32'h0000_0003;
    wait_cycles(1);
    sem_value_valid <= 1'b0;
    wait_cycles(3);
    check(!sem_passed, "semaphore passed before its read completed");
    sem_read_done <= 1'b1;
    @(posedge clk);
    passes += int'(sem_passed);
    check(sem_passed && sem_slot == SLOT_W'(2),
          "semaphore passed for slot 2 with its read completion");
    @(negedge clk);
    sem_read_done <= 1'b0;
    sem_candidate_valid <= 1'b0;
    wait_cycles(4);
    check(passes == 1, $sformatf("semaphore passed %0d times", passes));
    check(!sem_busy, "semaphore poller idle after the pass");
  endtask

  // Fault: the sequence runs to its record, and the record waits while the writer is busy
  task automatic run_fault();
    hn_cmd_record_req_t record;
    int flush_cycles;
    int cancels;
    int clears;
    int skips;
    logic cancel_seen;
    logic clear_seen;

    $display("tb_hn_cmd_units: fault record held back by the record writer");
    record = make_record(RECORD_FAULT, 9, 21);
    record.code = FAULT_READ_SLVERR;
    record.seq.desc = 8'h55;
    fault_record <= record;
    fault_ready <= 1'b1;
    fault_record_ready <= 1'b0;
    flush_cycles = 0;
    cancels = 0;
    clears = 0;
    skips = 0;
    cancel_seen = 1'b0;
    clear_seen = 1'b0;
    wait_cycles(1);
    check(fault_active && fault_sources_stop, "fault sequence started");
    fault_ready  <= 1'b0;
    fault_record <= '0;
    for (int step = 0; step < 200 && !fault_record_valid; step++) begin
      flush_cycles += int'(fault_flush);
      if (fault_cancel_valid) begin
        cancels++;
        cancel_seen = 1'b1;
        check(fault_cancel_seq.job == 16'd9 && fault_cancel_seq.desc == 8'h54, $sformatf(
              "cancel of job %0d descriptor 0x%0x", fault_cancel_seq.job, fault_cancel_seq.desc));
      end
      if (fault_clear) begin
        clears++;
        clear_seen = 1'b1;
        check(cancel_seen, "clear before the cancel");
      end
      check(fault_sources_stop == (!cancel_seen || fault_cancel_valid),
            "sources stopped exactly until the cancel");
      wait_cycles(1);
    end
    check(fault_record_valid, "no fault record");
    check(flush_cycles == FLUSH_CYCLES, $sformatf("flush lasted %0d cycles", flush_cycles));
    check(cancels == 1 && clears == 1, "one cancel and one clear");
    check(clear_seen, "fault record before the clear");

    // Keep the writer busy for a while
    for (int step = 0; step < 10; step++) begin
      check(fault_record_valid && fault_active, "fault record dropped while the writer was busy");
      check(fault_record_out == record, "fault record changed while waiting");
      check(!fault_job_skip, "job skipped before the record was taken");
      wait_cycles(1);
    end
    fault_record_ready <= 1'b1;
    @(posedge clk);
    skips += int'(fault_job_skip);
    @(negedge clk);
    fault_record_ready <= 1'b0;
    wait_cycles(1);
    check(skips == 1, "job skipped once the record was taken");
    check(!fault_active && !fault_record_valid, "fault sequence idle after its record");
  endtask

  // Fault: the cancel waits while the issue stage holds a command or the record writer writes
  task automatic run_fault_quiet();
    hn_cmd_record_req_t record;
    int flush_cycles;
    int held;
    int cancel_after;

    $display("tb_hn_cmd_units: fault cancel held back by a busy issue stage and record writer");
    record = make_record(RECORD_FAULT, 12, 30);
    record.code = FAULT_WRITE_SLVERR;
    fault_issue_busy <= 1'b1;
    fault_records_writing <= 1'b1;
    fault_record <= record;
    fault_ready <= 1'b1;
    fault_record_ready <= 1'b0;
    wait_cycles(1);
    fault_ready  <= 1'b0;
    fault_record <= '0;

    // Run through the flush with both busy
    flush_cycles = 0;
    for (int step = 0; step < 100 && !(flush_cycles > 0 && !fault_flush); step++) begin
      flush_cycles += int'(fault_flush);
      check(!fault_cancel_valid, "cancel before the flush ended");
      wait_cycles(1);
    end
    check(flush_cycles == FLUSH_CYCLES, $sformatf("flush lasted %0d cycles", flush_cycles));

    // Release the issue stage first, then the record writer
    held = 0;
    for (int step = 0; step < 24; step++) begin
      if (step == 10) fault_issue_busy <= 1'b0;
      held += int'(fault_cancel_valid);
      check(fault_sources_stop, "sources released before the cancel");
      wait_cycles(1);
    end
    check(held == 0, $sformatf("%0d cancel cycles while the issue stage or writer was busy", held));
    fault_records_writing <= 1'b0;
    cancel_after = -1;
    for (int step = 0; step < 8 && cancel_after < 0; step++) begin
      wait_cycles(1);
      if (fault_cancel_valid) cancel_after = step;
    end
    check(cancel_after >= 0 && cancel_after <= 1, $sformatf(
          "cancel %0d cycles after the record writer went idle", cancel_after));
    check(fault_cancel_seq.job == 16'd12, $sformatf("cancel of job %0d", fault_cancel_seq.job));

    // Finish the sequence
    for (int step = 0; step < 50 && !fault_record_valid; step++) wait_cycles(1);
    check(fault_record_valid && fault_record_out == record, "fault record after the cancel");
    fault_record_ready <= 1'b1;
    wait_cycles(1);
    fault_record_ready <= 1'b0;
    wait_cycles(1);
    check(!fault_active, "fault sequence idle after its record");
  endtask

  // Issue: a semaphore write and a record write while the DMA holds its write port
  task automatic run_issue();
    hn_record_t payload;
    logic saw_signal;
    logic saw_record;

    $display("tb_hn_cmd_units: semaphore and record writes against a busy DMA write port");
    payload = '0;
    payload.kind = RECORD_COMPLETION;
    payload.job = 16'd11;
    payload.timestamp = 64'h0123_4567_89AB_CDEF;
    issue_write_ready <= 1'b0;
    issue_signal_seq <= '{job: 16'd11, desc: 8'h21};
    issue_signal_address <= AXI_ADDR_W'(40'h00_4000_0040);
    issue_signal_value <= 32'hCAFE_0001;
    issue_record_seq <= '{job: 16'd11, desc: 8'h22};
    issue_record_address <= AXI_ADDR_W'(40'h00_5000_0020);
    issue_record_payload <= payload;
    issue_signal_pending <= 1'b1;
    issue_record_pending <= 1'b1;
    wait_cycles(3);
    check(issue_write_valid, "no write command");
    check(issue_signal_request != issue_record_request, "exactly one write request granted");
    for (int step = 0; step < 12; step++) begin
      hn_dma_write_cmd_t held;
      held = issue_write_cmd;
      wait_cycles(1);
      check(issue_write_valid && issue_write_cmd == held,
            "write command changed while the DMA held it");
      check(issue_signal_request || issue_record_request,
            "second write granted while the port was held");
    end
    issue_write_ready <= 1'b1;
    for (int step = 0; step < 20 && taken_cmds.size() < 2; step++) begin
      wait_cycles(1);
    end
    wait_cycles(2);
    check(taken_cmds.size() == 2, $sformatf("%0d write commands taken", taken_cmds.size()));
    check(!issue_write_valid && !issue_busy, "issue idle after both writes");
    saw_signal = 1'b0;
    saw_record = 1'b0;
    foreach (taken_cmds[index]) begin
      hn_dma_write_cmd_t command;
      command = taken_cmds[index];
      if (command.kind == DMA_WRITE_SEM) begin
        saw_signal = 1'b1;
        check(
            command.xfer.address == 64'h00_4000_0040 && command.payload[31:0] == 32'hCAFE_0001 &&
              command.payload_bytes == 6'd4 && command.seq ==
            '{job: 16'd11, desc: 8'h21}, "semaphore write command");
      end else if (command.kind == DMA_WRITE_RECORD) begin
        saw_record = 1'b1;
        check(
            command.xfer.address == 64'h00_5000_0020 && command.payload == 256'(payload) &&
              command.payload_bytes == 6'(RECORD_BYTES) && command.seq ==
            '{job: 16'd11, desc: 8'h22}, "record write command");
      end else begin
        check(1'b0, $sformatf("unexpected write command kind %0d", command.kind));
      end
    end
    check(saw_signal && saw_record, "both writes issued");
    issue_signal_pending <= 1'b0;
    issue_record_pending <= 1'b0;
  endtask

  // Route check of the 2x2 build: entries of routers outside the build must be zero
  task automatic route_beat(int beat, int part, hn_route_t route, logic expect_fail, string what);
    hn_route_t [RoutesPerBeat-1:0] routes;
    routes = '0;
    routes[part] = route;
    route_beat_index <= DESC_BEAT_W'(beat);
    route_beat_data  <= AXI_DATA_W'(routes);
    route_beat_valid <= 1'b1;
    @(posedge clk);
    check(route_beat_fail == expect_fail, $sformatf("%s: beat_fail %0b", what, route_beat_fail));
    @(negedge clk);
    route_beat_valid <= 1'b0;
  endtask

  task automatic run_route();
    hn_route_t route;

    $display("tb_hn_cmd_units: route entries of routers outside the 2x2 build");
    route_start <= 1'b1;
    wait_cycles(1);
    route_start <= 1'b0;
    wait_cycles(20);
    for (int row = SmallMesh; row < MAX_MESH_DIM; row++) begin
      for (int part = 0; part < RoutesPerBeat; part++) begin
        route_beat(RouteFirstBeat + row, part, '0, 1'b0, $sformatf(
                   "zero activation route (%0d,%0d)", row, part));
        route = '0;
        route.east = ROUTE_FROM_WEST;
        route_beat(RouteFirstBeat + row, part, route, 1'b1, $sformatf(
                   "activation route (%0d,%0d) outside the build", row, part));
        route = '0;
        route.reserved = 14'h1;
        route_beat(WeightRouteBeat + row, part, route, 1'b1, $sformatf(
                   "weight route (%0d,%0d) outside the build", row, part));
        route_beat(WeightRouteBeat + row, part, '0, 1'b0, $sformatf(
                   "zero weight route (%0d,%0d)", row, part));
      end
    end
  endtask

  // Feeder bound from the word index formula, with every sum taken without wrap
  function automatic longint signed16(logic [15:0] value);
    return longint'($signed(value));
  endfunction

  function automatic longint min2(longint left, longint right);
    return (left < right) ? left : right;
  endfunction

  function automatic longint max2(longint left, longint right);
    return (left > right) ? left : right;
  endfunction

  // Smallest and largest word index of a program, and whether it reads anything
  function automatic void word_span(hn_feeder_prog_t feeder_program, hn_layer_t layer,
                                    output bit reads, output longint low, output longint high);
    longint last;
    longint x_first;
    longint x_last;
    longint y_first;
    longint y_last;
    longint origin;
    longint pass_step;
    longint terms[4][2];
    last = longint'(feeder_program.count3) - 1;
    x_first = max2(
        0, signed16(feeder_program.x_start) + min2(0, last * signed16(feeder_program.x_pass_step)));
    x_last = min2(
        longint'(layer.in_width) - 1,
        signed16(
            feeder_program.x_start
        ) + longint'(feeder_program.count1) - 1 + max2(
            0, last * signed16(feeder_program.x_pass_step))
    );
    y_first = max2(
        0, signed16(feeder_program.y_start) + min2(0, last * signed16(feeder_program.y_pass_step)));
    y_last = min2(
        longint'(layer.in_height) - 1,
        signed16(
            feeder_program.y_start
        ) + longint'(feeder_program.count2) - 1 + max2(
            0, last * signed16(feeder_program.y_pass_step))
    );
    reads = (x_first <= x_last) && (y_first <= y_last);
    origin = signed16(feeder_program.base) -
        signed16(feeder_program.x_start) * signed16(feeder_program.stride1) -
        signed16(feeder_program.y_start) * signed16(feeder_program.stride2);
    pass_step = signed16(feeder_program.stride3) -
        signed16(feeder_program.x_pass_step) * signed16(feeder_program.stride1) -
        signed16(feeder_program.y_pass_step) * signed16(feeder_program.stride2);
    // Each term at both ends of its range
    terms[0] = '{0, (longint'(feeder_program.count0) - 1) * signed16(feeder_program.stride0)};
    terms[1] = '{
        x_first * signed16(feeder_program.stride1),
        x_last * signed16(feeder_program.stride1)
    };
    terms[2] = '{
        y_first * signed16(feeder_program.stride2),
        y_last * signed16(feeder_program.stride2)
    };
    terms[3] = '{0, last * pass_step};
    low = origin;
    high = origin;
    for (int term = 0; term < 4; term++) begin
      low += min2(terms[term][0], terms[term][1]);
      high += max2(terms[term][0], terms[term][1]);
    end
  endfunction

  function automatic bit feeder_legal(hn_feeder_prog_t feeder_program, hn_layer_t layer);
    bit reads;
    longint low;
    longint high;
    longint words;
    if (!feeder_program.enable) return 1;
    if (feeder_program.count0 == 0 || feeder_program.count1 == 0 || feeder_program.count2 == 0 || feeder_program.count3 == 0)
      return 0;
    word_span(feeder_program, layer, reads, low, high);
    if (!reads) return 1;
    words = longint'(layer.input_region.row_count) << layer.input_region.bank_log2;
    return (high - low < 65536) && ((low & 64'hFFFF) + high - low < words);
  endfunction

  function automatic logic [15:0] random_step(int limit, int wide_percent);
    if ($urandom_range(0, 99) < wide_percent) begin
      return 16'($urandom);
    end
    return 16'($signed(32'($urandom_range(0, 2 * limit)) - 32'(limit)));
  endfunction

  function automatic logic [15:0] random_count(int limit);
    case ($urandom_range(
        0, 19
    ))
      0: return 16'd0;
      1: return 16'($urandom_range(1000, 65535));
      default: return 16'($urandom_range(1, limit));
    endcase
  endfunction

  // Feeder: random programs with negative channel and pass strides and long pass walks
  task automatic run_feeder(int count);
    int legal_count;
    int negative_channel;
    int negative_pass;
    int long_walks;

    $display("tb_hn_cmd_units: %0d feeder programs against the word bound", count);
    legal_count = 0;
    negative_channel = 0;
    negative_pass = 0;
    long_walks = 0;
    for (int index = 0; index < count; index++) begin
      hn_feeder_prog_t feeder_program;
      hn_layer_t layer;
      bit reads;
      longint low;
      longint high;
      longint words;
      bit expect_legal;
      int fails;
      int number;

      layer = '0;
      layer.in_width = 16'($urandom_range(1, 40));
      layer.in_height = 16'($urandom_range(1, 40));
      layer.input_region.bank_log2 = 2'($urandom_range(0, 3));
      layer.input_region.row_count = 12'($urandom_range(1, 2047));
      feeder_program = '0;
      feeder_program.enable = ($urandom_range(0, 15) != 0);
      feeder_program.count0 = random_count(8);
      feeder_program.count1 = random_count(24);
      feeder_program.count2 = random_count(24);
      feeder_program.count3 = random_count(6);
      feeder_program.stride0 = random_step(64, 3);
      feeder_program.stride1 = random_step(64, 3);
      feeder_program.stride2 = random_step(600, 3);
      feeder_program.stride3 = random_step(3000, 5);
      feeder_program.x_start = random_step(6, 2);
      feeder_program.y_start = random_step(6, 2);
      feeder_program.x_pass_step = random_step(6, 8);
      feeder_program.y_pass_step = random_step(6, 8);
      feeder_program.base = 16'($urandom);

      // Move the lowest word into the region in most programs, so that both verdicts are common
      words = longint'(layer.input_region.row_count) << layer.input_region.bank_log2;
      word_span(feeder_program, layer, reads, low, high);
      if (reads && $urandom_range(0, 3) != 0) begin
        longint target;
        target = longint'($urandom_range(0, 32'(words - 1)));
        feeder_program.base = 16'(signed16(feeder_program.base) + target - low);
      end
      expect_legal = feeder_legal(feeder_program, layer);
      legal_count += int'(expect_legal);
      negative_channel += int'(feeder_program.enable && feeder_program.stride0[15] && feeder_program.count0 > 1);
      if (feeder_program.enable && feeder_program.count3 > 1) begin
        longint pass_step;
        pass_step = signed16(feeder_program.stride3) -
            signed16(feeder_program.x_pass_step) * signed16(feeder_program.stride1) -
            signed16(feeder_program.y_pass_step) * signed16(feeder_program.stride2);
        negative_pass += int'(pass_step < 0);
        long_walks += int'((longint'(feeder_program.count3) - 1) * max2(
            signed16(feeder_program.x_pass_step), -signed16(feeder_program.x_pass_step)
        ) >= (longint'(1) << 17));
      end

      // Send the program as its two beats, then watch for the verdict
      number = index % MAX_FEEDERS;
      feeder_layer <= layer;
      feeder_beat_index <= DESC_BEAT_W'(DESC_OFF_FEEDERS / AXI_BEAT_BYTES + 2 * number);
      feeder_beat_data <= AXI_DATA_W'(feeder_program);
      feeder_beat_valid <= 1'b1;
      wait_cycles(1);
      feeder_beat_index <= DESC_BEAT_W'(DESC_OFF_FEEDERS / AXI_BEAT_BYTES + 2 * number + 1);
      feeder_beat_data  <= AXI_DATA_W'($bits(feeder_program)'(feeder_program) >> AXI_DATA_W);
      wait_cycles(1);
      feeder_beat_valid <= 1'b0;
      fails = 0;
      for (int step = 0; step < 14; step++) begin
        fails += int'(feeder_beat_fail);
        wait_cycles(1);
      end
      check(!feeder_busy, "feeder check busy after its program");
      check(fails == int'(!expect_legal), $sformatf(
            {
              "feeder program %0d: %s expected, check failed it %0d times (counts %0d %0d %0d %0d, ",
              "strides %0d %0d %0d %0d, start %0d %0d, pass steps %0d %0d, base %0d, %0dx%0d, %0d words)"
            },
            index,
            expect_legal ? "legal" : "illegal",
            fails,
            feeder_program.count0,
            feeder_program.count1,
            feeder_program.count2,
            feeder_program.count3,
            signed16(
                feeder_program.stride0
            ),
            signed16(
                feeder_program.stride1
            ),
            signed16(
                feeder_program.stride2
            ),
            signed16(
                feeder_program.stride3
            ),
            signed16(
                feeder_program.x_start
            ),
            signed16(
                feeder_program.y_start
            ),
            signed16(
                feeder_program.x_pass_step
            ),
            signed16(
                feeder_program.y_pass_step
            ),
            signed16(
                feeder_program.base
            ),
            layer.in_width,
            layer.in_height,
            words
            ));
    end
    $display("tb_hn_cmd_units: %0d legal, %0d with a negative channel stride", legal_count,
             negative_channel);
    $display(
        "tb_hn_cmd_units: %0d with a negative pass stride, %0d with a column pass walk of 2^17 or more",
        negative_pass, long_walks);
  endtask

  // Layer check: the parameter region holds 16 words per output group. The counts of output
  // channels past the largest legal one reach the capped word count.
  task automatic run_layer_params();
    localparam int FullRows = GB_ROWS;
    // Output channels and rows of the parameter region, eight banks wide
    int cases[12][2] = '{
        '{8, 2},
        '{8, 1},
        '{4096, 1024},
        '{4097, 1024},
        '{4096, 1023},
        '{8192, FullRows},
        '{8193, FullRows},
        '{32760, FullRows},
        '{32761, FullRows},
        '{32768, FullRows},
        '{40000, FullRows},
        '{65528, FullRows}
    };

    $display("tb_hn_cmd_units: parameter region against the output channels");
    foreach (cases[index]) begin
      int channels;
      int rows;
      int groups;
      longint words;
      bit region_bad;
      bit shape_bad;
      int waited;
      channels = cases[index][0];
      rows = cases[index][1];
      groups = (channels + 7) / 8;
      words = longint'(groups) * longint'(16);
      region_bad = words > longint'(rows) * longint'(GB_BANKS);
      shape_bad = channels > (1 << OUT_CH_W);

      // Give the other regions the whole buffer, so only the parameter region can fail
      layer_layer = '0;
      layer_layer.kind = LAYER_CONV;
      layer_layer.filter_rows = 8'd1;
      layer_layer.filter_cols = 8'd1;
      layer_layer.stride = 8'd1;
      layer_layer.in_height = 16'd1;
      layer_layer.in_width = 16'd1;
      layer_layer.in_channels = 16'd8;
      layer_layer.out_height = 16'd1;
      layer_layer.out_width = 16'd1;
      layer_layer.out_channels = 16'(channels);
      layer_layer.input_region = '{
          reserved: '0,
          row_count: 12'(FullRows),
          base_row: '0,
          bank_log2: 2'd3,
          first_bank: '0
      };
      layer_layer.output_region = layer_layer.input_region;
      layer_layer.param_region = '{
          reserved: '0,
          row_count: 12'(rows),
          base_row: '0,
          bank_log2: 2'd3,
          first_bank: '0
      };
      layer_mapping = '0;
      layer_mapping.filters = 8'd8;
      layer_mapping.channels_per_flit = 8'd8;
      layer_mapping.fmaps = 8'd1;
      layer_mapping.outputs_per_pass = 16'd1;
      layer_mapping.passes = 16'd1;
      layer_mapping.cluster_enable = 16'h0001;
      layer_mapping.pe_row_enable = 8'd1;
      layer_mapping.pe_col_enable = 8'd1;
      layer_start = 1'b1;
      wait_cycles(1);
      layer_start = 1'b0;
      waited = 0;
      while (!layer_done && waited < 20) begin
        wait_cycles(1);
        waited++;
      end
      check(layer_done, $sformatf("%0d output channels: no result", channels));
      check(layer_fail_region == region_bad, $sformatf(
            "%0d output channels, %0d parameter words in %0d: region failed %0b, expected %0b",
            channels,
            words,
            rows * 8,
            layer_fail_region,
            region_bad
            ));
      check(layer_fail_shape == shape_bad, $sformatf(
            "%0d output channels: shape failed %0b, expected %0b",
            channels,
            layer_fail_shape,
            shape_bad
            ));
      check(!layer_fail_scratchpad && !layer_fail_unsupported, $sformatf(
            "%0d output channels: scratchpad or build rule failed", channels));
      wait_cycles(1);
    end
  endtask

  // Look-ahead: send one program whose only selecting loop is the column loop over a channel loop
  // of count0 iterations, and count the cycles in which the check fails it
  task automatic lookahead_program(int count0, output int fails);
    hn_feeder_prog_t feeder_program;
    feeder_program = '0;
    feeder_program.enable = 1'b1;
    feeder_program.count0 = 16'(count0);
    feeder_program.count1 = 16'd4;
    feeder_program.count2 = 16'd1;
    feeder_program.count3 = 16'd1;
    feeder_program.tag_col_select = 8'b0000_0010;
    lookahead_beat_index <= DESC_BEAT_W'(DESC_OFF_FEEDERS / AXI_BEAT_BYTES);
    lookahead_beat_data  <= AXI_DATA_W'(feeder_program);
    lookahead_beat_valid <= 1'b1;
    wait_cycles(1);
    lookahead_beat_index <= DESC_BEAT_W'(DESC_OFF_FEEDERS / AXI_BEAT_BYTES + 1);
    lookahead_beat_data  <= AXI_DATA_W'($bits(feeder_program)'(feeder_program) >> AXI_DATA_W);
    wait_cycles(1);
    lookahead_beat_valid <= 1'b0;
    fails = 0;
    for (int step = 0; step < 10; step++) begin
      fails += int'(lookahead_beat_fail);
      wait_cycles(1);
    end
  endtask

  // Look-ahead: depthwise layers whose window passes 16 bytes, layers with a window, and
  // convolutions of more than 16 filters, each at its flit budget and one flit above it. The
  // programs select PEs only by the column loop. Budgets stay below 63 flits, the most that the
  // check counts in a block. Every layer that passes the scratchpad rule has a budget of at most 32.
  task automatic run_lookahead();
    // Kind, channels per flit, groups, fmaps, stride and filters of each layer
    int shapes[10][6] = '{
        '{1, 8, 16, 1, 1, 0},
        '{1, 8, 4, 2, 1, 0},
        '{1, 8, 4, 1, 2, 0},
        '{1, 8, 2, 2, 1, 0},
        '{1, 4, 1, 1, 1, 0},
        '{1, 4, 2, 2, 2, 0},
        '{0, 8, 1, 1, 1, 8},
        '{0, 8, 1, 1, 1, 20},
        '{0, 4, 2, 1, 2, 17},
        '{0, 8, 1, 2, 1, 255}
    };

    $display("tb_hn_cmd_units: look-ahead of depthwise layers and of wide convolutions");
    foreach (shapes[shape]) begin
      bit depthwise;
      int channels;
      int groups;
      int fmaps;
      int stride;
      int filters;
      int window;
      int padded;
      int look_ahead;
      int budget;
      depthwise = shapes[shape][0] != 0;
      channels = shapes[shape][1];
      groups = shapes[shape][2];
      fmaps = shapes[shape][3];
      stride = shapes[shape][4];
      filters = depthwise ? channels * groups : shapes[shape][5];

      // Work out the look-ahead in positions and the flit budget of one block
      window = 16 / (fmaps * channels * groups);
      padded = (filters + 1) / 2 * 2;
      look_ahead = (fmaps * padded <= 8) ? 2 * stride + window : stride + window;
      budget = fmaps * groups * look_ahead;

      lookahead_layer   <= '0;
      lookahead_mapping <= '0;
      wait_cycles(1);
      lookahead_layer.kind <= depthwise ? LAYER_DEPTHWISE : LAYER_CONV;
      lookahead_layer.stride <= 8'(stride);
      lookahead_layer.filter_cols <= 8'd3;
      lookahead_mapping.channels_per_flit <= 8'(channels);
      lookahead_mapping.group_log2 <= 8'($clog2(groups));
      lookahead_mapping.fmaps <= 8'(fmaps);
      lookahead_mapping.filters <= 8'(filters);
      for (int extra = 0; extra < 2; extra++) begin
        int fails;
        lookahead_program(budget + extra, fails);
        check(fails == extra, $sformatf(
              "%s q=%0d G=%0d n=%0d U=%0d P=%0d: %0d flits a block against %0d, check failed it %0d times",
              depthwise ? "depthwise" : "convolution",
              channels,
              groups,
              fmaps,
              stride,
              filters,
              budget + extra,
              budget,
              fails
              ));
      end
    end
  endtask

  // Sequence
  initial begin
    passed = 0;
    failed = 0;
    if (!$value$plusargs("case=%s", case_name)) case_name = "all";
    rst_n = 1'b0;
    records_request_valid = 1'b0;
    records_request = '0;
    records_cq_size = 16'd4;
    records_cq_head = '0;
    records_clear_error = 1'b0;
    records_write_grant = 1'b0;
    records_write_done_valid = 1'b0;
    records_write_done_error = 1'b0;
    sem_candidate_valid = 1'b0;
    sem_candidate_slot = '0;
    sem_candidate_address = '0;
    sem_candidate_value = '0;
    sem_candidate_seq = '0;
    sem_read_grant = 1'b0;
    sem_read_done = 1'b0;
    sem_value_valid = 1'b0;
    sem_value = '0;
    fault_ready = 1'b0;
    fault_record = '0;
    fault_record_ready = 1'b0;
    fault_issue_busy = 1'b0;
    fault_records_writing = 1'b0;
    issue_signal_pending = 1'b0;
    issue_signal_seq = '0;
    issue_signal_address = '0;
    issue_signal_value = '0;
    issue_record_pending = 1'b0;
    issue_record_seq = '0;
    issue_record_address = '0;
    issue_record_payload = '0;
    issue_write_ready = 1'b1;
    route_start = 1'b0;
    route_beat_valid = 1'b0;
    route_beat_index = '0;
    route_beat_data = '0;
    feeder_layer = '0;
    lookahead_layer = '0;
    lookahead_mapping = '0;
    lookahead_beat_valid = 1'b0;
    layer_start = 1'b0;
    layer_layer = '0;
    layer_mapping = '0;
    lookahead_beat_index = '0;
    lookahead_beat_data = '0;
    feeder_beat_valid = 1'b0;
    feeder_beat_index = '0;
    feeder_beat_data = '0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(4);

    $display("tb_hn_cmd_units: case %s", case_name);
    if (case_name == "all" || case_name == "records") run_records();
    if (case_name == "all" || case_name == "sem") run_sem();
    if (case_name == "all" || case_name == "fault") run_fault();
    if (case_name == "all" || case_name == "fault") run_fault_quiet();
    if (case_name == "all" || case_name == "issue") run_issue();
    if (case_name == "all" || case_name == "route") run_route();
    if (case_name == "all" || case_name == "feeder") run_feeder(3000);
    if (case_name == "all" || case_name == "lookahead") run_lookahead();
    if (case_name == "all" || case_name == "layer") run_layer_params();
    if (case_name == "timestamp") run_timestamp();
    if (passed == 0) begin
      $display("tb_hn_cmd_units: unknown case %s", case_name);
      failed++;
    end

    $display("tb_hn_cmd_units: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
