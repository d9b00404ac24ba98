// AXI4 memory model

module hn_tb_axi_mem
  import hn_pkg::*;
  import hn_tb_base_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  awvalid,
    output logic                  awready,
    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [           7:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic                  awlock,
    input  logic [           3:0] awcache,
    input  logic [           2:0] awprot,
    input  logic [           3:0] awqos,
    input  logic                  wvalid,
    output logic                  wready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [AXI_STRB_W-1:0] wstrb,
    input  logic                  wlast,
    output logic                  bvalid,
    input  logic                  bready,
    output logic [  AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp,
    input  logic                  arvalid,
    output logic                  arready,
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [           7:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic                  arlock,
    input  logic [           3:0] arcache,
    input  logic [           2:0] arprot,
    input  logic [           3:0] arqos,
    output logic                  rvalid,
    input  logic                  rready,
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast
);

  typedef struct {
    int id;
    longint unsigned address;
    int len;
    int beat;
    longint ready_cycle;
    bit [1:0] resp;
    bit random_data;
    bit ordered;
    longint unsigned after;
    int after_count;
  } burst_t;

  typedef struct {
    bit [AXI_DATA_W-1:0] data;
    bit [AXI_STRB_W-1:0] strb;
    bit last;
  } write_beat_t;

  burst_t reads[$];
  burst_t writes[$];
  burst_t responses[$];
  write_beat_t early[$];
  int read_current;
  int read_previous;
  int response_current;
  longint cycle;
  hn_tb_rng rng;
  longint unsigned restart_seed;
  bit restart_armed;
  longint restart_edge;

  bit trace;

  initial begin
    rng = new(64'h5EED_0A11);
    restart_armed = 1'b0;
    restart_edge = -1;
    trace = $test$plusargs("axi_trace");
  end

  // Start the random stream afresh from a seed at the next rising edge, ahead of its draws
  function automatic void restart(longint unsigned seed);
    restart_seed  = seed;
    restart_armed = 1'b1;
  endfunction

  function automatic void protocol_error(string text);
    hn_tb_globals::knobs.protocol_errors++;
    $display("AXI PROTOCOL ERROR at cycle %0d: %s", cycle, text);
  endfunction

  // Checks common to both address channels
  function automatic void check_address(string channel, longint unsigned address, int len, int size,
                                        int burst, int lock, int cache, int prot, int qos,
                                        int max_len);
    longint unsigned first;
    longint unsigned last;
    first = address & ~64'(15);
    last  = first + 16 * (len + 1) - 1;
    if (len + 1 > max_len)
      protocol_error($sformatf("%s burst of %0d beats at %h", channel, len + 1, address));
    if (size != 4) protocol_error($sformatf("%s size %0d at %h", channel, size, address));
    if (burst != 1) protocol_error($sformatf("%s burst type %0d at %h", channel, burst, address));
    if ((first >> 12) != (last >> 12))
      protocol_error($sformatf("%s crosses 4 KB at %h len %0d", channel, address, len));
    if (lock != 0 || cache != 3 || prot != 0 || qos != 0) begin
      protocol_error(
          $sformatf(
          "%s attributes lock %0d cache %0d prot %0d qos %0d", channel, lock, cache, prot, qos));
    end
  endfunction

  // Oldest burst of its ID whose latency has passed and whose predecessor has returned
  function automatic bit eligible(ref burst_t queue[$], input int index);
    hn_tb_axi_knobs knobs;
    knobs = hn_tb_globals::knobs;
    if (queue[index].ready_cycle > cycle) return 1'b0;
    if (queue[index].ordered && queue[index].beat == 0 &&
        !knobs.order_met(queue[index].after, queue[index].after_count)) begin
      if (cycle <= queue[index].ready_cycle + knobs.order_wait_limit) return 1'b0;
      knobs.order_timeouts++;
      queue[index].ordered = 1'b0;
    end
    for (int i = 0; i < index; i++) if (queue[i].id == queue[index].id) return 1'b0;
    return 1'b1;
  endfunction

  // Hold an error read until its test condition holds, or until the wait limit passes
  function automatic bit error_ready(ref burst_t queue[$], input int index);
    hn_tb_axi_knobs knobs;
    knobs = hn_tb_globals::knobs;
    if (queue[index].resp == 2'b00 || queue[index].beat != 0) return 1'b1;
    if (cycle > queue[index].ready_cycle + knobs.error_wait_limit) return 1'b1;
    if (knobs.error_min_outstanding > 0 && queue.size() < knobs.error_min_outstanding) return 1'b0;
    if (knobs.error_release_armed && !knobs.error_released) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit holding();
    return hn_tb_edge() < hn_tb_globals::knobs.hold_until;
  endfunction

  function automatic bit [AXI_DATA_W-1:0] read_beat(longint unsigned address);
    bit [AXI_DATA_W-1:0] value;
    for (int i = 0; i < AXI_BEAT_BYTES; i++)
    value[8*i+:8] = hn_tb_globals::memory.read8(address + i);
    return value;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      responses.delete();
      early.delete();
      read_current = -1;
      read_previous = -1;
      response_current = -1;
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      cycle = 0;
    end else begin
      hn_tb_axi_knobs knobs;
      hn_tb_error_rule rule;
      bit beat_taken;
      bit r_free;
      bit b_free;
      knobs = hn_tb_globals::knobs;
      cycle++;

      // Restart the random stream
      if (restart_armed) begin
        rng = new(restart_seed);
        restart_armed = 1'b0;
        restart_edge = hn_tb_edge();
      end

      // Accept a read burst
      if (arvalid && arready) begin
        burst_t burst;
        check_address("AR", araddr, int'(arlen), int'(arsize), int'(arburst), int'(arlock),
                      int'(arcache), int'(arprot), int'(arqos), DMA_READ_MAX_BEATS);
        foreach (reads[i]) begin
          if (reads[i].id == int'(arid))
            protocol_error($sformatf("read tag %0d reused while outstanding", arid));
        end
        if (trace) $display("AXI AR cycle %0d id %0d addr %h len %0d", cycle, arid, araddr, arlen);
        burst.id = int'(arid);
        burst.address = araddr;
        burst.len = int'(arlen);
        burst.beat = 0;
        burst.ready_cycle = cycle + rng.range(knobs.read_latency_min, knobs.read_latency_max);
        if (knobs.fixed_read_latency > 0) burst.ready_cycle = cycle + knobs.fixed_read_latency - 1;
        if (knobs.slow_cycles(1'b0, araddr, int'(arlen)) > 0)
          burst.ready_cycle = cycle + knobs.slow_cycles(1'b0, araddr, int'(arlen));
        rule = knobs.burst_rule(1'b0, araddr);
        burst.resp = rule == null ? 2'b00 : rule.resp;
        burst.random_data = rule != null && rule.random_data;
        burst.ordered = knobs.order_rule(araddr, burst.after, burst.after_count);
        reads.push_back(burst);
        if (knobs.log_enable) begin
          hn_tb_bus_event event_item;
          event_item = new(hn_tb_edge(), araddr, int'(arlen), int'(arid), burst.resp);
          knobs.read_log.push_back(event_item);
        end
        knobs.read_bursts++;
        if (reads.size() > DMA_READ_TAGS)
          protocol_error($sformatf("%0d reads outstanding", reads.size()));
        if (reads.size() > knobs.max_reads_outstanding) knobs.max_reads_outstanding = reads.size();
      end

      // Retire a read beat
      r_free = !rvalid;
      if (rvalid && rready) begin
        if (trace)
          $display(
              "AXI R  cycle %0d id %0d beat %0d last %0d resp %0d",
              cycle,
              rid,
              reads[read_current].beat,
              rlast,
              rresp
          );
        knobs.read_beats++;
        if (reads[read_current].beat == 0 && knobs.log_enable) begin
          hn_tb_bus_event event_item;
          event_item = new(
              hn_tb_edge(),
              reads[read_current].address,
              reads[read_current].len,
              reads[read_current].id,
              reads[read_current].resp
          );
          knobs.read_first_log.push_back(event_item);
        end
        reads[read_current].beat++;
        read_previous = read_current;
        if (reads[read_current].beat > reads[read_current].len && knobs.log_enable) begin
          hn_tb_bus_event event_item;
          event_item = new(
              hn_tb_edge(),
              reads[read_current].address,
              reads[read_current].len,
              reads[read_current].id,
              reads[read_current].resp
          );
          knobs.read_done_log.push_back(event_item);
        end
        if (reads[read_current].beat > reads[read_current].len) begin
          knobs.order_returned(reads[read_current].address);
          reads.delete(read_current);
          read_previous = -1;
        end
        read_current = -1;
        r_free = 1'b1;
      end

      // Offer the next read beat from any eligible burst
      if (r_free) begin
        int candidates[$];
        int pick;
        candidates.delete();
        rvalid <= 1'b0;
        rlast  <= 1'b0;
        if (read_previous >= 0 && !knobs.interleave && eligible(reads, read_previous)) begin
          candidates.push_back(read_previous);
        end else begin
          foreach (reads[i])
          if (eligible(reads, i) && error_ready(reads, i)) candidates.push_back(i);
        end
        if (candidates.size() > 0 && !holding() && rng.chance(knobs.r_valid_percent)) begin
          pick = candidates[rng.range(0, candidates.size()-1)];
          if (reads[pick].resp != 2'b00 && reads[pick].beat == 0) begin
            knobs.error_outstanding_seen.push_back(reads.size());
            knobs.error_return_cycle.push_back(hn_tb_edge());
          end
          if (read_previous >= 0 && pick != read_previous) knobs.interleave_events++;
          read_current = pick;
          if (trace) begin
            $display("AXI R  cycle %0d offer id %0d beat %0d", cycle, reads[pick].id,
                     reads[pick].beat);
          end
          rvalid <= 1'b1;
          rid <= AXI_ID_W'(reads[pick].id);
          if (reads[pick].random_data) begin
            rdata <= {rng.next64(), rng.next64()};
            knobs.random_read_beats++;
          end else begin
            rdata <= read_beat((reads[pick].address & ~64'(15)) + 16 * reads[pick].beat);
          end
          rresp <= reads[pick].resp;
          rlast <= reads[pick].beat == reads[pick].len;
        end
      end
      arready <= rng.chance(knobs.ar_ready_percent) && !holding();

      // Accept a write burst
      if (awvalid && awready) begin
        burst_t burst;
        check_address("AW", awaddr, int'(awlen), int'(awsize), int'(awburst), int'(awlock),
                      int'(awcache), int'(awprot), int'(awqos), DMA_WRITE_MAX_BEATS);
        if (int'(awid) >= DMA_WRITE_TAGS)
          protocol_error($sformatf("write tag %0d out of range", awid));
        if (trace) $display("AXI AW cycle %0d id %0d addr %h len %0d", cycle, awid, awaddr, awlen);
        burst.id = int'(awid);
        burst.address = awaddr;
        burst.len = int'(awlen);
        burst.beat = 0;
        burst.ready_cycle = 0;
        burst.resp = knobs.burst_resp(1'b1, awaddr);
        writes.push_back(burst);
        if (knobs.log_enable) begin
          hn_tb_bus_event event_item;
          event_item = new(hn_tb_edge(), awaddr, int'(awlen), int'(awid), burst.resp);
          knobs.write_log.push_back(event_item);
        end
        if (knobs.error_release_armed && awaddr < knobs.error_release_high &&
            (awaddr & ~40'(15)) + 16 * (awlen + 1) > knobs.error_release_low)
          knobs.error_released = 1'b1;
        knobs.write_bursts++;
        if (writes.size() + responses.size() > DMA_WRITE_TAGS) begin
          protocol_error($sformatf("%0d writes outstanding", writes.size() + responses.size()));
        end
        if (writes.size() + responses.size() > knobs.max_writes_outstanding) begin
          knobs.max_writes_outstanding = writes.size() + responses.size();
        end
      end

      // Take a write beat; ahead of its address it waits in the early queue
      beat_taken = 1'b0;
      if (wvalid && wready) begin
        write_beat_t beat;
        knobs.write_beats++;
        if (writes.size() == 0 && !knobs.w_before_aw) begin
          protocol_error("write beat without a burst");
        end else begin
          beat.data = wdata;
          beat.strb = wstrb;
          beat.last = wlast;
          early.push_back(beat);
          beat_taken = 1'b1;
        end
      end

      // Pair the waiting beats with the bursts in address order
      while (early.size() > 0 && writes.size() > 0) begin
        write_beat_t beat;
        longint unsigned beat_address;
        beat = early.pop_front();
        beat_address = (writes[0].address & ~64'(15)) + 16 * writes[0].beat;
        if (beat.last != (writes[0].beat == writes[0].len)) begin
          protocol_error($sformatf(
                         "WLAST %0d on beat %0d of %0d at %h",
                         beat.last,
                         writes[0].beat,
                         writes[0].len + 1,
                         writes[0].address
                         ));
        end
        if (writes[0].beat == 0) begin
          for (int i = 0; i < int'(writes[0].address % 16); i++) begin
            if (beat.strb[i])
              protocol_error($sformatf("strobe below the start address %h", writes[0].address));
          end
        end
        if (writes[0].resp == 2'b00) begin
          for (int i = 0; i < AXI_BEAT_BYTES; i++) begin
            if (beat.strb[i]) begin
              if (knobs.check_windows && !knobs.in_window(beat_address + i)) begin
                knobs.stray_writes++;
                if (knobs.stray_writes <= 8)
                  $display("AXI STRAY WRITE at %h cycle %0d", beat_address + i, cycle);
              end
              hn_tb_globals::memory.write8(beat_address + i, beat.data[8*i+:8]);
            end
          end
        end
        writes[0].beat++;
        if (writes[0].beat > writes[0].len) begin
          burst_t done;
          done = writes[0];
          done.ready_cycle = cycle + rng.range(knobs.write_latency_min, knobs.write_latency_max) +
              knobs.slow_cycles(1'b1, done.address, done.len);
          responses.push_back(done);
          writes.delete(0);
        end
      end
      if (beat_taken && early.size() > 0) knobs.early_write_beats++;
      awready <= rng.chance(knobs.aw_ready_percent) && !holding();
      if (knobs.w_before_aw)
        wready <= early.size() < knobs.early_write_depth && rng.chance(knobs.w_ready_percent) &&
            !holding();
      else wready <= (writes.size() > 0) && rng.chance(knobs.w_ready_percent) && !holding();

      // Write responses, in order per ID
      b_free = !bvalid;
      if (bvalid && bready) begin
        if (trace) $display("AXI B  cycle %0d id %0d resp %0d", cycle, bid, bresp);
        if (knobs.log_enable) begin
          hn_tb_bus_event event_item;
          event_item = new(
              hn_tb_edge(),
              responses[response_current].address,
              responses[response_current].len,
              int'(bid),
              bresp
          );
          knobs.response_log.push_back(event_item);
        end
        responses.delete(response_current);
        response_current = -1;
        b_free = 1'b1;
      end
      if (b_free) begin
        int candidates[$];
        candidates.delete();
        bvalid <= 1'b0;
        foreach (responses[i]) if (eligible(responses, i)) candidates.push_back(i);
        if (candidates.size() > 0 && !holding() && rng.chance(knobs.b_valid_percent)) begin
          response_current = candidates[rng.range(0, candidates.size()-1)];
          bvalid <= 1'b1;
          bid <= AXI_ID_W'(responses[response_current].id);
          bresp <= responses[response_current].resp;
        end
      end
    end
  end

endmodule
