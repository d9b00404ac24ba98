// Abort swept across a descriptor retire

localparam int ABORT_FIRST_OFFSET = -16;
localparam int ABORT_LAST_OFFSET = 6;
localparam int ABORT_FOLLOW_COUNT = DESC_SLOTS;
localparam int ABORT_JOB_LIMIT = 20000;

typedef enum int {
  ABORT_SAME_JOB,
  ABORT_QUEUED_JOB,
  ABORT_LONE_JOB
} abort_case_e;

// Outcomes of a trial
localparam int ABORT_FIRST_TAKES = 0;
localparam int ABORT_NEXT_TAKES = 1;
localparam int ABORT_UNEXPECTED = 2;

// Transfers of the sweep, placed once so that every trial uses the same addresses and regions
cmd_xfer_t abort_first;
cmd_xfer_t abort_second;
cmd_xfer_t abort_follow[ABORT_FOLLOW_COUNT];
int abort_first_runs;
int abort_second_runs;
longint abort_write_lead;

function automatic string abort_case_name(abort_case_e kind);
  case (kind)
    ABORT_SAME_JOB: return "same job";
    ABORT_QUEUED_JOB: return "queued job";
    default: return "lone job";
  endcase
endfunction

// New random source words and a fresh fill in the store area
function automatic void abort_refill(cmd_xfer_t x);
  int span;
  span = (x.runs - 1) * x.stride + x.run_bytes;
  for (int i = 0; i < x.words * 8; i++) env.memory.write8(x.source + i, 8'(env.rng.next32()));
  env.memory.poison(x.area - 32, span + 64, CMD_AREA_FILL);
endfunction

// Append a transfer whose load is cut into equal contiguous runs, and name its store to the order
// monitor
function automatic void abort_put(cmd_xfer_t x, int load_runs, bit last);
  bit [7:0] d[];
  hn_xfer_t load;
  int owner;
  cmd_xfer_descriptor(x, d);
  load = hn_xfer_t'(sys_get(d, DESC_OFF_XFER_INPUT, DESC_XFER_BYTES));
  load.run_bytes = 16'(x.words * 8 / load_runs);
  load.count1 = 16'(load_runs);
  load.stride1 = 32'(x.words * 8 / load_runs);
  hn_tb_put(d, DESC_OFF_XFER_INPUT, 1024'(load), DESC_XFER_BYTES);
  env.put_descriptor(d);
  owner = env.order.add_descriptor(x.record || last);
  env.order.add_write(owner, "store", x.area, x.area + (x.runs - 1) * x.stride + x.run_bytes);
endfunction

// Poll STATUS until no job is queued or in flight and no record waits, then let the last write
// response arrive
task automatic abort_wait_idle(string what);
  bit [31:0] status;
  int waited;
  waited = 0;
  env.axil.read_ok(REG_STATUS, status);
  while (!(status[STATUS_IDLE_BIT] && status[STATUS_JOBS_LSB+:STATUS_JOBS_W] == 0) &&
         waited < ABORT_JOB_LIMIT) begin
    repeat (16) @(posedge clk);
    waited += 20;
    env.axil.read_ok(REG_STATUS, status);
  end
  env.check(status[STATUS_IDLE_BIT], $sformatf("%s: idle within %0d cycles", what, ABORT_JOB_LIMIT
            ));
  if (!status[STATUS_IDLE_BIT]) env.report_state(what);
  repeat (100) @(posedge clk);
endtask

// Compare the unread records with the expected ones without consuming them
function automatic bit abort_records_match(hn_tb_record_expect_t expected[$], int available);
  if (available != expected.size()) return 1'b0;
  foreach (expected[i]) begin
    hn_record_t record;
    record = env.record_at(env.cq_head + i);
    if (record.kind != expected[i].kind || record.code != expected[i].code ||
        int'(record.job) != expected[i].job % 65536 ||
        int'(record.ring_index) != expected[i].ring_index % 65536 ||
        int'(record.descriptors) != expected[i].descriptors)
      return 1'b0;
  end
  return 1'b1;
endfunction

// Short form of the unread records, such as "completion 1, fault 6 after 1"
function automatic string abort_records_text(int available);
  string text;
  text = available == 0 ? "no record" : "";
  for (int i = 0; i < available; i++) begin
    hn_record_t record;
    record = env.record_at(env.cq_head + i);
    if (i > 0) text = {text, ", "};
    if (record.kind == RECORD_COMPLETION)
      text = {text, $sformatf("completion %0d", record.descriptors)};
    else text = {text, $sformatf("fault %0d after %0d", record.code, record.descriptors)};
  end
  return text;
endfunction

// Check the records, the interrupt causes, the indices and the idle status after a trial
task automatic abort_close(hn_tb_record_expect_t expected[$], string what);
  bit [31:0] causes;
  bit [31:0] status;
  bit [31:0] tail;
  int records;
  causes = '0;
  foreach (expected[i]) begin
    if (expected[i].kind == RECORD_COMPLETION) causes[IRQ_COMPLETION_BIT] = 1'b1;
    else causes[IRQ_FAULT_BIT] = 1'b1;
  end
  records = (env.cq_head + expected.size()) % 65536;
  env.check_records(expected, what);
  env.axil.read_ok(REG_IRQ_STATUS, status);
  env.check(status == causes, $sformatf(
            "%s: IRQ_STATUS %h, expected exactly %h", what, status, causes));
  env.clear_irq(causes, what);
  env.axil.read_ok(REG_CQ_TAIL, tail);
  env.check(int'(tail[15:0]) == records && env.cq_head == records, $sformatf(
            "%s: CQ_TAIL %0d and CQ_HEAD %0d at the %0d records expected so far",
            what,
            tail[15:0],
            env.cq_head,
            records
            ));
  env.check_idle(what);
  env.check_bus(what);
  env.check(env.order.violations == 0, $sformatf(
            "%s: no younger store or record write before an older record's response (%0d early%s%s)",
            what,
            env.order.violations,
            env.order.violations > 0 ? ", first: " : "",
            env.order.first_violation
            ));
  env.order.stop();
endtask

// A job of one transfer in every descriptor slot, which an abort left pending would fault
task automatic abort_follow_job(string what);
  hn_tb_record_expect_t expected[$];
  int first_index;
  first_index = env.ring_tail;
  env.order.start(env.cq_base, env.cq_base + env.cq_size * RECORD_BYTES);
  foreach (abort_follow[i]) begin
    abort_refill(abort_follow[i]);
    abort_put(abort_follow[i], 1, i == ABORT_FOLLOW_COUNT - 1);
  end
  env.doorbell();
  abort_wait_idle(what);
  expected.push_back(env.completion(
                     env.next_job, first_index + ABORT_FOLLOW_COUNT - 1, ABORT_FOLLOW_COUNT));
  env.next_job++;
  abort_close(expected, what);
  foreach (abort_follow[i]) cmd_check_xfer(abort_follow[i], $sformatf("%s: transfer %0d", what, i));
endtask

// Run one trial. With an abort, its write is accepted offset cycles from the reference edge of
// the retiring descriptor's record address, counted from the doorbell's accept edge. The
// outcome and the edge of the first record address after the doorbell are returned.
task automatic abort_trial(abort_case_e kind, bit with_abort, int offset, longint reference,
                           output int outcome, output longint record_edge);
  hn_tb_record_expect_t first_takes[$];
  hn_tb_record_expect_t next_takes[$];
  hn_tb_record_expect_t expected[$];
  bit [31:0] tail;
  bit reached;
  longint doorbell_edge;
  longint planned;
  longint abort_edge;
  string what;
  string label;
  int first_index;
  int job;
  int available;
  what = with_abort ? $sformatf("abort retire: %s, offset %0d", abort_case_name(kind), offset) :
      $sformatf("abort retire: %s, no abort", abort_case_name(kind));
  abort_refill(abort_first);
  if (kind != ABORT_LONE_JOB) abort_refill(abort_second);
  env.wait_power_down(4000, $sformatf("%s: before the doorbell", what), reached);

  // Queue the descriptors and ring, restarting the memory's random stream at the doorbell
  env.order.start(env.cq_base, env.cq_base + env.cq_size * RECORD_BYTES);
  first_index = env.ring_tail;
  job = env.next_job;
  abort_put(abort_first, abort_first_runs, kind != ABORT_SAME_JOB);
  if (kind == ABORT_SAME_JOB) abort_put(abort_second, abort_second_runs, 1'b1);
  env.knobs.clear_logs();
  fork
    sys_restart_at_doorbell();
    env.doorbell();
  join
  doorbell_edge = env.axil.write_accept_edge;
  if (kind == ABORT_QUEUED_JOB) begin
    abort_put(abort_second, abort_second_runs, 1'b1);
    env.doorbell();
  end
  env.next_job += kind == ABORT_QUEUED_JOB ? 2 : 1;

  // Write ABORT so that it is accepted at the planned edge
  abort_edge = -1;
  if (with_abort) begin
    planned = doorbell_edge + reference + offset;
    env.check(
        hn_tb_edge() <= planned - abort_write_lead, $sformatf(
        "%s: abort planned for doorbell +%0d, after the doorbells", what, planned - doorbell_edge));
    while (hn_tb_edge() < planned - abort_write_lead) @(posedge clk);
    env.axil.write_ok(REG_ABORT, 32'h1);
    abort_edge = env.axil.write_accept_edge;
    env.check(abort_edge == planned, $sformatf(
              "%s: abort accepted at doorbell +%0d, planned +%0d",
              what,
              abort_edge - doorbell_edge,
              planned - doorbell_edge
              ));
  end
  abort_wait_idle(what);
  record_edge = env.knobs.first_edge(1, env.cq_base, env.cq_base + env.cq_size * RECORD_BYTES);
  if (record_edge >= 0) record_edge -= doorbell_edge;

  // Records of the two outcomes that the specification allows
  case (kind)
    ABORT_SAME_JOB: begin
      first_takes.push_back(env.fault_exact(job, first_index, FAULT_ABORT, 0, 0));
      next_takes.push_back(env.completion(job, first_index, 1));
      if (with_abort)
        next_takes.push_back(env.fault_exact(job, first_index + 1, FAULT_ABORT, 0, 1));
      else next_takes.push_back(env.completion(job, first_index + 1, 2));
    end
    ABORT_QUEUED_JOB: begin
      first_takes.push_back(env.fault_exact(job, first_index, FAULT_ABORT, 0, 0));
      first_takes.push_back(env.completion(job + 1, first_index + 1, 1));
      next_takes.push_back(env.completion(job, first_index, 1));
      if (with_abort)
        next_takes.push_back(env.fault_exact(job + 1, first_index + 1, FAULT_ABORT, 0, 0));
      else next_takes.push_back(env.completion(job + 1, first_index + 1, 1));
    end
    default: begin
      first_takes.push_back(env.fault_exact(job, first_index, FAULT_ABORT, 0, 0));
      next_takes.push_back(env.completion(job, first_index, 1));
    end
  endcase

  // Take the outcome that the first record names, and hold the trial to all of it
  env.axil.read_ok(REG_CQ_TAIL, tail);
  available = int'(tail[15:0] - 16'(env.cq_head));
  if (available > 4) available = 4;
  if (with_abort && env.record_at(env.cq_head).kind == RECORD_FAULT && available > 0) begin
    expected = first_takes;
    outcome  = ABORT_FIRST_TAKES;
  end else begin
    expected = next_takes;
    outcome  = ABORT_NEXT_TAKES;
  end
  if (!abort_records_match(expected, available)) outcome = ABORT_UNEXPECTED;
  if (outcome == ABORT_FIRST_TAKES) label = "first aborted";
  else if (outcome == ABORT_UNEXPECTED) label = "unexpected";
  else if (kind == ABORT_LONE_JOB) label = "abort ignored";
  else label = "next aborted";
  label = {label, " (", abort_records_text(available), ")"};
  if (with_abort) begin
    $display(
        "abort retire: %s, offset %0d, abort at doorbell +%0d, first record address at +%0d: %s",
        abort_case_name(kind), offset, abort_edge - doorbell_edge, record_edge, label);
  end else begin
    $display("abort retire: %s, no abort, first record address at doorbell +%0d: %s",
             abort_case_name(kind), record_edge, abort_records_text(available));
  end
  abort_close(expected, what);

  // Stores of the descriptors that completed
  if (outcome == ABORT_FIRST_TAKES && kind == ABORT_QUEUED_JOB)
    cmd_check_xfer(abort_second, $sformatf("%s: job B", what));
  if (outcome != ABORT_FIRST_TAKES) cmd_check_xfer(abort_first, $sformatf("%s: first", what));
  if (!with_abort && kind != ABORT_LONE_JOB)
    cmd_check_xfer(abort_second, $sformatf("%s: second", what));

  // A descriptor retires before its record's address, so an abort accepted at or after that edge
  // is seen after the retire and goes to the next descriptor or job, or is ignored
  if (with_abort && offset >= 0) begin
    env.check(outcome == ABORT_NEXT_TAKES, $sformatf(
              "%s: the abort came after the retiring record's address, so the first descriptor completed",
              what
              ));
  end

  // Check that the trial repeated the reference up to the abort
  if (with_abort && offset > 0 && outcome == ABORT_NEXT_TAKES) begin
    env.check(record_edge == reference, $sformatf(
              "%s: record address at doorbell +%0d as in the reference trial (+%0d)",
              what,
              record_edge,
              reference
              ));
  end
  abort_follow_job($sformatf("%s: next job", what));
  sys_clean_job($sformatf("abort_retire_clean_%0d_%0d", int'(kind), offset - ABORT_FIRST_OFFSET));
endtask

// Measure the retiring record's address edge twice without an abort, then sweep the abort's
// accept edge across it one cycle at a time
task automatic abort_sweep(abort_case_e kind);
  string name;
  string outcomes;
  longint reference;
  longint again;
  int outcome;
  int switches;
  int previous;
  bit ordered;
  bit both;
  name = abort_case_name(kind);
  abort_trial(kind, 1'b0, 0, 0, outcome, reference);
  abort_trial(kind, 1'b0, 0, 0, outcome, again);
  env.check(reference > 0 && again == reference, $sformatf(
            "abort retire: %s: record address at doorbell +%0d in both trials without an abort (+%0d)",
            name,
            reference,
            again
            ));
  outcomes = "";
  switches = 0;
  ordered  = 1'b1;
  previous = ABORT_FIRST_TAKES;
  for (int offset = ABORT_FIRST_OFFSET; offset <= ABORT_LAST_OFFSET; offset++) begin
    abort_trial(kind, 1'b1, offset, reference, outcome, again);
    outcomes = {
      outcomes, outcome == ABORT_FIRST_TAKES ? "F" : outcome == ABORT_NEXT_TAKES ? "N" : "X"
    };
    if (outcome == ABORT_UNEXPECTED || outcome < previous) ordered = 1'b0;
    if (outcome != previous) switches++;
    previous = outcome;
  end
  both = outcomes[0] == "F" && outcomes[outcomes.len()-1] == "N";
  $display(
      "abort retire: %s, offsets %0d to %0d: %s (F first aborted, N next aborted or ignored, X unexpected)",
      name, ABORT_FIRST_OFFSET, ABORT_LAST_OFFSET, outcomes);
  env.check(ordered && both && switches == 1, $sformatf(
            "abort retire: %s: the outcome switches once, from the first to the next, across the window (%s)",
            name,
            outcomes
            ));
endtask

// Test: the accept edge of an ABORT write swept across the retire of a job's first descriptor,
// of a job's last descriptor with a job queued behind it, and of a lone job's last descriptor
task automatic test_cmd_abort_retire();
  longint start;

  // Fixed latencies and no backpressure, so that each trial repeats the cycles of the last
  env.knobs.set_quiet();
  cmd_latency(6, 6, 4, 4);
  env.knobs.fixed_read_latency = 6;
  env.knobs.interleave = 1'b0;
  env.configure(64, 64);
  env.knobs.log_enable = 1'b1;
  env.flits.enabled = 1'b1;

  // Measure the cycles from the start of a register write to its accept edge
  @(posedge clk);
  start = hn_tb_edge();
  env.axil.write_ok(REG_IRQ_ENABLE, 32'hF);
  abort_write_lead = env.axil.write_accept_edge - start;
  $display("abort retire: a register write is accepted %0d cycles after it starts",
           abort_write_lead);

  // Place the transfers once
  foreach (abort_follow[i]) begin
    abort_follow[i] = cmd_new_xfer(16, 1'b1, 2, 64, 96, 8 * i);
  end
  abort_first = cmd_new_xfer(32, 1'b1, 4, 64, 128, 0);
  abort_first_runs = 4;

  // D0 with a record and a long D1 in one job
  abort_first.record = 1'b1;
  abort_second = cmd_new_xfer(1024, 1'b1, 32, 256, 256, 0);
  abort_second_runs = 32;
  $display("abort retire: D0 loads and stores %0d bytes to %h, D1 %0d bytes to %h",
           abort_first.words * 8, abort_first.area, abort_second.words * 8, abort_second.area);
  abort_sweep(ABORT_SAME_JOB);

  // Job A of one descriptor and job B behind it, the same with another store area
  abort_first.record = 1'b0;
  abort_second = cmd_new_xfer(32, 1'b1, 4, 64, 128, 0);
  abort_second_runs = 4;
  abort_sweep(ABORT_QUEUED_JOB);

  // Job A alone
  abort_sweep(ABORT_LONE_JOB);
  cmd_latency(1, 4, 0, 2);
  env.knobs.fixed_read_latency = 0;
  env.knobs.interleave = 1'b1;
  check_axil("cmd abort retire");
endtask
