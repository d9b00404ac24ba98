// Global buffer checker

module hn_gbuf_checker
  import hn_pkg::*;
#(
    parameter int PORTS = 22
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic             [   PORTS-1:0]                 port_req_valid,
    input logic             [   PORTS-1:0]                 port_req_ready,
    input hn_gb_req_t       [   PORTS-1:0]                 port_req,
    input logic             [   PORTS-1:0]                 port_rsp_valid,
    input logic             [   PORTS-1:0][    WORD_W-1:0] port_rsp_data,
    input logic             [   PORTS-1:0]                 port_rsp_error,
    input hn_gb_location_t  [   PORTS-1:0]                 port_rsp_location,
    input logic             [GB_BANKS-1:0]                 power_gbuf_sleep_req,
    input logic             [GB_BANKS-1:0]                 gbuf_power_awake,
    input logic             [GB_BANKS-1:0]                 gbuf_power_bank_demand,
    input logic             [GB_BANKS-1:0]                 bank_open,
    input logic             [GB_BANKS-1:0][     PORTS-1:0] bank_port_grant,
    input logic             [GB_BANKS-1:0]                 bank_req_valid_q1,
    input logic             [GB_BANKS-1:0]                 bank_port_valid_q1,
    input logic             [GB_BANKS-1:0]                 bank_write_q1,
    input logic             [GB_BANKS-1:0][  GB_ROW_W-1:0] bank_row_q1,
    input logic             [GB_BANKS-1:0][ GB_CODE_W-1:0] bank_code_q1,
    input logic             [GB_BANKS-1:0]                 bank_sleep_ack,
    input logic             [GB_BANKS-1:0]                 bank_rdata_valid,
    input logic             [GB_BANKS-1:0][ GB_CODE_W-1:0] bank_rdata,
    input logic             [GB_BANKS-1:0]                 bank_valid_q4,
    input logic             [GB_BANKS-1:0][    WORD_W-1:0] bank_data_q4,
    input logic             [GB_BANKS-1:0]                 bank_corrected_q4,
    input logic             [GB_BANKS-1:0]                 bank_uncorrectable_q4,
    input logic             [GB_BANKS-1:0][GB_CHECK_W-1:0] bank_syndrome_q4,
    input logic             [GB_BANKS-1:0][  GB_ROW_W-1:0] bank_row_q4,
    input logic                                            clear_write,
    input logic                                            ecc_enable_q,
    input logic                                            inject_armed_q,
    input hn_gb_inject_t                                   inject_q,
    input logic             [GB_BANKS-1:0]                 inject_take,
    input logic             [ GB_BANK_W:0]                 gbuf_regs_access_count,
    input logic                                            gbuf_regs_inject_taken,
    input hn_gb_ecc_event_t                                gbuf_regs_ecc_event,
    input logic                                            gbuf_regs_clearing
);

  localparam int DistanceWidth = 2;
  localparam logic [GB_ROW_W-1:0] ClearLast = GB_ROW_W'(GB_CLEAR_CYCLES - 1);

  if (GB_READ_LATENCY != 4) begin : gen_latency_check
    $error("hn_gbuf_checker: the decode stage makes the read latency 4, not %0d", GB_READ_LATENCY);
  end

  // Code word of the specification, formed bit by bit from the Hamming positions
  function automatic logic [GB_CODE_W-1:0] spec_code(logic [WORD_W-1:0] data);
    logic [GB_CHECK_W-1:0] check;
    int position;
    check = '0;
    position = 3;
    for (int index = 0; index < WORD_W; index++) begin
      while ((position & (position - 1)) == 0) position++;
      for (int bit_index = 0; bit_index < GB_CHECK_W - 1; bit_index++) begin
        if (((position >> bit_index) & 1) != 0) check[bit_index] ^= data[index];
      end
      position++;
    end
    check[GB_CHECK_W-1] = ^{check[GB_CHECK_W-2:0], data};
    return {check, data};
  endfunction

  // Stored bits that differ from a code word, counted up to 3
  function automatic logic [DistanceWidth-1:0] distance(logic [GB_CODE_W-1:0] difference);
    int count;
    count = $countones(difference);
    return (count > 3) ? DistanceWidth'(3) : DistanceWidth'(count);
  endfunction

  logic [PORTS-1:0] port_read_accept;
  hn_gb_location_t [PORTS-1:0] port_accept_location;

  // Mark accepted reads and the words they name
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      port_read_accept[port] = port_req_valid[port] && port_req_ready[port] && !port_req[port].write;
      port_accept_location[port] = region_locate(port_req[port].region, port_req[port].index);
    end
  end

  // Shadow copy of every word written through the bank port
  logic [WORD_W-1:0] shadow[GB_BANKS][GB_ROWS];
  logic [GB_BANKS-1:0][GB_CODE_W-1:0] inject_flips;
  logic [GB_BANKS-1:0][GB_CODE_W-1:0] clean_code_q1;
  logic [GB_BANKS-1:0] bank_read_q1;
  logic [GB_CODE_W-1:0] expected_mask;

  always_comb begin
    for (int position = 0; position < GB_CODE_W; position++) begin
      expected_mask[position] = (int'(inject_q.bit0) == position)
          ^ (inject_q.second && (int'(inject_q.bit1) == position));
    end
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      inject_flips[bank] = inject_take[bank] ? expected_mask : '0;
      clean_code_q1[bank] = bank_code_q1[bank] ^ inject_flips[bank];
      bank_read_q1[bank] = bank_req_valid_q1[bank] && !bank_write_q1[bank] && gbuf_power_awake[bank];
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      if (bank_req_valid_q1[bank] && bank_write_q1[bank] && gbuf_power_awake[bank]) begin
        shadow[bank][bank_row_q1[bank]] <= clean_code_q1[bank][WORD_W-1:0];
      end
    end
  end

  // Follow each read to its decode stage and measure its stored bits against the shadow code word
  logic [GB_BANKS-1:0][WORD_W-1:0] expected_q2;
  logic [GB_BANKS-1:0][WORD_W-1:0] expected_q3;
  logic [GB_BANKS-1:0][WORD_W-1:0] expected_q4;
  logic [GB_BANKS-1:0][WORD_W-1:0] stored_q4;
  logic [GB_BANKS-1:0][GB_CODE_W-1:0] difference_q3;
  logic [GB_BANKS-1:0][DistanceWidth-1:0] distance_q4;
  logic [GB_BANKS-1:0] data_error_q4;
  logic [GB_BANKS-1:0] check_error_q4;
  logic [GB_BANKS-1:0] enabled_q4;

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      if (bank_read_q1[bank]) expected_q2[bank] <= shadow[bank][bank_row_q1[bank]];
      expected_q3[bank] <= expected_q2[bank];
      if (bank_rdata_valid[bank]) begin
        expected_q4[bank] <= expected_q3[bank];
        stored_q4[bank] <= bank_rdata[bank][WORD_W-1:0];
        distance_q4[bank] <= distance(difference_q3[bank]);
        data_error_q4[bank] <= difference_q3[bank][WORD_W-1:0] != '0;
        check_error_q4[bank] <= difference_q3[bank][GB_CODE_W-1:WORD_W] != '0;
        enabled_q4[bank] <= ecc_enable_q;
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      difference_q3[bank] = bank_rdata[bank] ^ spec_code(expected_q3[bank]);
    end
  end

  // Events that the decode stage should report
  hn_gb_ecc_event_t expected_event;

  always_comb begin
    logic found;
    expected_event = '0;
    found = 1'b0;
    for (int bank = 0; bank < GB_BANKS; bank++) begin
      if (bank_valid_q4[bank]) begin
        expected_event.corrected += (GB_BANK_W + 1)'(bank_corrected_q4[bank]);
        expected_event.any_uncorrectable |= bank_uncorrectable_q4[bank];
        if (!found && (bank_corrected_q4[bank] || bank_uncorrectable_q4[bank])) begin
          found = 1'b1;
          expected_event.detected = 1'b1;
          expected_event.capture_uncorrectable = bank_uncorrectable_q4[bank];
          expected_event.location.bank = GB_BANK_W'(bank);
          expected_event.location.row = bank_row_q4[bank];
          expected_event.syndrome = bank_syndrome_q4[bank];
        end
      end
    end
  end

  // Rows of the clear in order
  logic [GB_ROW_W-1:0] clear_next_row_q;
  logic inject_blocked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_next_row_q <= '0;
      inject_blocked_q <= 1'b0;
    end else begin
      if (clear_write) clear_next_row_q <= clear_next_row_q + 1'b1;
      if (inject_take != '0) begin
        inject_blocked_q <= 1'b1;
      end else if (!inject_armed_q) begin
        inject_blocked_q <= 1'b0;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar bank = 0; bank < GB_BANKS; bank++) begin : g_bank
    // Check one access per bank, only to an awake bank that is not entering sleep
    a_one_grant :
    assert property ($onehot0(bank_port_grant[bank]))
    else $error("hn_gbuf: bank %0d granted %b", bank, bank_port_grant[bank]);

    a_grant_awake :
    assert property ((bank_port_grant[bank] != '0) |-> (gbuf_power_awake[bank] && !power_gbuf_sleep_req[bank]))
    else $error("hn_gbuf: bank %0d granted while not awake", bank);

    a_access_awake :
    assert property (bank_req_valid_q1[bank] |-> gbuf_power_awake[bank])
    else $error("hn_gbuf: bank %0d accessed while not awake", bank);

    a_ack_exclusive :
    assert property (!(bank_sleep_ack[bank] && gbuf_power_awake[bank]))
    else $error("hn_gbuf: bank %0d awake and asleep", bank);

    // Check the clear writes zero to an awake bank, row after row
    a_clear_awake :
    assert property (clear_write |-> gbuf_power_awake[bank])
    else $error("hn_gbuf: clear write to bank %0d while not awake", bank);

    a_clear_word :
    assert property (clear_write |-> bank_req_valid_q1[bank] && bank_write_q1[bank]
        && (bank_code_q1[bank] == '0) && (bank_row_q1[bank] == clear_next_row_q))
    else
      $error(
          "hn_gbuf: clear wrote %h to bank %0d row %0d", bank_code_q1[bank], bank, bank_row_q1[bank]
      );

    // Check every written word against the code of the specification, the injection aside
    a_write_code :
    assert property (bank_req_valid_q1[bank] && bank_write_q1[bank] |->
        clean_code_q1[bank] == spec_code(
        clean_code_q1[bank][WORD_W-1:0]
    ))
    else $error("hn_gbuf: bank %0d wrote %h, not a code word", bank, bank_code_q1[bank]);

    a_inject_port_write :
    assert property (inject_take[bank] |-> bank_port_valid_q1[bank] && bank_write_q1[bank]
        && !clear_write && (inject_q.bank == GB_BANK_W'(bank)))
    else $error("hn_gbuf: injection taken by bank %0d without a port write", bank);

    // Check the decoded word against the shadow: one differing bit is corrected, two are flagged
    a_read_corrected :
    assert property (bank_valid_q4[bank] && enabled_q4[bank] && (distance_q4[bank] <= 1) |->
        (bank_data_q4[bank] == expected_q4[bank]) && !bank_uncorrectable_q4[bank]
        && (bank_corrected_q4[bank] == (distance_q4[bank] == 1)))
    else
      $error(
          "hn_gbuf: bank %0d row %0d read %h, expected %h, %0d stored bits differ",
          bank,
          bank_row_q4[bank],
          bank_data_q4[bank],
          expected_q4[bank],
          distance_q4[bank]
      );

    a_read_double :
    assert property (bank_valid_q4[bank] && enabled_q4[bank] && (distance_q4[bank] == 2) |->
        bank_uncorrectable_q4[bank] && !bank_corrected_q4[bank])
    else
      $error(
          "hn_gbuf: bank %0d row %0d two stored bits differ, not flagged", bank, bank_row_q4[bank]
      );

    a_read_disabled :
    assert property (bank_valid_q4[bank] && !enabled_q4[bank] |->
        (bank_data_q4[bank] == stored_q4[bank]) && !bank_corrected_q4[bank]
        && !bank_uncorrectable_q4[bank])
    else $error("hn_gbuf: bank %0d read with ECC disabled not returned as stored", bank);

    c_corrected_data :
    cover property (bank_valid_q4[bank] && enabled_q4[bank] && (distance_q4[bank] == 1)
        && data_error_q4[bank]);

    c_corrected_check :
    cover property (bank_valid_q4[bank] && enabled_q4[bank] && (distance_q4[bank] == 1)
        && check_error_q4[bank]);

    c_uncorrectable :
    cover property (bank_valid_q4[bank] && enabled_q4[bank] && (distance_q4[bank] == 2));

    c_disabled_error :
    cover property (bank_valid_q4[bank] && !enabled_q4[bank] && (distance_q4[bank] != 0));
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    // Check grants go only to requesters and each port to at most one bank
    logic [GB_BANKS-1:0] port_banks;

    for (genvar bank = 0; bank < GB_BANKS; bank++) begin : g_gather
      assign port_banks[bank] = bank_port_grant[bank][port];
    end

    a_one_bank :
    assert property ($onehot0(port_banks))
    else $error("hn_gbuf: port %0d granted by banks %b", port, port_banks);

    a_ready_requested :
    assert property (port_req_ready[port] |-> port_req_valid[port])
    else $error("hn_gbuf: port %0d ready without a request", port);

    // Check read response timing
    a_read_latency :
    assert property (port_read_accept[port] |-> ##(GB_READ_LATENCY) port_rsp_valid[port])
    else
      $error("hn_gbuf: port %0d read response not %0d cycles after accept", port, GB_READ_LATENCY);

    a_response_source :
    assert property (##(GB_READ_LATENCY) port_rsp_valid[port] |-> $past(
        port_read_accept[port], GB_READ_LATENCY
    ))
    else $error("hn_gbuf: port %0d response without a read", port);

    // Check each response names its word and carries that bank's decoded data and flag
    a_response_location :
    assert property (##(GB_READ_LATENCY) port_rsp_valid[port] |-> port_rsp_location[port] == $past(
        port_accept_location[port], GB_READ_LATENCY
    ))
    else $error("hn_gbuf: port %0d response names the wrong word", port);

    a_response_data :
    assert property (port_rsp_valid[port] |->
        (port_rsp_data[port] == bank_data_q4[port_rsp_location[port].bank])
        && (port_rsp_error[port] == bank_uncorrectable_q4[port_rsp_location[port].bank]))
    else $error("hn_gbuf: port %0d response data or flag not from its bank", port);

    a_error_valid :
    assert property (port_rsp_error[port] |-> port_rsp_valid[port])
    else $error("hn_gbuf: port %0d error flag without a response", port);

    a_known_request :
    assert property (!$isunknown(port_req_valid[port]))
    else $error("hn_gbuf: port %0d valid unknown", port);

    // Count the cycles in which an unchanged request was refused at an open bank. The bank
    // arbiters decide afresh every cycle in round-robin order, so such a request waits for each
    // other port at most once.
    logic refused;
    logic steady;
    logic [$clog2(PORTS+1)-1:0] refused_count_q;
    logic refused_last_q;
    hn_gb_req_t refused_req_q;

    assign refused = port_req_valid[port] && !port_req_ready[port];
    assign steady  = refused_last_q && (port_req[port] == refused_req_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        refused_count_q <= '0;
        refused_last_q  <= 1'b0;
      end else begin
        refused_last_q <= refused;
        if (!refused) begin
          refused_count_q <= '0;
        end else if (bank_open[port_accept_location[port].bank]) begin
          refused_count_q <= (steady ? refused_count_q : '0) + 1'b1;
        end else if (!steady) begin
          refused_count_q <= '0;
        end
      end
    end

    always_ff @(posedge clk) begin
      refused_req_q <= port_req[port];
    end

    a_grant_bound :
    assert property (refused_count_q < ($clog2(PORTS + 1))'(PORTS))
    else $error("hn_gbuf: port %0d refused %0d times at an open bank", port, refused_count_q);
  end

  // Check nothing is accepted during reset
  // Start at the second edge of a reset: the simulator clears a flop on an edge of the reset net, so
  // a flop that starts from a random value with the reset already low is cleared by its first clock.
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n && $past(
      !rst_n
  ) |-> port_req_ready == '0)
  else $error("hn_gbuf: request accepted during reset");

  // Check the access count matches the ports accepted a cycle earlier, the clear left out
  a_count :
  assert property (##1 gbuf_regs_access_count == ($bits(
      gbuf_regs_access_count
  ))'($countones(
      $past(port_req_valid & port_req_ready)
  )))
  else $error("hn_gbuf: access count %0d wrong", gbuf_regs_access_count);

  // Check the clear grants no port, keeps every bank in demand and ends after its last row
  a_clear_no_grant :
  assert property (gbuf_regs_clearing |-> port_req_ready == '0)
  else $error("hn_gbuf: port granted during the clear");

  a_clear_demand :
  assert property (gbuf_regs_clearing |-> gbuf_power_bank_demand == '1)
  else $error("hn_gbuf: bank demand %b during the clear", gbuf_power_bank_demand);

  a_clear_end :
  assert property ($fell(
      gbuf_regs_clearing
  ) |-> $past(
      clear_write && (clear_next_row_q == ClearLast)
  ))
  else $error("hn_gbuf: clear ended at row %0d", clear_next_row_q);

  a_clear_only_clearing :
  assert property (clear_write |-> gbuf_regs_clearing)
  else $error("hn_gbuf: clear write after the clear");

  // Check each arming is taken once, by one bank, and reported the next cycle
  a_inject_once :
  assert property ((inject_take != '0) |-> $onehot(inject_take) && !inject_blocked_q)
  else $error("hn_gbuf: injection taken twice or by two banks, %b", inject_take);

  a_inject_taken :
  assert property (##1 gbuf_regs_inject_taken == $past(inject_take != '0))
  else $error("hn_gbuf: injection taken pulse wrong");

  // Check the registered error report
  a_event :
  assert property (##1 gbuf_regs_ecc_event == $past(expected_event))
  else $error("hn_gbuf: error report %h, expected %h", gbuf_regs_ecc_event, $past(expected_event));

  c_inject_single :
  cover property ((inject_take != '0) && ($countones(expected_mask) == 1));

  c_inject_double :
  cover property ((inject_take != '0) && ($countones(expected_mask) == 2));

  c_clear_waiting :
  cover property (gbuf_regs_clearing && (port_req_valid != '0));

endmodule
