// Buffer ECC tests

// The netlist is flat and has no macro hierarchy to reach, so the gate build leaves these out
`ifndef HN_GATE_SIM

localparam int ECC_MACRO_BITS = 39;
localparam int ECC_FLIP_DELAY = 4;
localparam int ECC_CLEAR_SLACK = 10;

`define HN_TB_ECC_MACRO(BANK, COLUMN) u_dut.u_gbuf.g_bank[BANK].u_sram.gen_column[COLUMN].u_macro
`define HN_TB_ECC_FLIP(BANK) \
    BANK: begin \
      if (column == 0) `HN_TB_ECC_MACRO(BANK, 0).flip_bit(row, offset); \
      else `HN_TB_ECC_MACRO(BANK, 1).flip_bit(row, offset); \
    end
`define HN_TB_ECC_READ(BANK) \
    BANK: begin \
      low  = `HN_TB_ECC_MACRO(BANK, 0).mem[row]; \
      high = `HN_TB_ECC_MACRO(BANK, 1).mem[row]; \
    end

// One accepted request at a buffer port
typedef struct {
  longint edge_at;
  int port;
  bit write;
  int bank;
  int row;
  int index;
  bit [63:0] wdata;
} ecc_access_t;

// A stored word with flipped bits, and the reads that saw it before it was written again
typedef struct {
  string region;
  int key;
  int bank;
  int row;
  int index;
  bit [63:0] data;
  bit [71:0] mask;
  longint flip_edge;
  int reads;
  longint first_read;
  int first_port;
  bit rewritten;
} ecc_flip_t;

// A flip or a check due some cycles after a port write
typedef struct {
  longint due;
  bit rejected;
  bit verify_only;
  string region;
  int key;
  int bank;
  int row;
  int index;
  bit [63:0] wdata;
  bit [71:0] mask;
} ecc_pending_t;

// One read of a flipped word
typedef struct {
  longint edge_at;
  int key;
  int bank;
} ecc_flip_read_t;

// One write beat on the AXI4 manager port
typedef struct {
  longint edge_at;
  longint unsigned address;
  bit [AXI_STRB_W-1:0] strobe;
  int burst;
} ecc_beat_t;

// Monitor state
bit ecc_monitor_on;
bit ecc_record_all;
ecc_access_t ecc_accesses[$];
int ecc_read_count[int];
longint ecc_last_access[int];
longint ecc_first_grant = -1;
ecc_flip_t ecc_flips[$];
int ecc_flip_at[int];
ecc_flip_read_t ecc_flip_reads[$];
ecc_pending_t ecc_pending[$];
int ecc_encoder_errors;

// Flip on write: the next matching port writes get the queued masks
bit ecc_watch_on;
string ecc_watch_region;
int ecc_watch_low;
int ecc_watch_high;
int ecc_watch_skip;
int ecc_watch_stride;
bit ecc_watch_store_mid;
bit [71:0] ecc_watch_masks[$];
hn_xfer_t ecc_store_xfer;

// Register injection expected at the next port write to a bank
bit ecc_inject_on;
int ecc_inject_bank;
bit [71:0] ecc_inject_mask;

// Store beats and the bank awake watch over a clear
ecc_beat_t ecc_beats[$];
longint unsigned ecc_aw_address[$];
int ecc_beat_in_burst;
int ecc_burst_serial;
bit ecc_awake_watch;
longint ecc_awake_from;
longint ecc_awake_until;
int ecc_awake_violations;
longint ecc_awake_first_violation;

function automatic int ecc_key(int bank, int row);
  return bank * GB_ROWS + row;
endfunction

// Invert one stored bit through the macro model
task automatic ecc_flip_bit(int bank, int row, int stored_bit);
  int column;
  int offset;
  column = stored_bit / ECC_MACRO_BITS;
  offset = stored_bit % ECC_MACRO_BITS;
  case (bank)
    `HN_TB_ECC_FLIP(0)
    `HN_TB_ECC_FLIP(1)
    `HN_TB_ECC_FLIP(2)
    `HN_TB_ECC_FLIP(3)
    `HN_TB_ECC_FLIP(4)
    `HN_TB_ECC_FLIP(5)
    `HN_TB_ECC_FLIP(6)
    `HN_TB_ECC_FLIP(7)
    default: ;
  endcase
endtask

// Stored 72-bit word of a bank and row, as the macros hold it
function automatic logic [71:0] ecc_stored(int bank, int row);
  logic [ECC_MACRO_BITS-1:0] low;
  logic [ECC_MACRO_BITS-1:0] high;
  low  = 'x;
  high = 'x;
  case (bank)
    `HN_TB_ECC_READ(0)
    `HN_TB_ECC_READ(1)
    `HN_TB_ECC_READ(2)
    `HN_TB_ECC_READ(3)
    `HN_TB_ECC_READ(4)
    `HN_TB_ECC_READ(5)
    `HN_TB_ECC_READ(6)
    `HN_TB_ECC_READ(7)
    default: ;
  endcase
  return {high[71-ECC_MACRO_BITS:0], low};
endfunction

task automatic ecc_flip_mask(int bank, int row, bit [71:0] mask);
  for (int k = 0; k < 72; k++) if (mask[k]) ecc_flip_bit(bank, row, k);
endtask

function automatic string ecc_mask_text(bit [71:0] mask);
  string text;
  text = "";
  for (int k = 0; k < 72; k++) if (mask[k]) text = {text, $sformatf(" %0d", k)};
  return text;
endfunction

function automatic int ecc_mask_bits(bit [71:0] mask);
  return $countones(mask);
endfunction

// Forget every access, flip, watch and beat
function automatic void ecc_clear_tracking();
  ecc_accesses.delete();
  ecc_read_count.delete();
  ecc_last_access.delete();
  ecc_first_grant = -1;
  ecc_flips.delete();
  ecc_flip_at.delete();
  ecc_flip_reads.delete();
  ecc_pending.delete();
  ecc_encoder_errors = 0;
  ecc_watch_on = 1'b0;
  ecc_watch_masks.delete();
  ecc_watch_store_mid = 1'b0;
  ecc_inject_on = 1'b0;
  ecc_beats.delete();
endfunction

function automatic void ecc_add_flip(string region, int bank, int row, int index, bit [63:0] data,
                                     bit [71:0] mask, longint when);
  ecc_flip_t flip;
  flip.region = region;
  flip.key = ecc_key(bank, row);
  flip.bank = bank;
  flip.row = row;
  flip.index = index;
  flip.data = data;
  flip.mask = mask;
  flip.flip_edge = when;
  flip.reads = 0;
  flip.first_read = -1;
  flip.first_port = -1;
  flip.rewritten = 1'b0;
  ecc_flip_at[flip.key] = ecc_flips.size();
  ecc_flips.push_back(flip);
endfunction

// Memory address of a store's region word, walking i1, then i2, then i3
function automatic longint unsigned ecc_store_address(hn_xfer_t xfer, int index);
  int words;
  int run;
  words = int'(xfer.run_bytes) / 8;
  run = index / words;
  return longint'(xfer.address) + longint'(run / (int'(xfer.count1) * int'(xfer.count2))) *
      xfer.stride3 + longint'((run / int'(xfer.count1)) % int'(xfer.count2)) * xfer.stride2 +
      longint'(run % int'(xfer.count1)) * xfer.stride1 + 8 * (index % words);
endfunction

// A store word followed by at least one more beat of the same run in the same 512-byte block
function automatic bit ecc_store_mid_burst(int index);
  longint unsigned address;
  int words;
  words = int'(ecc_store_xfer.run_bytes) / 8;
  address = ecc_store_address(ecc_store_xfer, index);
  if (index % words + 3 >= words) return 1'b0;
  return (address >> 9) == ((address + 16) >> 9) && (address & 15) == 0;
endfunction

// Note one accepted request: count reads, follow flipped words, cancel and arm flips
function automatic void ecc_note(longint now, int port, bit write, int bank, int row, int index,
                                 bit [63:0] wdata);
  int key;
  key = ecc_key(bank, row);
  if (ecc_first_grant < 0) ecc_first_grant = now;
  if (!write) ecc_read_count[key] = ecc_read_count.exists(key) ? ecc_read_count[key] + 1 : 1;
  ecc_last_access[key] = now;
  if (ecc_record_all) begin
    ecc_access_t access;
    access.edge_at = now;
    access.port = port;
    access.write = write;
    access.bank = bank;
    access.row = row;
    access.index = index;
    access.wdata = wdata;
    ecc_accesses.push_back(access);
  end

  // Reads of a flipped word until it is written again
  if (ecc_flip_at.exists(key)) begin
    int i;
    i = ecc_flip_at[key];
    if (!ecc_flips[i].rewritten && now > ecc_flips[i].flip_edge) begin
      if (write) begin
        ecc_flips[i].rewritten = 1'b1;
      end else begin
        ecc_flip_read_t seen;
        ecc_flips[i].reads++;
        if (ecc_flips[i].first_read < 0) begin
          ecc_flips[i].first_read = now;
          ecc_flips[i].first_port = port;
        end
        seen.edge_at = now;
        seen.key = key;
        seen.bank = bank;
        ecc_flip_reads.push_back(seen);
      end
    end
  end

  // Any access to a word waiting for its flip cancels the flip
  foreach (ecc_pending[i]) if (ecc_pending[i].key == key) ecc_pending[i].rejected = 1'b1;

  // The injection lands on the next port write to its bank
  if (write && ecc_inject_on && bank == ecc_inject_bank) begin
    ecc_pending_t check;
    ecc_add_flip("injection", bank, row, index, wdata, ecc_inject_mask, now);
    check.due = now + ECC_FLIP_DELAY;
    check.rejected = 1'b0;
    check.verify_only = 1'b1;
    check.region = "injection";
    check.key = key;
    check.bank = bank;
    check.row = row;
    check.index = index;
    check.wdata = wdata;
    check.mask = ecc_inject_mask;
    ecc_pending.push_back(check);
    ecc_inject_on = 1'b0;
  end

  // A watched write takes the next mask
  if (write && ecc_watch_on && ecc_watch_masks.size() > 0 && port >= ecc_watch_low &&
      port <= ecc_watch_high && !ecc_flip_at.exists(key) &&
      (!ecc_watch_store_mid || ecc_store_mid_burst(index))) begin
    bit waiting;
    waiting = 1'b0;
    foreach (ecc_pending[i]) if (ecc_pending[i].key == key) waiting = 1'b1;
    if (!waiting) begin
      if (ecc_watch_skip > 0) begin
        ecc_watch_skip--;
      end else begin
        ecc_pending_t flip;
        flip.due = now + ECC_FLIP_DELAY;
        flip.rejected = 1'b0;
        flip.verify_only = 1'b0;
        flip.region = ecc_watch_region;
        flip.key = key;
        flip.bank = bank;
        flip.row = row;
        flip.index = index;
        flip.wdata = wdata;
        flip.mask = ecc_watch_masks.pop_front();
        ecc_pending.push_back(flip);
        ecc_watch_skip = ecc_watch_stride;
      end
    end
  end
endfunction

// Flip the words whose delay has passed, or give a cancelled mask back to the watch
task automatic ecc_run_pending(longint now);
  ecc_pending_t kept[$];
  foreach (ecc_pending[i]) begin
    ecc_pending_t item;
    logic [71:0] stored;
    logic [71:0] expected;
    item = ecc_pending[i];
    if (item.due > now) begin
      kept.push_back(item);
      continue;
    end
    expected = hn_ecc_model_pkg::encode(item.wdata);
    if (item.verify_only) begin
      expected ^= item.mask;
    end else if (item.rejected) begin
      ecc_watch_masks.push_front(item.mask);
      ecc_watch_skip = 0;
      continue;
    end
    stored = ecc_stored(item.bank, item.row);
    if (stored !== expected) begin
      ecc_encoder_errors++;
      if (ecc_encoder_errors <= 4)
        $display("ECC: bank %0d row %0d stored %h, the model encodes %h (%s)", item.bank, item.row,
                 stored, expected, item.region);
    end
    if (item.verify_only) continue;
    ecc_flip_mask(item.bank, item.row, item.mask);
    ecc_add_flip(item.region, item.bank, item.row, item.index, item.wdata, item.mask, now);
  end
  ecc_pending = kept;
endtask

// Watch the requester ports of the buffer
always @(posedge clk) begin
  if (rst_n && ecc_monitor_on) begin
    longint now;
    now = hn_tb_edge();
    for (int p = 0; p < gb_port_count(MESH_DIM); p++) begin
      if (u_dut.u_gbuf.port_req_valid[p] === 1'b1 && u_dut.u_gbuf.port_req_ready[p] === 1'b1)
      begin
        hn_gb_req_t request;
        hn_gb_location_t location;
        request  = u_dut.u_gbuf.port_req[p];
        location = region_locate(request.region, request.index);
        ecc_note(now, p, request.write, int'(location.bank), int'(location.row),
                 int'(request.index), request.wdata);
      end
    end
    ecc_run_pending(now);
  end
end

// Log write beats, each with the address its burst gives it
always @(posedge clk) begin
  if (!rst_n) begin
    ecc_aw_address.delete();
    ecc_beat_in_burst = 0;
  end else begin
    if (m_axi_awvalid && m_axi_awready) ecc_aw_address.push_back(longint'(m_axi_awaddr));
    if (m_axi_wvalid && m_axi_wready && ecc_aw_address.size() > 0) begin
      ecc_beat_t beat;
      beat.edge_at = hn_tb_edge();
      beat.address = (ecc_aw_address[0] & ~64'(15)) + 16 * ecc_beat_in_burst;
      beat.strobe = m_axi_wstrb;
      beat.burst = ecc_burst_serial;
      if (ecc_monitor_on) ecc_beats.push_back(beat);
      ecc_beat_in_burst++;
      if (m_axi_wlast) begin
        void'(ecc_aw_address.pop_front());
        ecc_beat_in_burst = 0;
        ecc_burst_serial++;
      end
    end
  end
end

// Every bank must stay awake while the clear runs
always @(posedge clk) begin
  if (rst_n && ecc_awake_watch && hn_tb_edge() >= ecc_awake_from &&
      hn_tb_edge() <= ecc_awake_until && hn_tb_globals::bank_awake != '1) begin
    if (ecc_awake_violations == 0) ecc_awake_first_violation = hn_tb_edge();
    ecc_awake_violations++;
  end
end

// The model against its own rules, before any test relies on it
function automatic void ecc_model_check(string what);
  int errors;
  errors = hn_ecc_model_pkg::self_check(64'h0, 7) + hn_ecc_model_pkg::self_check('1, 7) +
      hn_ecc_model_pkg::self_check({env.rng.next32(), env.rng.next32()}, 5);
  env.check(errors == 0, $sformatf("%s: SECDED model decodes every single and sampled double flip (%0d errors)",
            what, errors));
endfunction

// ECC_CAPTURE value of the first flipped word read since the tracking was cleared, ties going to
// the lowest bank
function automatic bit [31:0] ecc_expected_capture();
  int best;
  hn_ecc_model_pkg::hn_ecc_decode_t result;
  bit [31:0] value;
  best = -1;
  foreach (ecc_flips[i]) begin
    if (ecc_flips[i].reads == 0 || ecc_flips[i].mask == 0) continue;
    if (best < 0 || ecc_flips[i].first_read < ecc_flips[best].first_read ||
        (ecc_flips[i].first_read == ecc_flips[best].first_read && ecc_flips[i].bank < ecc_flips[best].bank))
      best = i;
  end
  if (best < 0) return 32'h0;
  result = hn_ecc_model_pkg::decode(hn_ecc_model_pkg::encode(ecc_flips[best].data) ^
                                    ecc_flips[best].mask);
  value = '0;
  value[ECC_CAPTURE_VALID_BIT] = result.outcome != hn_ecc_model_pkg::ECC_CLEAN;
  value[ECC_CAPTURE_UNCORRECTABLE_BIT] = result.outcome == hn_ecc_model_pkg::ECC_UNCORRECTABLE;
  value[ECC_CAPTURE_BANK_LSB+:GB_BANK_W] = GB_BANK_W'(ecc_flips[best].bank);
  value[ECC_CAPTURE_ROW_LSB+:GB_ROW_W] = GB_ROW_W'(ecc_flips[best].row);
  value[ECC_CAPTURE_SYNDROME_LSB+:8] = result.syndrome;
  return value;
endfunction

// Corrected reads expected in ECC_COUNT: every read of a word with one flipped bit
function automatic int ecc_expected_count();
  int count;
  count = 0;
  foreach (ecc_flips[i]) if (ecc_mask_bits(ecc_flips[i].mask) == 1) count += ecc_flips[i].reads;
  return count;
endfunction

// Compare ECC_CAPTURE and ECC_COUNT with the values expected
task automatic ecc_check_registers(bit [31:0] capture, int count, string what);
  bit [31:0] value;
  env.axil.read_ok(REG_ECC_CAPTURE, value);
  env.check(value == capture, $sformatf(
            "%s: ECC_CAPTURE %h, expected %h (valid, uncorrectable, bank, row, syndrome)", what,
            value, capture));
  env.axil.read_ok(REG_ECC_COUNT, value);
  env.check(value == 32'(count), $sformatf("%s: ECC_COUNT %0d, expected %0d", what, value, count));
endtask

// IRQ_STATUS ECC causes, before the job's causes are cleared
task automatic ecc_check_causes(bit corrected, bit uncorrectable, string what);
  bit [31:0] status;
  env.axil.read_ok(REG_IRQ_STATUS, status);
  env.check(status[IRQ_ECC_CORRECTED_BIT] == corrected && status[IRQ_ECC_UNCORRECTABLE_BIT] ==
            uncorrectable, $sformatf(
            "%s: IRQ_STATUS %h, ECC corrected %0d and uncorrectable %0d expected", what, status,
            corrected, uncorrectable));
endtask

// Clear the capture and the count, and check that both read 0
task automatic ecc_clear_registers(string what);
  env.axil.write_ok(REG_ECC_CLEAR, 32'h3);
  ecc_check_registers(32'h0, 0, $sformatf("%s: after ECC_CLEAR", what));
endtask

// Split a case's descriptor into a transfer-only load and a compute without loads
function automatic void ecc_split(hn_tb_conv_case layer_case, ref bit [7:0] load[],
                                  ref bit [7:0] compute[], ref bit [7:0] full[]);
  hn_desc_flags_t flags;
  hn_desc_flags_t load_flags;
  layer_case.build_descriptor(full);
  compute = full;
  flags = hn_desc_flags_t'(hn_tb_legality::get(compute, DESC_OFF_FLAGS, 4));
  load = new[DESC_BYTES];
  foreach (load[i]) load[i] = 8'h00;
  for (int i = DESC_OFF_XFER_INPUT; i < DESC_OFF_XFER_STORE; i++) begin
    load[i] = compute[i];
    compute[i] = 8'h00;
  end
  load_flags = '0;
  load_flags.magic = DESC_MAGIC;
  load_flags.load_input = flags.load_input;
  load_flags.load_residual = flags.load_residual;
  load_flags.load_param = flags.load_param;
  hn_tb_put(load, DESC_OFF_FLAGS, 1024'(load_flags), 4);
  flags.load_input = 1'b0;
  flags.load_residual = 1'b0;
  flags.load_param = 1'b0;
  hn_tb_put(compute, DESC_OFF_FLAGS, 1024'(flags), 4);
endfunction

// Keep only the input transfer of a load descriptor
function automatic void ecc_input_only(ref bit [7:0] load[]);
  hn_desc_flags_t flags;
  flags = hn_desc_flags_t'(hn_tb_legality::get(load, DESC_OFF_FLAGS, 4));
  flags.load_residual = 1'b0;
  flags.load_param = 1'b0;
  hn_tb_put(load, DESC_OFF_FLAGS, 1024'(flags), 4);
  for (int i = DESC_OFF_XFER_RESIDUAL; i < DESC_OFF_XFER_STORE; i++) load[i] = 8'h00;
endfunction

// Ring one descriptor as a job that must complete, with the ECC causes it must raise
task automatic ecc_complete(bit [7:0] d[], bit corrected, bit uncorrectable, int limit,
                            string what);
  hn_tb_record_expect_t expected[$];
  bit seen;
  env.put_descriptor(d);
  env.doorbell();
  env.wait_irq(limit, seen);
  env.check(seen, $sformatf("%s: interrupt within %0d cycles", what, limit));
  if (!seen) return;
  repeat (50) @(posedge clk);
  ecc_check_causes(corrected, uncorrectable, what);
  expected.push_back(env.completion(env.next_job, (env.ring_tail + 65535) % 65536, 1));
  env.next_job++;
  env.check_records(expected, what);
  env.clear_irq(32'h1 << IRQ_COMPLETION_BIT, what);
  env.check_idle(what);
endtask

// Compute job of a resident case with the flit scoreboard and the counters
task automatic ecc_compute(hn_tb_conv_case layer_case, bit [7:0] d[], bit corrected,
                           bit uncorrectable, string what);
  if (env.flits.enabled) layer_case.predict_flits(env.flits);
  env.mark_counters();
  ecc_complete(d, corrected, uncorrectable, 200000, what);
  env.check_output(layer_case);
  if (env.flits.enabled) env.check_flits(what);
  env.check_bus(what);
  env.check_counters(what);
endtask

// Ring a compute job that must end in one FAULT_GB_ECC record naming the flipped word
task automatic ecc_fault(bit [7:0] d[], string what);
  hn_tb_record_expect_t expected[$];
  bit seen;
  int index;
  longint unsigned detail;
  index = env.ring_tail;
  env.put_descriptor(d);
  env.mark_counters();
  env.doorbell();
  env.wait_irq(200000, seen);
  env.check(seen, $sformatf("%s: interrupt", what));
  if (!seen) return;
  repeat (200) @(posedge clk);
  env.check(ecc_flips.size() == 1 && ecc_flips[0].reads > 0, $sformatf(
            "%s: the flipped word was read (%0d flips, %0d reads)", what, ecc_flips.size(),
            ecc_flips.size() > 0 ? ecc_flips[0].reads : 0));
  ecc_check_causes(1'b0, 1'b1, what);
  detail = 0;
  if (ecc_flips.size() > 0) begin
    detail = (longint'(ecc_flips[0].bank) << FAULT_GB_BANK_LSB) |
        (longint'(ecc_flips[0].row) << FAULT_GB_ROW_LSB);
    $display("%s: bank %0d row %0d bits%s, first read at port %0d edge %0d", what,
             ecc_flips[0].bank, ecc_flips[0].row, ecc_mask_text(ecc_flips[0].mask),
             ecc_flips[0].first_port, ecc_flips[0].first_read);
  end
  expected.push_back(env.fault_exact(env.next_job, index, FAULT_GB_ECC, detail, 0));
  env.next_job++;
  env.check_records(expected, what);
  ecc_check_registers(ecc_expected_capture(), 0, what);
  env.clear_irq(32'h1 << IRQ_FAULT_BIT, what);
  env.check_idle(what);
  env.check_counters(what);
  env.check_bus(what);
  env.flits.clear();
  env.flits.errors = 0;
  env.flits.enabled = 1'b1;
endtask

// Row-stationary layer folded over channel passes, with a residual, small enough for the 2x2 build
function automatic hn_tb_rs_case ecc_fold_case(string name);
  for (int attempt = 0; attempt < 8; attempt++) begin
    hn_tb_rs_choice choice;
    hn_tb_rs_case   layer_case;
    choice = new(MESH_DIM);
    choice.allow_folds = 1'b1;
    choice.require_folds = 1'b1;
    choice.fold_wanted = int'(FOLD_CHANNEL_PASSES);
    choice.kind_wanted = attempt < 4 ? int'(KIND_CONV3_STRIDE1) : -1;
    choice.max_rows = 8;
    choice.max_width = 8;
    choice.height_wanted = 6;
    choice.width_wanted = 6;
    choice.int4_wanted = 0;
    choice.next_channels = 32;
    choice.wide_channels = 16;
    choice.srandom(env.rng.next32());
    if (choice.randomize() != 1 || !choice.settled) continue;
    if (choice.channel_passes < 2) continue;
    layer_case = new(name);
    if (!layer_case.generate_layer(env.rng, choice)) continue;
    layer_case.residual_enable = 1'b1;
    // Store whole rows, so a bad word can sit in the middle of a burst
    layer_case.input_xfer_variant = 0;
    layer_case.output_xfer_variant = 1;
    return layer_case;
  end
  return null;
endfunction

// Random, fill and place a folded case, and build its load and compute descriptors
function automatic hn_tb_rs_case ecc_prepare_fold(string name, ref bit [7:0] load[],
                                                  ref bit [7:0] compute[]);
  hn_tb_rs_case layer_case;
  bit [7:0] full[];
  layer_case = ecc_fold_case(name);
  env.check(layer_case != null, $sformatf("%s: a layer folded over channel passes with a residual",
            name));
  if (layer_case == null) return null;
  layer_case.fill(env.rng);
  env.prepare_place(layer_case, 0, 1'b0);
  layer_case.write_memory(env.memory);
  ecc_split(layer_case, load, compute, full);
  env.check_mapping(layer_case, full);
  layer_case.dump($sformatf("%s/%s.txt", env.dump_dir, layer_case.name));
  env.dumps++;
  $display("%s: %s, %0d channel passes, %0d spill words a spilling cluster", name,
           layer_case.describe(), layer_case.channel_passes, layer_case.spill_words);
  return layer_case;
endfunction

// Fisher-Yates on the testbench's own generator
function automatic void ecc_shuffle(ref int values[$]);
  for (int i = values.size() - 1; i > 0; i--) begin
    int j;
    int swap;
    j = env.rng.range(0, i);
    swap = values[i];
    values[i] = values[j];
    values[j] = swap;
  end
endfunction

// Words of a region that the last counted run read, shuffled
function automatic void ecc_region_keys(hn_region_t region, ref int keys[$]);
  int banks;
  keys.delete();
  banks = 1 << int'(region.bank_log2);
  foreach (ecc_read_count[key]) begin
    int bank;
    int row;
    bank = key / GB_ROWS;
    row  = key % GB_ROWS;
    if (bank >= int'(region.first_bank) && bank < int'(region.first_bank) + banks &&
        row >= int'(region.base_row) && row < int'(region.base_row) + int'(region.row_count))
      keys.push_back(key);
  end
  ecc_shuffle(keys);
endfunction

// Flip bits of a word now, after checking that its check bits follow the model. Call it between
// a falling and a rising edge. A read accepted in the cycle before may reach the macro on either
// side of the flip, so such a word is left alone and the task returns 0.
task automatic ecc_flip_idle(string region, int key, bit [71:0] mask, output bit flipped);
  logic [71:0] stored;
  longint now;
  int bank;
  int row;
  bank = key / GB_ROWS;
  row = key % GB_ROWS;
  now = hn_tb_edge() - 1;
  flipped = 1'b0;
  if (ecc_last_access.exists(key) && ecc_last_access[key] >= now) return;
  flipped = 1'b1;
  stored = ecc_stored(bank, row);
  if ($isunknown(stored) || stored[71:64] !== hn_ecc_model_pkg::check_bits(stored[63:0])) begin
    ecc_encoder_errors++;
    if (ecc_encoder_errors <= 4)
      $display("ECC: bank %0d row %0d stored %h, check bits do not follow the model (%s)", bank,
               row, stored, region);
  end
  ecc_flip_mask(bank, row, mask);
  ecc_add_flip(region, bank, row, -1, stored[63:0], mask, now);
endtask

// Two distinct stored bits
function automatic bit [71:0] ecc_double_mask();
  bit [71:0] mask;
  int first;
  int second;
  first = env.rng.range(0, 71);
  do second = env.rng.range(0, 71); while (second == first);
  mask = '0;
  mask[first] = 1'b1;
  mask[second] = 1'b1;
  return mask;
endfunction

function automatic void ecc_watch(string region, int low, int high, int stride, bit store_mid);
  ecc_watch_region = region;
  ecc_watch_low = low;
  ecc_watch_high = high;
  ecc_watch_skip = stride;
  ecc_watch_stride = stride;
  ecc_watch_store_mid = store_mid;
  ecc_watch_on = 1'b1;
endfunction

// Test: a corrected single-bit error at each of the 72 stored bits
//
// Input, residual and parameter words are flipped while the block is idle between a load-only
// job and the compute job that reads them, so every flip follows the word's write and precedes
// its first read. Spill words are flipped four cycles after their spill write is accepted, and
// only when no read of the word has been accepted since, so the flip lands after the macro write
// and before the reload read. The first run without errors picks the words that are read.
task automatic test_ecc_single();
  hn_tb_rs_case layer_case;
  bit [7:0] load[];
  bit [7:0] compute[];
  int input_keys[$];
  int residual_keys[$];
  int param_keys[$];
  int positions[$];
  int input_share;
  int residual_share;
  int param_share;
  int spill_share;
  longint accesses;
  longint clean_accesses;
  int spill_writes;
  bit [71:0] covered;
  int unread;
  env.knobs.set_quiet();
  env.configure(8, 16);
  ecc_model_check("ecc single");
  ecc_clear_registers("ecc single: after reset");
  layer_case = ecc_prepare_fold("ecc_single_fold", load, compute);
  if (layer_case == null) return;

  // Clean run, counting the reads of every word
  ecc_complete(load, 1'b0, 1'b0, 100000, "ecc single: clean load");
  ecc_clear_tracking();
  ecc_monitor_on = 1'b1;
  accesses = hn_tb_globals::gb_accesses;
  ecc_compute(layer_case, compute, 1'b0, 1'b0, "ecc single: clean compute");
  clean_accesses = hn_tb_globals::gb_accesses - accesses;
  ecc_check_registers(32'h0, 0, "ecc single: clean compute");
  ecc_region_keys(layer_case.input_region, input_keys);
  ecc_region_keys(layer_case.residual_region, residual_keys);
  ecc_region_keys(layer_case.param_region, param_keys);
  $display("ecc single: clean compute made %0d bank accesses; words read: input %0d, residual %0d, parameter %0d",
           clean_accesses, input_keys.size(), residual_keys.size(), param_keys.size());

  // Deal the 72 positions out: 18 to the spill writes, up to 18 to residual and parameter words,
  // the rest to input words
  for (int k = 0; k < 72; k++) positions.push_back(k);
  ecc_shuffle(positions);
  spill_writes = 0;
  foreach (layer_case.placements[i]) begin
    if (layer_case.cluster_mask[i] && layer_case.placements[i].dest == PSUM_DEST_SPILL)
      spill_writes += layer_case.spill_words * (layer_case.channel_passes - 1);
  end
  spill_share = 18;
  residual_share = residual_keys.size() < 18 ? residual_keys.size() : 18;
  param_share = param_keys.size() < 18 ? param_keys.size() : 18;
  input_share = 72 - spill_share - residual_share - param_share;
  env.check(input_keys.size() >= input_share && spill_writes >= 2 * spill_share, $sformatf(
            "ecc single: %0d input words read and %0d spill writes hold their share",
            input_keys.size(), spill_writes));

  // Error run: reload, flip the resident words, then flip spill words as they are written
  layer_case.write_memory(env.memory);
  ecc_monitor_on = 1'b0;
  ecc_complete(load, 1'b0, 1'b0, 100000, "ecc single: load");
  ecc_clear_registers("ecc single: before the flips");
  ecc_clear_tracking();
  @(negedge clk);
  for (int i = 0; i < input_share + residual_share + param_share; i++) begin
    bit [71:0] mask;
    bit flipped;
    mask = '0;
    mask[positions.pop_front()] = 1'b1;
    if (i < input_share && i >= input_keys.size()) continue;
    if (i < input_share) ecc_flip_idle("input", input_keys[i], mask, flipped);
    else if (i < input_share + residual_share)
      ecc_flip_idle("residual", residual_keys[i-input_share], mask, flipped);
    else ecc_flip_idle("parameter", param_keys[i-input_share-residual_share], mask, flipped);
  end
  while (positions.size() > 0) begin
    bit [71:0] mask;
    mask = '0;
    mask[positions.pop_front()] = 1'b1;
    ecc_watch_masks.push_back(mask);
  end
  ecc_watch("spill", gb_port_spill(0), gb_port_spill(MESH_DIM - 1),
            spill_writes / (2 * spill_share), 1'b0);
  ecc_monitor_on = 1'b1;
  accesses = hn_tb_globals::gb_accesses;
  ecc_compute(layer_case, compute, 1'b1, 1'b0, "ecc single: compute with 72 flipped words");
  ecc_monitor_on = 1'b0;
  accesses = hn_tb_globals::gb_accesses - accesses;

  // Every position flipped once, each flipped word read and corrected
  covered = '0;
  unread = 0;
  foreach (ecc_flips[i]) begin
    covered |= ecc_flips[i].mask;
    if (ecc_flips[i].reads == 0) begin
      unread++;
      $display("ecc single: %s word bank %0d row %0d bit%s never read after its flip",
               ecc_flips[i].region, ecc_flips[i].bank, ecc_flips[i].row,
               ecc_mask_text(ecc_flips[i].mask));
    end
  end
  env.check(ecc_flips.size() == 72 && covered == '1, $sformatf(
            "ecc single: 72 words flipped, one at each stored bit (%0d flipped, %0d spill masks left)",
            ecc_flips.size(), ecc_watch_masks.size()));
  env.check(unread == 0, $sformatf("ecc single: every flipped word read (%0d unread)", unread));
  env.check(ecc_encoder_errors == 0, $sformatf(
            "ecc single: check bits of every flipped word follow the model (%0d errors)",
            ecc_encoder_errors));
  $display("ecc single: %0d corrected reads expected, first at edge %0d", ecc_expected_count(),
           ecc_flip_reads.size() > 0 ? ecc_flip_reads[0].edge_at : -1);
  ecc_check_registers(ecc_expected_capture(), ecc_expected_count(), "ecc single");
  env.check(accesses == clean_accesses, $sformatf(
            "ecc single: %0d bank accesses with errors, %0d without", accesses, clean_accesses));
  check_axil("ecc single");
endtask

// One double-bit case: load, flip, compute to the fault, then a clean job
task automatic ecc_double_case(hn_tb_rs_case layer_case, bit [7:0] load[], bit [7:0] compute[],
                               string kind, int keys[$]);
  string what;
  what = $sformatf("ecc double %s", kind);
  layer_case.write_memory(env.memory);
  ecc_monitor_on = 1'b0;
  ecc_complete(load, 1'b0, 1'b0, 100000, {what, ": load"});
  ecc_clear_registers(what);
  ecc_clear_tracking();
  env.flits.enabled = 1'b0;
  case (kind)
    "feeder", "residual": begin
      bit flipped;
      @(negedge clk);
      if (keys.size() > 0) ecc_flip_idle(kind, keys[0], ecc_double_mask(), flipped);
    end
    "reload": begin
      ecc_watch_masks.push_back(ecc_double_mask());
      ecc_watch("spill", gb_port_spill(0), gb_port_spill(MESH_DIM - 1),
                env.rng.range(0, layer_case.spill_words - 1), 1'b0);
    end
    default: begin
      ecc_store_xfer = hn_xfer_t'(hn_tb_legality::get(compute, DESC_OFF_XFER_STORE,
                                                      DESC_XFER_BYTES));
      ecc_watch_masks.push_back(ecc_double_mask());
      ecc_watch("output", gb_port_post_write(MESH_DIM, 0),
                gb_port_post_write(MESH_DIM, MESH_DIM - 1), env.rng.range(0, 3), 1'b1);
    end
  endcase
  ecc_monitor_on = 1'b1;
  ecc_fault(compute, what);
  ecc_monitor_on = 1'b0;
  if (kind == "store") ecc_check_store_strobes(what);
  env.check(ecc_encoder_errors == 0, $sformatf(
            "%s: check bits of the flipped word follow the model (%0d errors)", what,
            ecc_encoder_errors));
  sys_clean_job($sformatf("ecc_double_%s_clean", kind));
endtask

// No strobed byte from the bad store word to the end of its burst
task automatic ecc_check_store_strobes(string what);
  longint unsigned address;
  longint unsigned beat_address;
  int found;
  int strobed;
  int burst;
  bit [7:0] poison;
  if (ecc_flips.size() == 0) return;
  address = ecc_store_address(ecc_store_xfer, ecc_flips[0].index);
  beat_address = address & ~64'(15);
  found = -1;
  foreach (ecc_beats[i]) begin
    if (ecc_beats[i].address == beat_address && ecc_beats[i].edge_at > ecc_flips[0].flip_edge) begin
      found = i;
      break;
    end
  end
  env.check(found >= 0, $sformatf("%s: the beat of the bad word at %h was sent", what, address));
  if (found < 0) return;
  burst = ecc_beats[found].burst;
  strobed = 0;
  for (int b = int'(address % 16); b < 16; b++) if (ecc_beats[found].strobe[b]) strobed++;
  for (int i = found + 1; i < ecc_beats.size() && ecc_beats[i].burst == burst; i++)
    strobed += $countones(ecc_beats[i].strobe);
  poison = 8'h00;
  for (int b = 0; b < 8; b++) poison |= env.memory.read8(address + b) ^ 8'hEE;
  $display("%s: bad word at %h in burst %0d, %0d strobed bytes from it to the end of the burst",
           what, address, burst, strobed);
  env.check(strobed == 0 && poison == 0, $sformatf(
            "%s: no strobe from the bad word to the end of its burst, memory keeps its poison",
            what));
endtask

// Test: an uncorrectable word on a feeder, residual, reload and store read
task automatic test_ecc_double();
  hn_tb_rs_case layer_case;
  bit [7:0] load[];
  bit [7:0] compute[];
  int input_keys[$];
  int residual_keys[$];
  int none[$];
  env.knobs.set_quiet();
  env.configure(8, 16);
  ecc_model_check("ecc double");
  layer_case = ecc_prepare_fold("ecc_double_fold", load, compute);
  if (layer_case == null) return;

  // Clean run to find the words that are read
  ecc_complete(load, 1'b0, 1'b0, 100000, "ecc double: clean load");
  ecc_clear_tracking();
  ecc_monitor_on = 1'b1;
  ecc_compute(layer_case, compute, 1'b0, 1'b0, "ecc double: clean compute");
  ecc_monitor_on = 1'b0;
  ecc_region_keys(layer_case.input_region, input_keys);
  ecc_region_keys(layer_case.residual_region, residual_keys);

  ecc_double_case(layer_case, load, compute, "feeder", input_keys);
  ecc_double_case(layer_case, load, compute, "residual", residual_keys);
  ecc_double_case(layer_case, load, compute, "reload", none);
  ecc_double_case(layer_case, load, compute, "store", none);
  check_axil("ecc double");
endtask

// Assert reset for some cycles and return the edge at which it is released
task automatic ecc_reset(int cycles, output longint released);
  @(posedge clk);
  rst_n <= 1'b0;
  env.axil.idle();
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
  released = hn_tb_edge();
endtask

// Poll STATUS back to back until gb_clear falls. A read whose data left the block before
// released + GB_CLEAR_CYCLES must see the clear running, and one whose address was accepted after
// released + GB_CLEAR_CYCLES + ECC_CLEAR_SLACK must see it finished. The slack covers the two
// edges of the reset synchronizer, the register stages between the buffer and the STATUS read and
// a few cycles of margin.
task automatic ecc_measure_clear(longint released, string what, output longint fell);
  bit [31:0] status;
  bit [1:0] resp;
  longint asked;
  int wrong;
  bit seen_set;
  fell = -1;
  wrong = 0;
  seen_set = 1'b0;
  while (hn_tb_edge() < released + GB_CLEAR_CYCLES - 40) @(posedge clk);
  while (hn_tb_edge() < released + GB_CLEAR_CYCLES + 4 * ECC_CLEAR_SLACK) begin
    asked = hn_tb_edge();
    env.axil.read(REG_STATUS, status, resp);
    if (status[STATUS_GB_CLEAR_BIT]) begin
      seen_set = 1'b1;
      if (asked > released + GB_CLEAR_CYCLES + ECC_CLEAR_SLACK) wrong++;
    end else begin
      if (fell < 0) fell = asked;
      if (hn_tb_edge() < released + GB_CLEAR_CYCLES) wrong++;
    end
  end
  $display("%s: reset released at edge %0d, STATUS.gb_clear first read 0 at edge %0d (%0d cycles)",
           what, released, fell, fell - released);
  env.check(seen_set && fell >= 0 && wrong == 0, $sformatf(
            "%s: STATUS.gb_clear falls between %0d and %0d cycles after reset (%0d reads out of the bound)",
            what, GB_CLEAR_CYCLES, GB_CLEAR_CYCLES + ECC_CLEAR_SLACK, wrong));
endtask

// Register values in the first cycles after reset, while the clear runs
task automatic ecc_check_reset_values(string what);
  env.axil.expect_read(REG_STATUS, 32'h0000_070F, 32'h0000_0009, {what, ": STATUS"});
  env.axil.expect_read(REG_ECC_CTRL, 32'hFFFF_FFFF, 32'h1, {what, ": ECC_CTRL"});
  env.axil.expect_read(REG_ECC_CAPTURE, 32'hFFFF_FFFF, 32'h0, {what, ": ECC_CAPTURE"});
  env.axil.expect_read(REG_ECC_COUNT, 32'hFFFF_FFFF, 32'h0, {what, ": ECC_COUNT"});
  env.axil.expect_read(REG_ECC_INJECT, 32'hFFFF_FFFF, 32'h0, {what, ": ECC_INJECT"});
  env.axil.expect_read(REG_IRQ_STATUS, 32'hFFFF_FFFF, 32'h0, {what, ": IRQ_STATUS"});
  env.axil.expect_read(REG_POWER_STATUS, 32'h00FF_0000, 32'h00FF_0000,
                       {what, ": every bank awake"});
  check_axil(what);
endtask

// Watch every bank from the synchronized reset release to the end of the clear
function automatic void ecc_open_awake_watch(longint released);
  ecc_awake_violations = 0;
  ecc_awake_from = released + 4;
  ecc_awake_until = released + GB_CLEAR_CYCLES - 1;
  ecc_awake_watch = 1'b1;
endfunction

// Check and close the bank awake watch of one clear
function automatic void ecc_close_awake_watch(string what);
  ecc_awake_watch = 1'b0;
  env.check(ecc_awake_violations == 0, $sformatf(
            "%s: every bank awake through the clear (%0d cycles not, first at edge %0d)", what,
            ecc_awake_violations, ecc_awake_first_violation));
  ecc_awake_violations = 0;
endfunction

// Store every row of every bank to memory and compare it with zeros and the writes seen
task automatic ecc_store_buffer(string what);
  hn_desc_flags_t flags;
  hn_xfer_t xfer;
  bit [7:0] d[];
  bit [63:0] image[int];
  longint unsigned address;
  int errors;
  foreach (ecc_accesses[i]) begin
    if (ecc_accesses[i].write)
      image[ecc_key(ecc_accesses[i].bank, ecc_accesses[i].row)] = ecc_accesses[i].wdata;
  end
  address = (env.arena + 4095) & ~64'(4095);
  env.arena = address + GB_WORDS * 8 + 4096;
  env.memory.poison(address, GB_WORDS * 8, 8'hEE);
  env.knobs.add_window(address, address + GB_WORDS * 8);
  d = new[DESC_BYTES];
  foreach (d[i]) d[i] = 8'h00;
  flags = '0;
  flags.magic = DESC_MAGIC;
  flags.store = 1'b1;
  hn_tb_put(d, DESC_OFF_FLAGS, 1024'(flags), 4);
  xfer = '0;
  xfer.address = address;
  xfer.region.bank_log2 = 2'd3;
  xfer.region.row_count = 12'(GB_ROWS);
  xfer.run_bytes = 16'(4096);
  xfer.count1 = 16'(GB_WORDS * 8 / 4096);
  xfer.stride1 = 32'(4096);
  xfer.count2 = 1;
  xfer.count3 = 1;
  hn_tb_put(d, DESC_OFF_XFER_STORE, 1024'(xfer), DESC_XFER_BYTES);
  ecc_complete(d, 1'b0, 1'b0, 100000, what);
  errors = 0;
  for (int i = 0; i < GB_WORDS; i++) begin
    hn_gb_location_t location;
    bit [63:0] expected;
    bit [63:0] seen;
    location = region_locate(xfer.region, GB_INDEX_W'(i));
    expected = 64'h0;
    if (image.exists(ecc_key(int'(location.bank), int'(location.row))))
      expected = image[ecc_key(int'(location.bank), int'(location.row))];
    seen = env.memory.read64(address + 8 * i);
    if (seen !== expected) begin
      if (errors < 4)
        $display("%s: bank %0d row %0d stored out %h, expected %h", what, location.bank,
                 location.row, seen, expected);
      errors++;
    end
  end
  env.check(errors == 0, $sformatf(
            "%s: every row of every bank reads back zero or its last write (%0d words wrong, %0d written)",
            what, errors, image.size()));
  ecc_check_registers(32'h0, 0, what);
endtask

// Directed 1x1 case with every region on one bank, placed but not written
function automatic hn_tb_conv_case ecc_one_bank_case(string name, int bank);
  hn_tb_conv_case layer_case;
  layer_case = new(name);
  layer_case.set_directed(MESH_DIM);
  layer_case.fill(env.rng);
  env.prepare_place(layer_case, 0, 1'b0);
  layer_case.input_region.bank_log2 = 2'd0;
  layer_case.input_region.first_bank = GB_BANK_W'(bank);
  layer_case.input_region.base_row = '0;
  layer_case.input_region.row_count = 12'(layer_case.height * layer_case.width * layer_case.in_groups);
  layer_case.output_region = layer_case.input_region;
  layer_case.output_region.base_row = GB_ROW_W'(layer_case.input_region.row_count);
  layer_case.output_region.row_count = 12'(layer_case.height * layer_case.width * layer_case.out_groups);
  layer_case.param_region = layer_case.input_region;
  layer_case.param_region.base_row = GB_ROW_W'(int'(layer_case.output_region.base_row) +
                                                int'(layer_case.output_region.row_count));
  layer_case.param_region.row_count = 12'(16 * layer_case.out_groups);
  return layer_case;
endfunction

// Reset, then ring a one-bank job during the clear, which must wait for it
task automatic ecc_review_doorbell_during_clear();
  hn_tb_conv_case layer_case;
  longint released;
  longint doorbell_edge;
  bit [31:0] status;
  ecc_reset(10, released);
  ecc_open_awake_watch(released);
  ecc_clear_tracking();
  ecc_record_all = 1'b1;
  ecc_monitor_on = 1'b1;
  env.configure(8, 16);
  layer_case = ecc_one_bank_case("ecc_review_one_bank", env.rng.range(0, 7));
  env.prepare_finish(layer_case);
  layer_case.predict_flits(env.flits);
  $display("ecc review: %s on bank %0d only", layer_case.describe(),
           layer_case.input_region.first_bank);
  env.axil.read_ok(REG_STATUS, status);
  env.check(status[STATUS_GB_CLEAR_BIT], $sformatf(
            "E1: doorbell rung while the clear runs (STATUS %h, %0d cycles after reset)", status,
            hn_tb_edge() - released));
  env.mark_counters();
  env.doorbell();
  doorbell_edge = env.axil.write_accept_edge;
  env.axil.expect_read(REG_STATUS, 32'h0000_0006, 32'h0, "E1: doorbell during the clear accepted");
  env.axil.expect_read(REG_RING_TAIL, 32'hFFFF, 32'(env.ring_tail), "E1: RING_TAIL after the doorbell");
  while (hn_tb_edge() < released + GB_CLEAR_CYCLES + 2) @(posedge clk);
  ecc_close_awake_watch("E1");
  finish_resident(layer_case, "E1: one-bank job rung during the clear");
  $display("E1: doorbell at edge %0d, first buffer grant at edge %0d, reset released at %0d",
           doorbell_edge, ecc_first_grant, released);
  env.check(ecc_first_grant >= released + GB_CLEAR_CYCLES, $sformatf(
            "E1: no port request granted during the clear (first grant %0d cycles after reset)",
            ecc_first_grant - released));
  ecc_store_buffer("E1: whole buffer stored after the one-bank job");
  ecc_monitor_on = 1'b0;
  ecc_record_all = 1'b0;
  ecc_accesses.delete();
endtask

// Wait for the interrupt of a job that was rung already and check it completed bit-exact
task automatic finish_resident(hn_tb_conv_case layer_case, string what);
  hn_tb_record_expect_t expected[$];
  bit seen;
  env.wait_irq(100000, seen);
  env.check(seen, $sformatf("%s: interrupt", what));
  if (!seen) return;
  repeat (50) @(posedge clk);
  ecc_check_causes(1'b0, 1'b0, what);
  expected.push_back(env.completion(env.next_job, (env.ring_tail + 65535) % 65536, 1));
  env.next_job++;
  env.check_records(expected, what);
  env.clear_irq(32'h1 << IRQ_COMPLETION_BIT, what);
  env.check_output(layer_case);
  env.check_flits(what);
  env.check_bus(what);
  env.check_idle(what);
  env.check_counters(what);
endtask

// Flip single bits in input words of a resident 1x1 case and put the flipped bytes into its model
task automatic ecc_flip_inputs(hn_tb_conv_case layer_case, int count, bit change_model,
                               string what);
  int picked;
  int tries;
  picked = 0;
  tries = 0;
  @(negedge clk);
  while (picked < count && tries < 1000) begin
    int index;
    int stored_bit;
    int channel;
    int pixel;
    hn_gb_location_t location;
    bit [71:0] mask;
    bit flipped;
    tries++;
    index = env.rng.range(0, layer_case.height * layer_case.width * layer_case.in_groups - 1);
    stored_bit = env.rng.range(0, 63);
    channel = (index % layer_case.in_groups) * 8 + stored_bit / 8;
    pixel = index / layer_case.in_groups;
    if (channel >= layer_case.in_channels) continue;
    location = region_locate(layer_case.input_region, GB_INDEX_W'(index));
    if (ecc_flip_at.exists(ecc_key(int'(location.bank), int'(location.row)))) continue;
    mask = '0;
    mask[stored_bit] = 1'b1;
    ecc_flip_idle(what, ecc_key(int'(location.bank), int'(location.row)), mask, flipped);
    if (!flipped) continue;
    ecc_flips[$].index = index;
    if (change_model)
      layer_case.model.activation[pixel*layer_case.in_channels+channel] ^= 8'(1 << (stored_bit % 8));
    picked++;
  end
  if (change_model) begin
    layer_case.model.run();
    sys_refresh_input(layer_case);
  end
endtask

// Test cases of the ECC_CTRL enable, bank sleep, clear and count registers on one resident case
task automatic ecc_review_resident();
  hn_tb_conv_case layer_case;
  bit [7:0] load[];
  bit [7:0] compute[];
  bit [7:0] full[];
  bit [7:0] original[];
  bit [31:0] capture;
  bit [31:0] count;
  longint clear_edge;
  int bound_low;
  int bound_high;
  int first_after;
  bit reached;
  bit capture_ok;
  env.knobs.set_quiet();
  layer_case = sys_small_case("ecc_review_resident", 200);
  env.prepare_place(layer_case, 0, 1'b0);
  layer_case.write_memory(env.memory);
  ecc_split(layer_case, load, compute, full);
  env.check_mapping(layer_case, full);
  env.knobs.add_window(layer_case.output_address,
                       layer_case.output_address + layer_case.height * layer_case.output_pitch);
  layer_case.dump($sformatf("%s/%s.txt", env.dump_dir, layer_case.name));
  env.dumps++;
  $display("ecc review: %s", layer_case.describe());

  // Load, let every bank sleep, then compute from the resident words: no error
  ecc_complete(load, 1'b0, 1'b0, 100000, "sleep: load");
  env.wait_power_down(4000, "sleep: after the load", reached);
  repeat (100) @(posedge clk);
  ecc_compute(layer_case, compute, 1'b0, 1'b0, "sleep: compute after the banks slept");
  ecc_check_registers(32'h0, 0, "sleep: check bits intact through sleep");

  // Enable off: the check bits are still written and a flipped bit reaches the PEs unchanged
  env.axil.write_ok(REG_ECC_CTRL, 32'h0);
  env.axil.expect_read(REG_ECC_CTRL, 32'h1, 32'h0, "enable off: ECC_CTRL");
  layer_case.write_memory(env.memory);
  ecc_complete(load, 1'b0, 1'b0, 100000, "enable off: load");
  ecc_clear_tracking();
  for (int i = 0; i < layer_case.height * layer_case.width * layer_case.in_groups; i++) begin
    hn_gb_location_t location;
    logic [71:0] stored;
    location = region_locate(layer_case.input_region, GB_INDEX_W'(i));
    stored = ecc_stored(int'(location.bank), int'(location.row));
    if ($isunknown(stored) || stored[71:64] !== hn_ecc_model_pkg::check_bits(stored[63:0]))
      ecc_encoder_errors++;
  end
  env.check(ecc_encoder_errors == 0, $sformatf(
            "enable off: check bits of every input word written (%0d wrong)", ecc_encoder_errors));
  original = new[layer_case.model.activation.size()];
  foreach (original[i]) original[i] = layer_case.model.activation[i];
  ecc_flip_inputs(layer_case, 1, 1'b1, "enable off");
  ecc_monitor_on = 1'b1;
  ecc_compute(layer_case, compute, 1'b0, 1'b0, "enable off: flipped bit returned unchanged");
  ecc_check_registers(32'h0, 0, "enable off: nothing counted or captured");
  env.check(ecc_flips.size() == 1 && ecc_flips[0].reads > 0, "enable off: the flipped word was read");

  // Enable on again with 24 flipped words: corrected, and ECC_CLEAR in mid-job
  env.axil.write_ok(REG_ECC_CTRL, 32'h1);
  foreach (original[i]) layer_case.model.activation[i] = original[i];
  layer_case.model.run();
  sys_refresh_input(layer_case);
  ecc_flip_inputs(layer_case, 23, 1'b0, "enable on");
  foreach (ecc_flips[i]) begin
    ecc_flips[i].flip_edge = hn_tb_edge();
    ecc_flips[i].reads = 0;
    ecc_flips[i].first_read = -1;
  end
  ecc_flip_reads.delete();
  clear_edge = -1;
  layer_case.predict_flits(env.flits);
  env.mark_counters();
  fork
    ecc_complete(compute, 1'b1, 1'b0, 100000, "clear meet: compute with 24 corrected words");
    begin
      // Clear both registers once about half the flipped words have been read, never after the
      // interrupt, when the other branch owns the bus again
      while (!env.job_open) @(posedge clk);
      while (ecc_flip_reads.size() < 12 && env.job_open) @(posedge clk);
      if (env.job_open) begin
        env.axil.write_ok(REG_ECC_CLEAR, 32'h3);
        clear_edge = env.axil.write_accept_edge;
      end
    end
  join
  env.check(clear_edge >= 0, "clear meet: ECC_CLEAR written while the job read flipped words");
  env.check_output(layer_case);
  env.check_flits("clear meet");
  env.check_bus("clear meet");
  env.check_counters("clear meet");

  // The clear takes effect a few cycles around its write; bound both registers by the reads
  // granted from 10 cycles before to 2 cycles after the accepted write
  bound_low = 0;
  bound_high = 0;
  capture_ok = 1'b0;
  foreach (ecc_flip_reads[i]) begin
    if (ecc_flip_reads[i].edge_at >= clear_edge + 2) bound_low++;
    if (ecc_flip_reads[i].edge_at >= clear_edge - 10) bound_high++;
  end
  env.axil.read_ok(REG_ECC_CAPTURE, capture);
  env.axil.read_ok(REG_ECC_COUNT, count);
  first_after = -1;
  foreach (ecc_flip_reads[i]) begin
    if (ecc_flip_reads[i].edge_at < clear_edge - 10) continue;
    if (first_after >= 0 && ecc_flip_reads[i].edge_at > first_after) break;
    if (ecc_flip_reads[i].edge_at >= clear_edge + 2) first_after = int'(ecc_flip_reads[i].edge_at);
    if (capture[ECC_CAPTURE_VALID_BIT] && !capture[ECC_CAPTURE_UNCORRECTABLE_BIT] &&
        capture[ECC_CAPTURE_BANK_LSB+:GB_BANK_W] == GB_BANK_W'(ecc_flip_reads[i].bank) &&
        capture[ECC_CAPTURE_ROW_LSB+:GB_ROW_W] == GB_ROW_W'(ecc_flip_reads[i].key % GB_ROWS))
      capture_ok = 1'b1;
  end
  $display("clear meet: %0d corrected reads, clear accepted at edge %0d, ECC_COUNT %0d, bound %0d to %0d",
           ecc_flip_reads.size(), clear_edge, count, bound_low, bound_high);
  env.check(int'(count) >= bound_low && int'(count) <= bound_high, $sformatf(
            "clear meet: ECC_COUNT %0d counts only the reads after the clear (%0d to %0d)", count,
            bound_low, bound_high));
  env.check(capture_ok, $sformatf(
            "clear meet: ECC_CAPTURE %h holds the first error after the clear", capture));

  // ECC_CLEAR bits one at a time
  env.axil.write_ok(REG_ECC_CLEAR, 32'h1 << ECC_CLEAR_CAPTURE_BIT);
  ecc_check_registers(32'h0, int'(count), "ECC_CLEAR bit 0 clears the capture only");
  env.axil.write_ok(REG_ECC_CLEAR, 32'h1 << ECC_CLEAR_COUNT_BIT);
  ecc_check_registers(32'h0, 0, "ECC_CLEAR bit 1 clears the count");
  ecc_monitor_on = 1'b0;
endtask

// Arm an injection with a register write and expect it at the next port write to its bank
function automatic bit [31:0] ecc_inject_value(int bank, int first, int second, bit both);
  bit [31:0] value;
  value = '0;
  value[ECC_INJECT_ARM_BIT] = 1'b1;
  value[ECC_INJECT_BANK_LSB+:GB_BANK_W] = GB_BANK_W'(bank);
  value[ECC_INJECT_BIT0_LSB+:7] = 7'(first);
  value[ECC_INJECT_SECOND_BIT] = both;
  value[ECC_INJECT_BIT1_LSB+:7] = 7'(second);
  return value;
endfunction

function automatic bit [71:0] ecc_inject_mask_of(int first, int second, bit both);
  bit [71:0] mask;
  mask = '0;
  if (first < 72) mask[first] = ~mask[first];
  if (both && second < 72) mask[second] = ~mask[second];
  return mask;
endfunction

// Reset with the injection register written in the first cycle after it (during the clear)
task automatic ecc_reset_then_inject(bit [31:0] value, output longint released);
  bit aw_done;
  bit w_done;
  bit [1:0] resp;
  @(posedge clk);
  rst_n <= 1'b0;
  env.axil.idle();
  repeat (5) @(posedge clk);
  rst_n <= 1'b1;
  released = hn_tb_edge();
  axil.awvalid <= 1'b1;
  axil.awaddr <= REG_ECC_INJECT;
  axil.wvalid <= 1'b1;
  axil.wdata <= value;
  axil.wstrb <= 4'hF;
  aw_done = 1'b0;
  w_done  = 1'b0;
  while (!(aw_done && w_done)) begin
    bit aw_seen;
    bit w_seen;
    @(negedge clk);
    aw_seen = axil.awvalid && axil.awready;
    w_seen  = axil.wvalid && axil.wready;
    @(posedge clk);
    if (aw_seen) begin
      aw_done = 1'b1;
      axil.awvalid <= 1'b0;
    end
    if (w_seen) begin
      w_done = 1'b1;
      axil.wvalid <= 1'b0;
    end
  end
  axil.bready <= 1'b1;
  do begin
    @(negedge clk);
    resp = axil.bresp;
  end while (!axil.bvalid);
  @(posedge clk);
  axil.bready <= 1'b0;
  env.check(resp == 2'b00, $sformatf("E3: ECC_INJECT written in the first cycle after reset, resp %0d",
            resp));
endtask

// Injections through the register: armed during the clear, single, double, equal and out of range
task automatic ecc_review_inject();
  hn_tb_conv_case layer_case;
  bit [7:0] load[];
  bit [7:0] compute[];
  bit [7:0] full[];
  bit [31:0] value;
  longint released;
  int bank;
  int first;
  int second;
  int waited;
  int variants[3][2];

  // Place a case whose input starts in the injected bank
  layer_case = sys_small_case("ecc_review_inject", 200);
  layer_case.residual_enable = 1'b0;
  layer_case.model.residual_enable = 1'b0;
  layer_case.model.run();
  first = env.rng.range(0, 71);
  ecc_clear_tracking();
  env.prepare_place(layer_case, 0, 1'b0);
  layer_case.write_memory(env.memory);
  ecc_split(layer_case, load, compute, full);
  ecc_input_only(load);
  env.check_mapping(layer_case, full);
  begin
    hn_desc_flags_t flags;
    flags = hn_desc_flags_t'(hn_tb_legality::get(compute, DESC_OFF_FLAGS, 4));
    flags.load_param = 1'b1;
    hn_tb_put(compute, DESC_OFF_FLAGS, 1024'(flags), 4);
    for (int i = 0; i < DESC_XFER_BYTES; i++)
      compute[DESC_OFF_XFER_PARAM+i] = full[DESC_OFF_XFER_PARAM+i];
  end
  layer_case.dump($sformatf("%s/%s.txt", env.dump_dir, layer_case.name));
  env.dumps++;
  bank = int'(layer_case.input_region.first_bank);
  value = ecc_inject_value(bank, first, 0, 1'b0);
  $display("E3: %s, injection at bank %0d bit %0d", layer_case.describe(), bank, first);

  // Arm in the first cycle after reset
  ecc_reset_then_inject(value, released);
  env.axil.expect_read(REG_STATUS, 32'h8, 32'h8, "E3: injection armed while the clear runs");
  env.wait_gb_clear(4 * GB_CLEAR_CYCLES, "E3", waited);
  env.axil.expect_read(REG_ECC_INJECT, 32'hFFFF_FFFF, value, "E3: still armed after the clear");
  check_axil("E3: injection armed during the clear");
  env.configure(8, 16);
  env.knobs.add_window(layer_case.output_address,
                       layer_case.output_address + layer_case.height * layer_case.output_pitch);
  ecc_inject_bank = bank;
  ecc_inject_mask = ecc_inject_mask_of(first, 0, 1'b0);
  ecc_inject_on = 1'b1;
  ecc_monitor_on = 1'b1;
  ecc_complete(load, 1'b0, 1'b0, 100000, "E3: input load");
  env.axil.expect_read(REG_ECC_INJECT, 32'h1, 32'h0, "E3: injection disarmed by its write");
  ecc_compute(layer_case, compute, 1'b1, 1'b0, "E3: compute reads the injected word");
  env.check(ecc_flips.size() == 1 && ecc_flips[0].reads > 0 && ecc_encoder_errors == 0,
            $sformatf("E3: the injected word holds bit %0d flipped and is read (%0d flips, %0d check errors)",
                      first, ecc_flips.size(), ecc_encoder_errors));
  ecc_check_registers(ecc_expected_capture(), ecc_expected_count(), "E3");
  check_axil("E3");

  // Equal positions, a position above 71, and an injection disarmed again: nothing flips
  variants = '{'{5, 5}, '{100, 127}, '{-1, -1}};
  foreach (variants[v]) begin
    string what;
    what = $sformatf("injection %0d and %0d", variants[v][0], variants[v][1]);
    if (variants[v][0] < 0) begin
      what = "injection disarmed";
      env.axil.write_ok(REG_ECC_INJECT, ecc_inject_value(bank, 3, 0, 1'b0));
      env.axil.write_ok(REG_ECC_INJECT, 32'h0);
    end else begin
      env.axil.write_ok(REG_ECC_INJECT, ecc_inject_value(bank, variants[v][0], variants[v][1],
                                                         1'b1));
    end
    ecc_clear_tracking();
    ecc_inject_bank = bank;
    ecc_inject_mask = '0;
    ecc_inject_on = 1'b1;
    ecc_complete(load, 1'b0, 1'b0, 100000, {what, ": load"});
    env.axil.expect_read(REG_ECC_INJECT, 32'h1, 32'h0, {what, ": not armed after the load"});
    env.check(ecc_flips.size() == 1 && ecc_encoder_errors == 0, $sformatf(
              "%s: first write to bank %0d stored unchanged", what, bank));
  end
  ecc_clear_registers("injections that flip nothing");
  ecc_compute(layer_case, compute, 1'b0, 1'b0, "injections that flip nothing: compute");
  ecc_check_registers(32'h0, 0, "injections that flip nothing");

  // Double injection: the next feeder read of the word faults
  first = env.rng.range(0, 71);
  do second = env.rng.range(0, 71); while (second == first);
  env.axil.write_ok(REG_ECC_INJECT, ecc_inject_value(bank, first, second, 1'b1));
  ecc_clear_tracking();
  ecc_inject_bank = bank;
  ecc_inject_mask = ecc_inject_mask_of(first, second, 1'b1);
  ecc_inject_on = 1'b1;
  ecc_complete(load, 1'b0, 1'b0, 100000, "double injection: load");
  env.flits.enabled = 1'b0;
  ecc_fault(compute, "double injection");
  env.check(ecc_encoder_errors == 0, "double injection: the word holds both bits flipped");
  ecc_monitor_on = 1'b0;
  sys_clean_job("ecc_review_inject_clean");
endtask

// E2: a double-bit word read after post-processing released its layer, by a parameter prefetch
task automatic ecc_review_prefetch();
  hn_tb_conv_case first_case;
  hn_tb_conv_case second_case;
  hn_tb_conv_case cases[$];
  hn_tb_record_expect_t expected[$];
  int outputs;
  int written;
  int words;
  longint flip_edge;
  bit seen;
  int first_index;
  env.knobs.set_quiet();
  first_case = new("ecc_review_prefetch_a");
  first_case.set_directed(MESH_DIM);
  first_case.fill(env.rng);
  second_case = sys_small_case("ecc_review_prefetch_b", 150);
  env.prepare(first_case, 0, 1'b0);
  env.prepare(second_case, 1024, 1'b0);
  first_case.predict_flits(env.flits);
  second_case.predict_flits(env.flits);
  first_index = env.ring_tail - 2;
  outputs = first_case.height * first_case.width * first_case.out_groups;
  words = 16 * first_case.out_groups;
  $display("E2 prefetch: %s then %s", first_case.describe(), second_case.describe());
  ecc_clear_registers("E2 prefetch");
  ecc_clear_tracking();
  ecc_record_all = 1'b1;
  ecc_monitor_on = 1'b1;
  env.mark_counters();
  env.doorbell();

  // Once the first layer has written its last output word and been released, break every word of
  // its parameter region
  written = 0;
  flip_edge = -1;
  while (env.job_open && flip_edge < 0) begin
    @(posedge clk);
    written = 0;
    foreach (ecc_accesses[i]) begin
      if (ecc_accesses[i].write && ecc_accesses[i].port >= gb_port_post_write(MESH_DIM, 0) &&
          ecc_accesses[i].port <= gb_port_post_write(MESH_DIM, MESH_DIM - 1) &&
          region_contains(first_case.output_region, ecc_accesses[i].bank, ecc_accesses[i].row))
        written++;
    end
    ecc_accesses.delete();
    if (written > 0) outputs -= written;
    if (outputs <= 0) begin
      repeat (16) @(posedge clk);
      @(negedge clk);
      for (int i = 0; i < words; i++) begin
        hn_gb_location_t location;
        bit flipped;
        location = region_locate(first_case.param_region, GB_INDEX_W'(i));
        ecc_flip_idle("parameter", ecc_key(int'(location.bank), int'(location.row)),
                      ecc_double_mask(), flipped);
      end
      flip_edge = hn_tb_edge();
    end
  end
  ecc_record_all = 1'b0;
  env.wait_irq(100000, seen);
  env.check(seen, "E2 prefetch: interrupt");
  if (!seen) return;
  repeat (50) @(posedge clk);
  ecc_check_causes(1'b0, ecc_flip_reads.size() > 0, "E2 prefetch");
  expected.push_back(env.completion(env.next_job, first_index + 1, 2));
  env.next_job++;
  env.check_records(expected, "E2 prefetch");
  env.clear_irq(32'h1 << IRQ_COMPLETION_BIT, "E2 prefetch");
  env.check_output(first_case);
  env.check_output(second_case);
  env.check_flits("E2 prefetch");
  env.check_bus("E2 prefetch");
  env.check_idle("E2 prefetch");
  env.check_counters("E2 prefetch");
  $display("E2 prefetch: parameter words broken at edge %0d, %0d reads of them after that",
           flip_edge, ecc_flip_reads.size());
  env.check(flip_edge >= 0, "E2 prefetch: parameter words broken after the release");
  env.check(ecc_flip_reads.size() > 0,
            "E2 prefetch: a parameter read after the release met a broken word");
  ecc_check_registers(ecc_expected_capture(), 0, "E2 prefetch");
  ecc_monitor_on = 1'b0;
endtask

function automatic bit region_contains(hn_region_t region, int bank, int row);
  return bank >= int'(region.first_bank) && bank < int'(region.first_bank) +
      (1 << int'(region.bank_log2)) && row >= int'(region.base_row) &&
      row < int'(region.base_row) + int'(region.row_count);
endfunction

// E2: double-bit words read for store slots that an abort cancelled
task automatic ecc_review_store_cancel();
  hn_tb_conv_case layer_case;
  hn_tb_record_expect_t expected[$];
  int index;
  int stored_reads;
  int broken;
  longint abort_edge;
  bit read_before[int];
  bit seen;
  env.knobs.set_quiet();
  env.knobs.w_ready_percent = 4;
  layer_case = new("ecc_review_store_cancel");
  layer_case.set_directed(MESH_DIM);
  layer_case.fill(env.rng);
  env.flits.enabled = 1'b0;
  index = env.ring_tail;
  env.prepare(layer_case, 0, 1'b0);
  $display("E2 store: %s", layer_case.describe());
  ecc_clear_registers("E2 store");
  ecc_clear_tracking();
  ecc_record_all = 1'b1;
  ecc_monitor_on = 1'b1;
  env.mark_counters();
  env.doorbell();

  // Abort once the store has read some words, then break every word it has not read yet
  stored_reads = 0;
  while (env.job_open && stored_reads < 24) begin
    @(posedge clk);
    foreach (ecc_accesses[i]) begin
      if (!ecc_accesses[i].write && ecc_accesses[i].port >= GB_PORT_DMA_READ0 &&
          ecc_accesses[i].port <= GB_PORT_DMA_READ1) begin
        stored_reads++;
        read_before[ecc_key(ecc_accesses[i].bank, ecc_accesses[i].row)] = 1'b1;
      end
    end
    ecc_accesses.delete();
  end
  env.axil.write_ok(REG_ABORT, 32'h1);
  abort_edge = env.axil.write_response_edge;
  repeat (64) @(posedge clk);
  @(negedge clk);
  foreach (ecc_accesses[i]) begin
    if (!ecc_accesses[i].write && ecc_accesses[i].port >= GB_PORT_DMA_READ0 &&
        ecc_accesses[i].port <= GB_PORT_DMA_READ1)
      read_before[ecc_key(ecc_accesses[i].bank, ecc_accesses[i].row)] = 1'b1;
  end
  ecc_record_all = 1'b0;
  ecc_accesses.delete();
  broken = 0;
  for (int i = 0; i < layer_case.height * layer_case.width * layer_case.out_groups; i++) begin
    hn_gb_location_t location;
    int key;
    bit flipped;
    location = region_locate(layer_case.output_region, GB_INDEX_W'(i));
    key = ecc_key(int'(location.bank), int'(location.row));
    if (read_before.exists(key)) continue;
    ecc_flip_idle("output", key, ecc_double_mask(), flipped);
    if (flipped) broken++;
  end
  $display("E2 store: abort accepted at edge %0d after %0d store reads, %0d unread words broken",
           abort_edge, stored_reads, broken);
  env.wait_irq(100000, seen);
  repeat (100) @(posedge clk);
  ecc_check_causes(1'b0, ecc_flip_reads.size() > 0, "E2 store");
  expected.push_back(env.fault_exact(env.next_job, index, FAULT_ABORT, 0, 0));
  env.next_job++;
  sys_finish(expected, 100000, "E2 store");
  sys_close_unpredicted("E2 store");
  env.knobs.set_quiet();
  $display("E2 store: %0d reads of broken words after the abort", ecc_flip_reads.size());
  env.check(ecc_flip_reads.size() == 0,
            "E2 store: a cancelled store slot reads no buffer word after the cancel");
  ecc_check_registers(ecc_expected_capture(), 0, "E2 store");
  ecc_monitor_on = 1'b0;
  sys_clean_job("ecc_review_store_cancel_clean");
endtask

// Test: the design-review cases of the buffer ECC, the clear after reset and the registers
task automatic test_ecc_review();
  longint released;
  longint second_release;
  longint fell;
  bit reached;
  env.knobs.set_quiet();
  env.configure(8, 16);
  ecc_model_check("ecc review");

  // Clear after reset: STATUS.gb_clear, reset values, every bank awake
  ecc_reset(10, released);
  ecc_open_awake_watch(released);
  ecc_check_reset_values("clear after reset");
  ecc_measure_clear(released, "clear after reset", fell);
  ecc_close_awake_watch("clear after reset");
  env.wait_power_down(200, "clear after reset: banks sleep once the clear has finished", reached);

  // Reset in the middle of the clear starts it again from row 0
  ecc_reset(10, released);
  while (hn_tb_edge() < released + GB_CLEAR_CYCLES / 2) @(posedge clk);
  ecc_reset(3, second_release);
  ecc_open_awake_watch(second_release);
  env.axil.expect_read(REG_STATUS, 32'h8, 32'h8, "reset in mid-clear: the clear runs again");
  ecc_measure_clear(second_release, "reset in mid-clear", fell);
  ecc_close_awake_watch("reset in mid-clear");
  check_axil("reset in mid-clear");

  // E1 and a doorbell during the clear
  ecc_review_doorbell_during_clear();

  // Bank sleep, ECC_CTRL.enable, ECC_CLEAR and its meet with errors
  ecc_review_resident();

  // E2 on a store cancelled by an abort; the prefetch case runs as a test of its own
  ecc_review_store_cancel();

  // E3 and the injection register
  ecc_review_inject();
  check_axil("ecc review");
endtask

`undef HN_TB_ECC_READ
`undef HN_TB_ECC_FLIP
`undef HN_TB_ECC_MACRO

`endif

// Test: E2 on a parameter prefetch that post-processing cancels when it releases its layer
task automatic test_ecc_prefetch();
  env.knobs.set_quiet();
  env.configure(8, 16);
  ecc_model_check("ecc prefetch");
  ecc_review_prefetch();
  check_axil("ecc prefetch");
endtask
