// Top-level test environment

package hn_tb_env_pkg;
  import hn_pkg::*;
  import hn_tb_base_pkg::*;
  import hn_tb_case_pkg::*;
  import hn_mapping_model_pkg::*;

  `include "hn_tb_axil_driver.sv"

  // Record expected in the completion queue
  typedef struct {
    hn_record_type_e kind;
    hn_fault_code_e code;
    int job;
    int ring_index;
    int descriptors;
    bit check_detail;
    longint unsigned detail;
  } hn_tb_record_expect_t;

  class hn_tb_env;
    hn_tb_axil_driver axil;
    hn_tb_memory memory;
    hn_tb_axi_knobs knobs;
    hn_tb_flit_board flits;
    hn_tb_rng rng;
    int mesh_dim;
    string dump_dir;
    bit dump_enable = 1'b1;

    // Ring and completion queue seen by software
    longint unsigned ring_base;
    int ring_size;
    int ring_tail;
    longint unsigned cq_base;
    int cq_size;
    int cq_head;
    int next_job;
    longint unsigned arena;
    longint last_timestamp;

    // Results
    int passed;
    int failed;
    int dumps;

    // Layer and stimulus coverage
    int cover_int4;
    int cover_q;
    int cover_stress;
    int cover_fault;
    int cover_kind;
    int cover_stride;
    int cover_pad;

    covergroup cg_layer;
      coverpoint cover_kind {bins conv = {0}; bins depthwise = {1};}
      coverpoint cover_int4 {bins int8 = {0}; bins int4 = {1};}
      coverpoint cover_q {bins four = {4}; bins eight = {8};}
      coverpoint cover_stride {bins one = {1}; bins two = {2};}
      coverpoint cover_pad {bins none = {0}; bins some = {[1 : 2]};}
      coverpoint cover_stress {bins quiet = {0}; bins backpressure = {1}; bins long_latency = {2};}
    endgroup

    covergroup cg_fault;
      coverpoint cover_fault {
        bins read_slverr = {1};
        bins read_decerr = {2};
        bins write_slverr = {3};
        bins write_decerr = {4};
        bins illegal = {5};
        bins abort = {6};
      }
    endgroup

    function new(virtual hn_tb_axil_if vif, longint unsigned seed, int dim);
      axil = new(vif);
      memory = new();
      knobs = new();
      flits = new();
      flits.mesh_dim = dim;
      rng = new(seed);
      mesh_dim = dim;
      hn_tb_globals::memory = memory;
      hn_tb_globals::knobs = knobs;
      hn_tb_globals::flits = flits;
      arena = 64'h00_4000_0000 + (longint'(rng.range(0, 255)) << 24);
      dump_dir = "build/verifier/acc";
      cg_layer = new();
      cg_fault = new();
    endfunction

    function void check(bit condition, string what);
      if (condition) begin
        passed++;
        $display("PASS: %s", what);
      end else begin
        failed++;
        $display("FAIL: %s", what);
      end
    endfunction

    function void sample_case(hn_tb_conv_case layer_case, int stress);
      cover_kind = 0;
      cover_int4 = layer_case.int4;
      cover_q = layer_case.q;
      cover_stride = 1;
      cover_pad = 0;
      cover_stress = stress;
      cg_layer.sample();
    endfunction

    function void sample_fault(int code);
      cover_fault = code;
      cg_fault.sample();
    endfunction

    // Ring and completion queue setup after every reset
    task configure(int ring_entries, int cq_entries);
      ring_size = ring_entries;
      cq_size = cq_entries;
      ring_base = 64'h00_2000_0000 + (longint'(rng.range(0, 1023)) << 10);
      cq_base = 64'h00_3000_0000 + (longint'(rng.range(0, 4095)) << 5);
      ring_tail = 0;
      cq_head = 0;
      next_job = 0;
      last_timestamp = 0;
      memory.poison(cq_base, cq_size * RECORD_BYTES, 8'h00);
      knobs.window_low.delete();
      knobs.window_high.delete();
      knobs.check_windows = 1'b1;
      knobs.add_window(cq_base, cq_base + cq_size * RECORD_BYTES);
      axil.write_ok(REG_RING_BASE_LO, ring_base[31:0]);
      axil.write_ok(REG_RING_BASE_HI, ring_base[63:32]);
      axil.write_ok(REG_RING_SIZE, 32'(ring_size));
      axil.write_ok(REG_CQ_BASE_LO, cq_base[31:0]);
      axil.write_ok(REG_CQ_BASE_HI, cq_base[63:32]);
      axil.write_ok(REG_CQ_SIZE, 32'(cq_size));
      axil.write_ok(REG_CQ_HEAD, 32'd0);
      axil.write_ok(REG_IRQ_ENABLE, 32'hF);
      axil.write_ok(REG_CTRL, 32'd1);
    endtask

    // Place a layer case in memory and in the buffer, and append its descriptor
    function void prepare(hn_tb_conv_case layer_case, int first_row, bit wide);
      bit [7:0] descriptor[];
      layer_case.build_weights(rng);
      layer_case.place_regions(rng, first_row, wide);
      layer_case.place_memory(rng, arena);
      layer_case.write_memory(memory);
      layer_case.build_descriptor(descriptor);
      check_mapping(layer_case, descriptor);
      put_descriptor(descriptor);
      knobs.add_window(layer_case.output_address,
                       layer_case.output_address + layer_case.height * layer_case.output_pitch);
      if (dump_enable) begin
        layer_case.dump($sformatf("%s/%s.txt", dump_dir, layer_case.name));
        dumps++;
      end
    endfunction

    // Run the descriptor through the mapping interpreter before the design sees it
    function void check_mapping(hn_tb_conv_case layer_case, ref bit [7:0] descriptor[]);
      hn_mapping_model interpreter;
      int errors;
      interpreter = new();
      interpreter.run(descriptor, layer_case.input_words, layer_case.weight_stream, mesh_dim);
      errors = interpreter.compare(layer_case.model.acc, layer_case.height, layer_case.width,
                                   layer_case.out_channels);
      check(errors == 0, $sformatf(
            "%s: mapping interpreter agrees with the model (%0d errors)", layer_case.name, errors));
    endfunction

    function void put_descriptor(ref bit [7:0] descriptor[]);
      longint unsigned address;
      address = ring_base + longint'(ring_tail % ring_size) * DESC_BYTES;
      memory.write_array(address, descriptor);
      ring_tail = (ring_tail + 1) % 65536;
    endfunction

    task doorbell();
      axil.write_ok(REG_DOORBELL, 32'(ring_tail));
    endtask

    // Wait for the interrupt line, or give up after a number of cycles
    task wait_irq(int limit, output bit seen);
      seen = 1'b0;
      for (int i = 0; i < limit; i++) begin
        @(negedge axil.vif.clk);
        if (axil.vif.irq) begin
          seen = 1'b1;
          break;
        end
      end
      if (!seen) report_state($sformatf("no interrupt after %0d cycles", limit));
    endtask

    // Print what software can see when a job does not finish
    task report_state(string what);
      bit [31:0] value[8];
      bit [AXIL_ADDR_W-1:0] address[8];
      address = '{
          REG_STATUS,
          REG_RING_HEAD,
          REG_RING_TAIL,
          REG_CQ_TAIL,
          REG_IRQ_STATUS,
          REG_POWER_STATUS,
          REG_MAC_ACTIVE_LO,
          REG_GB_ACCESS_LO
      };
      foreach (address[i]) axil.read_ok(address[i], value[i]);
      $display(
          "%s: STATUS %h RING_HEAD %0d RING_TAIL %0d CQ_TAIL %0d IRQ_STATUS %h POWER_STATUS %h",
          what, value[0], value[1], value[2], value[3], value[4], value[5]);
      $display("%s: MAC_ACTIVE %0d GB_ACCESS %0d, lanes at the PEs %0d, flits pending %0d", what,
               value[6], value[7], flits.mac_lanes_total, flits.pending());
      $display("%s: AXI read bursts %0d beats %0d, write bursts %0d beats %0d", what,
               knobs.read_bursts, knobs.read_beats, knobs.write_bursts, knobs.write_beats);
      hn_tb_globals::report_probes();
    endtask

    // Wait until the producer index reaches a count of records
    task wait_records(int count, int limit, output bit reached);
      bit [31:0] tail;
      int waited;
      reached = 1'b0;
      waited  = 0;
      while (waited < limit) begin
        axil.read_ok(REG_CQ_TAIL, tail);
        if (int'(tail[15:0] - 16'(cq_head)) >= count) begin
          reached = 1'b1;
          break;
        end
        repeat (50) @(posedge axil.vif.clk);
        waited += 60;
      end
    endtask

    function hn_record_t record_at(int index);
      hn_record_t record;
      logic [255:0] bits;
      longint unsigned address;
      address = cq_base + longint'(index % cq_size) * RECORD_BYTES;
      for (int i = 0; i < RECORD_BYTES; i++) bits[8*i+:8] = memory.read8(address + i);
      record = hn_record_t'(bits);
      return record;
    endfunction

    // Consume records and compare them with the expected ones, in order
    task check_records(hn_tb_record_expect_t expected[$], string what);
      bit [31:0] tail;
      int available;
      axil.read_ok(REG_CQ_TAIL, tail);
      available = int'(tail[15:0] - 16'(cq_head));
      check(available == expected.size(), $sformatf(
            "%s: %0d records written, %0d expected", what, available, expected.size()));
      for (int i = 0; i < expected.size() && i < available; i++) begin
        hn_record_t record;
        bit good;
        record = record_at(cq_head + i);
        good = record.kind == expected[i].kind && record.code == expected[i].code
            && int'(record.job) == (expected[i].job % 65536) && int'(record.ring_index) == expected[i].ring_index;
        if (expected[i].kind == RECORD_COMPLETION)
          good &= int'(record.descriptors) == expected[i].descriptors;
        if (expected[i].check_detail)
          good &= {record.detail_hi, record.detail} == 64'(expected[i].detail);
        check(good, $sformatf(
              "%s: record %0d kind %0d code %0d job %0d ring %0d descriptors %0d detail %h:%h (expected kind %0d code %0d job %0d ring %0d descriptors %0d detail %h)",
              what,
              i,
              record.kind,
              record.code,
              record.job,
              record.ring_index,
              record.descriptors,
              record.detail_hi,
              record.detail,
              expected[i].kind,
              expected[i].code,
              expected[i].job,
              expected[i].ring_index,
              expected[i].descriptors,
              expected[i].detail
              ));
        if (longint'(record.timestamp) < last_timestamp || record.timestamp == 0) begin
          check(1'b0, $sformatf(
                "%s: record %0d timestamp %0d after %0d", what, i, record.timestamp, last_timestamp
                ));
        end
        last_timestamp = longint'(record.timestamp);
      end
      cq_head = (cq_head + available) % 65536;
      axil.write_ok(REG_CQ_HEAD, 32'(cq_head));
    endtask

    // Clear interrupt causes and check the line falls
    task clear_irq(bit [31:0] expected_causes, string what);
      bit [31:0] status;
      axil.read_ok(REG_IRQ_STATUS, status);
      check((status & expected_causes) == expected_causes, $sformatf(
            "%s: IRQ_STATUS %h holds %h", what, status, expected_causes));
      axil.write_ok(REG_IRQ_STATUS, status);
      axil.read_ok(REG_IRQ_STATUS, status);
      repeat (2) @(posedge axil.vif.clk);
      check(status == 0 && axil.vif.irq == 1'b0, $sformatf(
            "%s: IRQ_STATUS %h after clear, irq %0d", what, status, axil.vif.irq));
    endtask

    // Idle status with nothing queued and the head at the tail
    task check_idle(string what);
      bit [31:0] status;
      bit [31:0] head;
      axil.read_ok(REG_STATUS, status);
      axil.read_ok(REG_RING_HEAD, head);
      check(
          status[STATUS_IDLE_BIT] && status[STATUS_JOBS_LSB+:STATUS_JOBS_W] == 0 && head[15:0] == 16'(ring_tail),
          $sformatf("%s: STATUS %h RING_HEAD %0d tail %0d", what, status, head[15:0], ring_tail));
    endtask

    function void check_output(hn_tb_conv_case layer_case);
      int errors;
      errors = layer_case.check_output(memory, 10);
      check(errors == 0, $sformatf("%s: output bit-exact (%0d byte errors)", layer_case.name, errors
            ));
    endfunction

    function void check_flits(string what);
      int pending;
      pending = flits.pending();
      if (pending != 0) flits.report_pending();
      check(flits.errors == 0 && pending == 0, $sformatf(
            "%s: flit scoreboard %0d errors, %0d flits never taken", what, flits.errors, pending));
      flits.errors   = 0;
      flits.reported = 0;
      flits.clear();
    endfunction

    function void check_bus(string what);
      check(knobs.protocol_errors == 0 && knobs.stray_writes == 0, $sformatf(
            "%s: AXI protocol errors %0d, stray writes %0d",
            what,
            knobs.protocol_errors,
            knobs.stray_writes
            ));
      knobs.protocol_errors = 0;
      knobs.stray_writes = 0;
    endfunction

    function hn_tb_record_expect_t completion(int job, int ring_index, int descriptors);
      hn_tb_record_expect_t record;
      record.kind = RECORD_COMPLETION;
      record.code = FAULT_NONE;
      record.job = job;
      record.ring_index = ring_index;
      record.descriptors = descriptors;
      record.check_detail = 1'b0;
      record.detail = 0;
      return record;
    endfunction

    function hn_tb_record_expect_t fault(int job, int ring_index, hn_fault_code_e code,
                                         bit check_detail, longint unsigned detail);
      hn_tb_record_expect_t record;
      record.kind = RECORD_FAULT;
      record.code = code;
      record.job = job;
      record.ring_index = ring_index;
      record.descriptors = 0;
      record.check_detail = check_detail;
      record.detail = detail;
      return record;
    endfunction

    // Run one job of layer cases to completion and check everything it produced
    task run_job(hn_tb_conv_case cases[$], int limit, string what);
      hn_tb_record_expect_t expected[$];
      bit seen;
      int first_index;
      first_index = ring_tail;
      foreach (cases[i]) begin
        prepare(cases[i], 0, 1'b0);
        if (flits.enabled) cases[i].predict_flits(flits);
        $display("%s: %s", what, cases[i].describe());
      end
      doorbell();
      wait_irq(limit, seen);
      check(seen, $sformatf("%s: interrupt within %0d cycles", what, limit));
      if (!seen) begin
        flits.report_pending();
        return;
      end
      expected.push_back(completion(next_job, (first_index + cases.size() - 1) % 65536, cases.size()
                         ));
      next_job++;
      check_records(expected, what);
      clear_irq(32'h1 << IRQ_COMPLETION_BIT, what);
      foreach (cases[i]) check_output(cases[i]);
      check_flits(what);
      check_bus(what);
      check_idle(what);
    endtask
  endclass

endpackage
