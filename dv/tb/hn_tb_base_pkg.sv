// Testbench base classes

package hn_tb_base_pkg;
  import hn_pkg::*;

  // Clock edge of the current time step; at a falling edge, the rising edge that follows
  function automatic longint hn_tb_edge();
    return longint'(($time + 2) / 2);
  endfunction

  // Deterministic random numbers, independent of the simulator
  class hn_tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1234_5678_9ABC_DEF1;
      void'(next64());
    endfunction

    function longint unsigned next64();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned next32();
      longint unsigned value;
      value = next64();
      return value[63:32];
    endfunction

    // Uniform in [low, high]
    function int range(int low, int high);
      longint unsigned span;
      if (high <= low) return low;
      span = longint'(high) - longint'(low) + 1;
      return int'(longint'(low) + longint'(next64() % span));
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  // Sparse byte memory
  class hn_tb_memory;
    bit [7:0] bytes[longint unsigned];

    function bit [7:0] read8(longint unsigned address);
      if (bytes.exists(address)) return bytes[address];
      return 8'h00;
    endfunction

    function void write8(longint unsigned address, bit [7:0] value);
      bytes[address] = value;
    endfunction

    function bit [63:0] read64(longint unsigned address);
      bit [63:0] value;
      for (int i = 0; i < 8; i++) value[8*i+:8] = read8(address + i);
      return value;
    endfunction

    function void write64(longint unsigned address, bit [63:0] value);
      for (int i = 0; i < 8; i++) write8(address + i, value[8*i+:8]);
    endfunction

    function bit [31:0] read32(longint unsigned address);
      bit [31:0] value;
      for (int i = 0; i < 4; i++) value[8*i+:8] = read8(address + i);
      return value;
    endfunction

    function void write32(longint unsigned address, bit [31:0] value);
      for (int i = 0; i < 4; i++) write8(address + i, value[8*i+:8]);
    endfunction

    function void write_array(longint unsigned address, ref bit [7:0] data[]);
      foreach (data[i]) write8(address + i, data[i]);
    endfunction

    // Fill a range with a pattern so that stray writes and stale data show up
    function void poison(longint unsigned address, int count, bit [7:0] value);
      for (int i = 0; i < count; i++) write8(address + i, value);
    endfunction
  endclass

  // Error to inject on a chosen burst
  class hn_tb_error_rule;
    bit is_write;
    longint unsigned address_low;
    longint unsigned address_high;
    int skip;
    bit [1:0] resp;
    bit random_data;
    int remaining;
    longint unsigned hit_address[$];
  endclass

  // One handshake on the AXI4 manager port
  class hn_tb_bus_event;
    longint cycle;
    longint unsigned address;
    int len;
    int id;
    bit [1:0] resp;

    function new(longint when, longint unsigned burst_address, int burst_len, int burst_id,
                 bit [1:0] burst_resp);
      cycle = when;
      address = burst_address;
      len = burst_len;
      id = burst_id;
      resp = burst_resp;
    endfunction

    function bit overlaps(longint unsigned low, longint unsigned high);
      longint unsigned first;
      longint unsigned last;
      first = address & ~64'(15);
      last  = first + 16 * (len + 1);
      return first < high && low < last;
    endfunction
  endclass

  // Memory model settings and statistics
  class hn_tb_axi_knobs;
    int read_latency_min = 1;
    int read_latency_max = 20;
    int write_latency_min = 0;
    int write_latency_max = 10;
    int ar_ready_percent = 100;
    int aw_ready_percent = 100;
    int w_ready_percent = 100;
    int r_valid_percent = 100;
    int b_valid_percent = 100;
    bit interleave = 1;
    hn_tb_error_rule rules[$];

    // Take write data ahead of its address, as AXI4 lets a subordinate do, holding up to
    // early_write_depth beats and pairing them with addresses in order
    bit w_before_aw;
    int early_write_depth = 64;

    // Statistics
    longint read_bursts;
    longint write_bursts;
    longint read_beats;
    longint write_beats;
    int max_reads_outstanding;
    int max_writes_outstanding;
    int interleave_events;
    int protocol_errors;
    int stray_writes;
    longint early_write_beats;
    longint random_read_beats;

    // Bus event logs, kept while log_enable is set
    bit log_enable;
    hn_tb_bus_event read_log[$];
    hn_tb_bus_event write_log[$];
    hn_tb_bus_event response_log[$];
    hn_tb_bus_event read_done_log[$];
    hn_tb_bus_event read_first_log[$];

    // Hold every channel until this cycle, to model a memory stall
    longint hold_until;

    // Fixed read latency when nonzero, in cycles from the address to the first beat
    int fixed_read_latency;

    // Slow memory ranges: a read burst that overlaps one waits that many cycles for its first
    // beat, and a write burst that overlaps one waits that many cycles for its response
    bit slow_write[$];
    longint unsigned slow_low[$];
    longint unsigned slow_high[$];
    int slow_latency[$];

    // An error burst waits until this many reads are outstanding, or for error_wait_limit cycles
    int error_min_outstanding;
    int error_wait_limit = 4000;
    int error_outstanding_seen[$];

    // An error burst waits until a write burst lands in this range, when armed
    bit error_release_armed;
    bit error_released;
    longint unsigned error_release_low;
    longint unsigned error_release_high;
    longint error_return_cycle[$];

    // Ordered reads: the n-th read burst at an address waits until the n-th burst at its
    // predecessor address has returned its last beat, or for order_wait_limit cycles
    longint unsigned order_address[$];
    longint unsigned order_after[$];
    int order_issued[longint unsigned];
    int order_done[longint unsigned];
    int order_wait_limit = 2000;
    int order_timeouts;

    // Windows that the design may write, checked beat by beat
    longint unsigned window_low[$];
    longint unsigned window_high[$];
    bit check_windows;

    // Plusargs override the settings of a test
    function void apply_plusargs();
      int value;
      if ($test$plusargs("axi_no_interleave")) interleave = 1'b0;
      if ($value$plusargs("axi_latency=%d", value)) read_latency_max = value;
    endfunction

    function void set_quiet();
      read_latency_min  = 1;
      read_latency_max  = 4;
      write_latency_min = 0;
      write_latency_max = 2;
      w_before_aw       = 1'b0;
      ar_ready_percent  = 100;
      aw_ready_percent  = 100;
      w_ready_percent   = 100;
      r_valid_percent   = 100;
      b_valid_percent   = 100;
      apply_plusargs();
    endfunction

    function void set_stress(int latency_max);
      read_latency_min = 1;
      read_latency_max = latency_max;
      write_latency_min = 0;
      write_latency_max = latency_max / 2 + 1;
      w_before_aw = 1'b0;
      ar_ready_percent = 60;
      aw_ready_percent = 60;
      w_ready_percent = 70;
      r_valid_percent = 70;
      b_valid_percent = 60;
      interleave = 1;
      apply_plusargs();
    endfunction

    // Clock edges of the logged events of one kind (0 reads, 1 writes, 2 write responses,
    // 3 last read beats, 4 first read beats)
    // that overlap a memory range, in log order
    function void event_edges(int which, longint unsigned low, longint unsigned high,
                              ref longint edges[$]);
      edges.delete();
      if (which == 0) begin
        foreach (read_log[i])
        if (read_log[i].overlaps(low, high)) edges.push_back(read_log[i].cycle);
      end else if (which == 1) begin
        foreach (write_log[i])
        if (write_log[i].overlaps(low, high)) edges.push_back(write_log[i].cycle);
      end else if (which == 2) begin
        foreach (response_log[i])
        if (response_log[i].overlaps(low, high)) edges.push_back(response_log[i].cycle);
      end else if (which == 3) begin
        foreach (read_done_log[i])
        if (read_done_log[i].overlaps(low, high)) edges.push_back(read_done_log[i].cycle);
      end else begin
        foreach (read_first_log[i])
        if (read_first_log[i].overlaps(low, high)) edges.push_back(read_first_log[i].cycle);
      end
    endfunction

    function longint first_edge(int which, longint unsigned low, longint unsigned high);
      longint edges[$];
      event_edges(which, low, high, edges);
      if (edges.size() == 0) return -1;
      edges.sort();
      return edges[0];
    endfunction

    function longint last_edge(int which, longint unsigned low, longint unsigned high);
      longint edges[$];
      event_edges(which, low, high, edges);
      if (edges.size() == 0) return -1;
      edges.sort();
      return edges[$];
    endfunction

    function int event_count(int which, longint unsigned low, longint unsigned high);
      longint edges[$];
      event_edges(which, low, high, edges);
      return edges.size();
    endfunction

    function void clear_logs();
      read_log.delete();
      write_log.delete();
      response_log.delete();
      read_done_log.delete();
      read_first_log.delete();
    endfunction

    function void clear_errors();
      rules.delete();
      error_min_outstanding = 0;
      error_outstanding_seen.delete();
      error_release_armed = 1'b0;
      error_released = 1'b0;
      error_return_cycle.delete();
    endfunction

    function void add_slow(bit is_write, longint unsigned low, longint unsigned high, int latency);
      slow_write.push_back(is_write);
      slow_low.push_back(low);
      slow_high.push_back(high);
      slow_latency.push_back(latency);
    endfunction

    function void clear_slow();
      slow_write.delete();
      slow_low.delete();
      slow_high.delete();
      slow_latency.delete();
    endfunction

    // Longest latency of the slow ranges that a burst overlaps, or 0
    function int slow_cycles(bit is_write, longint unsigned address, int len);
      longint unsigned first;
      longint unsigned last;
      int cycles;
      first  = address & ~64'(15);
      last   = first + 16 * (len + 1);
      cycles = 0;
      foreach (slow_low[i]) begin
        if (slow_write[i] == is_write && first < slow_high[i] && slow_low[i] < last &&
            slow_latency[i] > cycles)
          cycles = slow_latency[i];
      end
      return cycles;
    endfunction

    function void add_order(longint unsigned address, longint unsigned after);
      order_address.push_back(address);
      order_after.push_back(after);
    endfunction

    function void clear_order();
      order_address.delete();
      order_after.delete();
      order_issued.delete();
      order_done.delete();
      order_timeouts = 0;
    endfunction

    // Predecessor of an ordered address, and the count of its bursts that must have returned
    function bit order_rule(longint unsigned address, output longint unsigned after,
                            output int count);
      foreach (order_address[i]) begin
        if (order_address[i] == address) begin
          after = order_after[i];
          if (!order_issued.exists(address)) order_issued[address] = 0;
          order_issued[address]++;
          count = order_issued[address];
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function bit order_met(longint unsigned after, int count);
      return order_done.exists(after) && order_done[after] >= count;
    endfunction

    function void order_returned(longint unsigned address);
      if (order_address.size() == 0) return;
      if (!order_done.exists(address)) order_done[address] = 0;
      order_done[address]++;
    endfunction

    function void add_window(longint unsigned low, longint unsigned high);
      window_low.push_back(low);
      window_high.push_back(high);
    endfunction

    function bit in_window(longint unsigned address);
      foreach (window_low[i]) begin
        if (address >= window_low[i] && address < window_high[i]) return 1'b1;
      end
      return 1'b0;
    endfunction

    function hn_tb_error_rule add_rule(bit is_write, longint unsigned low, longint unsigned high,
                                       int skip, bit [1:0] resp);
      hn_tb_error_rule rule;
      rule = new();
      rule.is_write = is_write;
      rule.address_low = low;
      rule.address_high = high;
      rule.skip = skip;
      rule.resp = resp;
      rule.remaining = 1;
      rules.push_back(rule);
      return rule;
    endfunction

    // Consume the rule that matches a new burst, or return null
    function hn_tb_error_rule burst_rule(bit is_write, longint unsigned address);
      foreach (rules[i]) begin
        if (rules[i].is_write == is_write && rules[i].remaining > 0 &&
            address >= rules[i].address_low && address < rules[i].address_high) begin
          if (rules[i].skip > 0) begin
            rules[i].skip--;
          end else begin
            rules[i].remaining--;
            rules[i].hit_address.push_back(address);
            return rules[i];
          end
        end
      end
      return null;
    endfunction

    // Return the response for a new burst and consume a matching rule
    function bit [1:0] burst_resp(bit is_write, longint unsigned address);
      hn_tb_error_rule rule;
      rule = burst_rule(is_write, address);
      return rule == null ? 2'b00 : rule.resp;
    endfunction
  endclass

  // Write order across descriptors. For every descriptor with a record, no store, semaphore write
  // or record of a younger descriptor may raise its write address before the record's write
  // response. Tests name each descriptor's write ranges in descriptor order; a write to the
  // completion queue is the next expected record.
  class hn_tb_write_order;
    bit enabled;
    longint unsigned queue_low;
    longint unsigned queue_high;
    bit has_record[$];
    bit record_answered[$];
    int record_owner[$];
    int records_seen;
    longint unsigned range_low[$];
    longint unsigned range_high[$];
    int range_owner[$];
    string range_kind[$];
    int id_owner[int];
    bit id_record[int];

    // Results
    longint writes_checked;
    int violations;
    int reported;
    string first_violation;

    // Watch a new run of descriptors whose records go to [low, high)
    function void start(longint unsigned low, longint unsigned high);
      has_record.delete();
      record_answered.delete();
      record_owner.delete();
      range_low.delete();
      range_high.delete();
      range_owner.delete();
      range_kind.delete();
      id_owner.delete();
      id_record.delete();
      queue_low = low;
      queue_high = high;
      records_seen = 0;
      writes_checked = 0;
      violations = 0;
      reported = 0;
      first_violation = "";
      enabled = 1'b1;
    endfunction

    function void stop();
      enabled = 1'b0;
    endfunction

    // Append the next descriptor; a job's last descriptor always has a record
    function int add_descriptor(bit record);
      int index;
      index = has_record.size();
      has_record.push_back(record);
      record_answered.push_back(1'b0);
      if (record) record_owner.push_back(index);
      return index;
    endfunction

    function void add_write(int owner, string kind, longint unsigned low, longint unsigned high);
      range_low.push_back(low);
      range_high.push_back(high);
      range_owner.push_back(owner);
      range_kind.push_back(kind);
    endfunction

    // Oldest descriptor with a record that is still unanswered, or -1
    function int oldest_waiting();
      foreach (has_record[i]) if (has_record[i] && !record_answered[i]) return i;
      return -1;
    endfunction

    // A write address raised for the first time; the burst covers whole beats, so a semaphore
    // write is found by the beat that holds its word
    function void write_address(int id, longint unsigned address, int len, longint now);
      longint unsigned first;
      longint unsigned last;
      int owner;
      int waiting;
      bit is_record;
      string kind;
      if (!enabled) return;
      first = address & ~64'(15);
      last = first + 16 * (len + 1);
      owner = -1;
      is_record = 1'b0;
      if (first < queue_high && queue_low < last) begin
        is_record = 1'b1;
        kind = $sformatf("record %0d", records_seen);
        if (records_seen < record_owner.size()) owner = record_owner[records_seen];
        else report($sformatf("record %0d at %h with no descriptor left to own it, cycle %0d",
                              records_seen, address, now));
        records_seen++;
      end else begin
        foreach (range_low[i]) begin
          if (first < range_high[i] && range_low[i] < last) begin
            owner = range_owner[i];
            kind  = range_kind[i];
            break;
          end
        end
      end
      if (owner < 0) return;
      writes_checked++;
      id_owner[id]  = owner;
      id_record[id] = is_record;
      waiting = oldest_waiting();
      if (waiting >= 0 && waiting < owner) begin
        report($sformatf(
               "descriptor %0d %s write at %h raised at cycle %0d before the record of descriptor %0d was answered",
               owner, kind, address, now, waiting));
      end
    endfunction

    function void write_response(int id);
      if (!enabled || !id_owner.exists(id)) return;
      if (id_record[id]) record_answered[id_owner[id]] = 1'b1;
      id_owner.delete(id);
      id_record.delete(id);
    endfunction

    function void report(string text);
      violations++;
      if (first_violation == "") first_violation = text;
      if (reported < 8) $display("WRITE ORDER ERROR: %s", text);
      reported++;
    endfunction

    // Records named by the descriptors and not yet answered
    function int records_unanswered();
      int count;
      count = 0;
      foreach (has_record[i]) if (has_record[i] && !record_answered[i]) count++;
      return count;
    endfunction
  endclass

  // Expected flit at one PE
  typedef struct {
    bit [63:0] data;
    hn_tag_t   tag;
    int        layer;
  } hn_tb_flit_expect_t;

  // Per-PE flit scoreboard fed by the bound PE monitors
  class hn_tb_flit_board;
    int mesh_dim = 4;
    bit enabled = 1'b1;
    hn_tb_flit_expect_t act_queue[int][$];
    hn_tb_flit_expect_t weight_queue[int][$];
    longint act_takes[int];
    longint weight_takes[int];
    longint mac_lanes_total;
    int errors;
    int reported;

    // Layer label of the flits predicted next, and the take edges of each label at each PE,
    // kept while log_takes is set
    int layer;
    bit log_takes;
    longint first_take[longint];
    longint last_take[longint];
    longint weight_take_edges[longint][$];

    function int pe_key(int cluster, int pe);
      return cluster * PES_PER_CLUSTER + pe;
    endfunction

    function void expect_act(int cluster, int pe, bit [63:0] data, hn_tag_t tag);
      hn_tb_flit_expect_t item;
      item.data  = data;
      item.tag   = tag;
      item.layer = layer;
      act_queue[pe_key(cluster, pe)].push_back(item);
    endfunction

    function void expect_weight(int cluster, int pe, bit [63:0] data, hn_tag_t tag);
      hn_tb_flit_expect_t item;
      item.data  = data;
      item.tag   = tag;
      item.layer = layer;
      weight_queue[pe_key(cluster, pe)].push_back(item);
    endfunction

    function void report(string text);
      errors++;
      if (reported < 20) $display("FLIT ERROR: %s", text);
      reported++;
    endfunction

    // Compare a take against the next expected flit; layer parity is not predicted
    function void take(bit is_weight, int cluster, int pe, hn_flit_t flit);
      int key;
      hn_tb_flit_expect_t item;
      hn_tag_t seen;
      string kind;
      key  = pe_key(cluster, pe);
      kind = is_weight ? "weight" : "act";
      if (is_weight) weight_takes[key] = (weight_takes.exists(key) ? weight_takes[key] : 0) + 1;
      else act_takes[key] = (act_takes.exists(key) ? act_takes[key] : 0) + 1;
      if (!enabled) return;
      if (is_weight ? (!weight_queue.exists(
              key
          ) || weight_queue[key].size() == 0) : (!act_queue.exists(
              key
          ) || act_queue[key].size() == 0)) begin
        report($sformatf(
               "cluster %0d pe %0d took an unexpected %s flit %h tag %h",
               cluster,
               pe,
               kind,
               flit.data,
               flit.tag
               ));
        return;
      end
      item = is_weight ? weight_queue[key].pop_front() : act_queue[key].pop_front();
      if (log_takes) log_take(is_weight, key, item.layer);
      seen = flit.tag;
      seen.layer_parity = 1'b0;
      if (flit.data !== item.data || seen !== item.tag) begin
        report($sformatf(
               "cluster %0d pe %0d %s flit: expected %h tag %h, seen %h tag %h",
               cluster,
               pe,
               kind,
               item.data,
               item.tag,
               flit.data,
               seen
               ));
      end
    endfunction

    function longint take_key(bit is_weight, int key, int label);
      return (longint'(label) * 2 + longint'(is_weight)) * 4096 + longint'(key);
    endfunction

    function void log_take(bit is_weight, int key, int label);
      longint index;
      longint now;
      index = take_key(is_weight, key, label);
      now   = hn_tb_edge();
      if (!first_take.exists(index)) first_take[index] = now;
      last_take[index] = now;
      if (is_weight) weight_take_edges[index].push_back(now);
    endfunction

    // Edge of the first or last flit of a layer label taken at a PE, or -1
    function longint take_edge(bit is_weight, int key, int label, bit last);
      longint index;
      index = take_key(is_weight, key, label);
      if (last) return last_take.exists(index) ? last_take[index] : -1;
      return first_take.exists(index) ? first_take[index] : -1;
    endfunction

    // Weight flits of layer label following that a PE took before its last activation flit of
    // layer label current, when it cannot yet have switched; pes counts the PEs with at least one
    function int early_weights(int current, int following, output int pes);
      int total;
      total = 0;
      pes   = 0;
      for (int key = 0; key < MAX_CLUSTERS * PES_PER_CLUSTER; key++) begin
        longint boundary;
        longint index;
        longint edges[$];
        int count;
        boundary = take_edge(1'b0, key, current, 1'b1);
        index = take_key(1'b1, key, following);
        if (boundary < 0 || !weight_take_edges.exists(index)) continue;
        edges = weight_take_edges[index];
        count = 0;
        foreach (edges[i]) if (edges[i] < boundary) count++;
        total += count;
        if (count > 0) pes++;
      end
      return total;
    endfunction

    function void clear_takes();
      first_take.delete();
      last_take.delete();
      weight_take_edges.delete();
    endfunction

    // Count flits still expected; each one is lost
    function int pending();
      int count;
      count = 0;
      foreach (act_queue[key]) count += act_queue[key].size();
      foreach (weight_queue[key]) count += weight_queue[key].size();
      return count;
    endfunction

    // Print one line per cluster and port with every PE that still waits for flits
    function void report_pending();
      for (int cluster = 0; cluster < MAX_CLUSTERS; cluster++) begin
        for (int is_weight = 0; is_weight < 2; is_weight++) begin
          string pes;
          int total;
          int first;
          total = 0;
          first = -1;
          pes   = "";
          for (int pe = 0; pe < PES_PER_CLUSTER; pe++) begin
            int key;
            int count;
            key = pe_key(cluster, pe);
            if (is_weight == 1) count = weight_queue.exists(key) ? weight_queue[key].size() : 0;
            else count = act_queue.exists(key) ? act_queue[key].size() : 0;
            if (count == 0) continue;
            if (first < 0) first = key;
            total += count;
            pes = {pes, $sformatf(" %0d:%0d", pe, count)};
          end
          if (total == 0) continue;
          $display(
              "FLIT ERROR: cluster %0d %s port never took %0d flits, pe:count%s (next %h tag %h)",
              cluster, is_weight == 1 ? "weight" : "act", total, pes,
              is_weight == 1 ? weight_queue[first][0].data : act_queue[first][0].data,
              is_weight == 1 ? weight_queue[first][0].tag : act_queue[first][0].tag);
        end
      end
    endfunction

    function void clear();
      act_queue.delete();
      weight_queue.delete();
    endfunction
  endclass

  // Handshake counts at one unit boundary
  class hn_tb_probe_counts;
    string name;
    string label;
    longint transfers[];
    longint stalls[];
    longint last_transfer;

    function new(string path, string probe_label, int width);
      name = path;
      label = probe_label;
      transfers = new[width];
      stalls = new[width];
    endfunction

    function string summary();
      string text;
      text = $sformatf("%s transfers", name);
      foreach (transfers[i]) text = {text, $sformatf(" %0d", transfers[i])};
      text = {text, ", stalled cycles"};
      foreach (stalls[i]) text = {text, $sformatf(" %0d", stalls[i])};
      return {text, $sformatf(", last transfer at cycle %0d", last_transfer)};
    endfunction
  endclass

  // Handles shared by the testbench modules and classes
  class hn_tb_globals;
    static hn_tb_memory memory;
    static hn_tb_axi_knobs knobs;
    static hn_tb_flit_board flits;
    static hn_tb_write_order write_order;
    static longint cycle;
    static hn_tb_probe_counts probes[$];

    // Lanes at the PE monitors
    static longint lane_edge = -1;
    static longint lane_cycles;
    static longint first_lane_edge = -1;

    // Steps of a timed wake, each at its first edge after arming or at its latest when asked
    static bit steps_armed;
    static longint step_edge[string];

    static function void arm_steps();
      step_edge.delete();
      steps_armed = 1'b1;
    endfunction

    static function void note_step(string name, longint now, bit latest);
      if (!steps_armed) return;
      if (latest || !step_edge.exists(name)) step_edge[name] = now;
    endfunction

    // Cluster clock enables and bank awake bits at the power manager boundary
    static bit [MAX_CLUSTERS-1:0] clock_on;
    static longint clock_rise[MAX_CLUSTERS][$];
    static longint clock_fall[MAX_CLUSTERS][$];
    static longint last_clock_on_edge = -1;
    static bit [GB_BANKS-1:0] bank_awake;
    static longint last_bank_awake_edge = -1;

    // Unused clusters watched from the doorbell; a cluster is armed at its first gated cycle
    // after the doorbell wake, and from then on its enable must stay low
    static bit gate_watch;
    static longint gate_watch_start;
    static bit [MAX_CLUSTERS-1:0] gate_mask;
    static bit [MAX_CLUSTERS-1:0] gate_armed;
    static longint gate_arm_edge[MAX_CLUSTERS];
    static int gate_violations[MAX_CLUSTERS];
    static longint gate_first_violation[MAX_CLUSTERS];

    // Counts behind the counter registers
    static longint gb_accesses;
    static longint stall_cycles;
    static longint drain_cycles;
    static longint layer_active_cycles;
    static longint lanes_outside_layer;

    // Keep the intervals of an enable that is high now, starting at the clear
    static function void clear_power_log(longint now);
      foreach (clock_rise[i]) begin
        clock_rise[i].delete();
        clock_fall[i].delete();
        if (clock_on[i]) clock_rise[i].push_back(now);
      end
    endfunction

    // Whether a cluster clock enable was high in any cycle of [first, last]
    static function bit clock_on_within(int cluster, longint first, longint last);
      foreach (clock_rise[cluster][i]) begin
        longint fall;
        fall = i < clock_fall[cluster].size() ? clock_fall[cluster][i] : 64'sh7FFF_FFFF_FFFF_FFFF;
        if (clock_rise[cluster][i] <= last && fall > first) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Whether a cluster clock enable fell at an edge in [first, last]
    static function bit clock_fell_within(int cluster, longint first, longint last);
      foreach (clock_fall[cluster][i]) begin
        if (clock_fall[cluster][i] >= first && clock_fall[cluster][i] <= last) return 1'b1;
      end
      return 1'b0;
    endfunction

    static function void start_gate_watch(bit [MAX_CLUSTERS-1:0] mask, longint start);
      gate_mask = mask;
      gate_watch_start = start;
      gate_armed = '0;
      foreach (gate_arm_edge[i]) begin
        gate_arm_edge[i] = -1;
        gate_violations[i] = 0;
        gate_first_violation[i] = -1;
      end
      gate_watch = 1'b1;
    endfunction

    // Sum of the transfers of every probe with a label
    static function longint probe_transfers(string probe_label);
      longint total;
      total = 0;
      foreach (probes[i]) begin
        if (probes[i].label == probe_label)
          foreach (probes[i].transfers[j]) total += probes[i].transfers[j];
      end
      return total;
    endfunction

    static function void report_probes();
      foreach (probes[i]) $display("PROBE %s", probes[i].summary());
    endfunction
  endclass

  // Extract the number after a prefix such as "g_cluster[" in a hierarchical name
  function automatic int hn_tb_name_index(string path, string prefix);
    int length;
    int value;
    length = prefix.len();
    for (int i = 0; i + length <= path.len(); i++) begin
      if (path.substr(i, i + length - 1) == prefix) begin
        value = 0;
        for (int j = i + length; j < path.len(); j++) begin
          if (path[j] < "0" || path[j] > "9") break;
          value = value * 10 + (path[j] - "0");
        end
        return value;
      end
    end
    return -1;
  endfunction

  // Copy the low bytes of a packed value into a byte array, little-endian
  function automatic void hn_tb_put(ref bit [7:0] data[], input int offset,
                                    input logic [1023:0] value, input int count);
    for (int i = 0; i < count; i++) data[offset+i] = value[8*i+:8];
  endfunction

endpackage
