// Post-processing group of one cluster row

module hn_post_group
  import hn_pkg::*;
  import hn_post_pkg::*;
#(
    parameter int MESH_DIM = 4,
    parameter int GROUP    = 0
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           flush,
    input  logic                                           request_flush,
    input  hn_post_layer_t   [          1:0]               layer,
    input  logic             [          1:0]               layer_valid,
    input  logic             [          1:0][MESH_DIM-1:0] layer_member,
    input  logic             [          1:0]               layer_release,
    input  logic             [GB_BANK_W-1:0]               slot_count,
    // clusters of the row
    input  logic             [ MESH_DIM-1:0]               cluster_valid,
    output logic             [ MESH_DIM-1:0]               cluster_ready,
    input  hn_psum_pair_t    [ MESH_DIM-1:0]               cluster_psum,
    // buffer ports
    output logic                                           write_valid,
    input  logic                                           write_ready,
    output hn_gb_req_t                                     write_req,
    output logic                                           read_valid,
    input  logic                                           read_ready,
    output hn_gb_req_t                                     read_req,
    input  logic                                           rsp_valid,
    input  logic             [   WORD_W-1:0]               rsp_data,
    input  logic                                           rsp_error,
    input  hn_gb_location_t                                rsp_location,
    // uncorrectable words that a live layer uses
    output logic                                           ecc_valid,
    output hn_gb_ecc_fault_t                               ecc_fault,
    // layer progress per cluster
    output logic             [          1:0][MESH_DIM-1:0] layer_done
);

  localparam int READERS = 2 * MESH_DIM;
  localparam int READER_W = $clog2(READERS);

  typedef struct packed {
    logic [READER_W-1:0] reader;
    logic parity;
    hn_gb_req_t req;
  } read_slot_t;

  typedef struct packed {
    logic valid;
    logic live;
    logic parity;
    logic [READER_W-1:0] reader;
  } read_tag_t;

  // Lane pairs
  logic [MESH_DIM-1:0] param_read_valid;
  logic [MESH_DIM-1:0] param_read_ready;
  hn_gb_req_t [MESH_DIM-1:0] param_read_req;
  logic [MESH_DIM-1:0] param_read_parity;
  logic [MESH_DIM-1:0] param_rsp_valid;
  logic [MESH_DIM-1:0] param_ecc_valid;
  hn_gb_ecc_fault_t [MESH_DIM-1:0] param_ecc_fault;
  logic [MESH_DIM-1:0] residual_read_valid;
  logic [MESH_DIM-1:0] residual_read_ready;
  hn_gb_req_t [MESH_DIM-1:0] residual_read_req;
  logic [MESH_DIM-1:0] residual_read_parity;
  logic [MESH_DIM-1:0] residual_rsp_valid;
  logic [MESH_DIM-1:0] word_valid;
  logic [MESH_DIM-1:0] word_ready;
  hn_post_word_t [MESH_DIM-1:0] word;
  logic [MESH_DIM-1:0] word_accepted;
  logic word_accepted_parity;
  logic [MESH_DIM-1:0][1:0] pair_done;

  for (genvar pair = 0; pair < MESH_DIM; pair++) begin : gen_pair
    hn_post_pair u_pair (
        .clk                 (clk),
        .rst_n               (rst_n),
        .flush               (flush),
        .layer               (layer),
        .layer_valid         (layer_valid),
        .layer_member        ({layer_member[1][pair], layer_member[0][pair]}),
        .layer_release       (layer_release),
        .cluster_valid       (cluster_valid[pair]),
        .cluster_ready       (cluster_ready[pair]),
        .cluster_psum        (cluster_psum[pair]),
        .param_read_valid    (param_read_valid[pair]),
        .param_read_ready    (param_read_ready[pair]),
        .param_read_req      (param_read_req[pair]),
        .param_read_parity   (param_read_parity[pair]),
        .param_rsp_valid     (param_rsp_valid[pair]),
        .param_ecc_valid     (param_ecc_valid[pair]),
        .param_ecc_fault     (param_ecc_fault[pair]),
        .residual_read_valid (residual_read_valid[pair]),
        .residual_read_ready (residual_read_ready[pair]),
        .residual_read_req   (residual_read_req[pair]),
        .residual_read_parity(residual_read_parity[pair]),
        .residual_rsp_valid  (residual_rsp_valid[pair]),
        .rsp_data            (rsp_data),
        .rsp_error           (rsp_error),
        .rsp_location        (rsp_location),
        .word_valid          (word_valid[pair]),
        .word_ready          (word_ready[pair]),
        .word                (word[pair]),
        .word_accepted       (word_accepted[pair]),
        .word_accepted_parity(word_accepted_parity),
        .layer_done          (pair_done[pair])
    );

    assign layer_done[0][pair] = pair_done[pair][0];
    assign layer_done[1][pair] = pair_done[pair][1];
  end

  // Arbitrate the read port, parameter fill of pair j at 2j, residual of pair j at 2j+1
  logic [READERS-1:0] reader_valid;
  logic [READERS-1:0] reader_grant;
  logic read_slot_ready;
  logic read_slot_valid;
  logic read_slot_take;
  read_slot_t read_slot_in;
  read_slot_t read_slot_out;

  for (genvar pair = 0; pair < MESH_DIM; pair++) begin : gen_reader
    assign reader_valid[2*pair] = param_read_valid[pair];
    assign reader_valid[2*pair+1] = residual_read_valid[pair];
    assign param_read_ready[pair] = reader_grant[2*pair] & read_slot_ready & ~flush;
    assign residual_read_ready[pair] = reader_grant[2*pair+1] & read_slot_ready & ~flush;
  end

  assign read_slot_take = (reader_valid != '0) & read_slot_ready & ~flush;

  hn_rr_arb #(
      .N(READERS)
  ) u_read_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (reader_valid),
      .advance(read_slot_take),
      .grant  (reader_grant)
  );

  always_comb begin
    read_slot_in = '0;
    for (int pair = 0; pair < MESH_DIM; pair++) begin
      if (reader_grant[2*pair]) begin
        read_slot_in.reader = READER_W'(2 * pair);
        read_slot_in.parity = param_read_parity[pair];
        read_slot_in.req = param_read_req[pair];
      end
      if (reader_grant[2*pair+1]) begin
        read_slot_in.reader = READER_W'(2 * pair + 1);
        read_slot_in.parity = residual_read_parity[pair];
        read_slot_in.req = residual_read_req[pair];
      end
    end
  end

  hn_pointer_skid #(
      .WIDTH($bits(read_slot_t))
  ) u_read_slot (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (read_slot_take),
      .in_ready (read_slot_ready),
      .in_data  (read_slot_in),
      .out_valid(read_slot_valid),
      .out_ready(read_ready | flush),
      .out_data (read_slot_out)
  );

  assign read_valid = read_slot_valid & ~request_flush;
  assign read_req   = read_slot_out.req;

  // Follow each accepted read until its data returns
  read_tag_t [GB_READ_LATENCY-1:0] read_tag_q;
  read_tag_t read_tag_in;
  read_tag_t read_tag_out;
  logic read_tag_valid_unused;

  assign read_tag_in.valid = read_valid & read_ready;
  assign read_tag_in.live = 1'b1;
  assign read_tag_in.parity = read_slot_out.parity;
  assign read_tag_in.reader = read_slot_out.reader;
  assign read_tag_out = read_tag_q[GB_READ_LATENCY-1];
  assign read_tag_valid_unused = read_tag_out.valid;

  // A flush keeps the tags moving but marks their data for dropping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_tag_q <= '0;
    end else begin
      for (int stage = 0; stage < GB_READ_LATENCY; stage++) begin
        read_tag_q[stage] <= (stage == 0) ? read_tag_in : read_tag_q[stage-1];
        if (flush) begin
          read_tag_q[stage].live <= 1'b0;
        end
      end
    end
  end

  for (genvar pair = 0; pair < MESH_DIM; pair++) begin : gen_response
    assign param_rsp_valid[pair] = rsp_valid & read_tag_out.live & ~flush
        & (read_tag_out.reader == READER_W'(2 * pair));
    assign residual_rsp_valid[pair] = rsp_valid & read_tag_out.live & ~flush
        & (read_tag_out.reader == READER_W'(2 * pair + 1));
  end

  // Report a flagged residual word as it arrives, or a parameter fill that ends with one. Both
  // answer the group's single read of the cycle, so at most one of them reports.
  logic residual_ecc;

  assign residual_ecc = rsp_valid & rsp_error & read_tag_out.live & ~flush & read_tag_out.reader[0];

  always_comb begin
    ecc_valid = residual_ecc | (param_ecc_valid != '0);
    ecc_fault.layer_parity = read_tag_out.parity;
    ecc_fault.location = rsp_location;
    for (int pair = 0; pair < MESH_DIM; pair++) begin
      if (param_ecc_valid[pair]) begin
        ecc_fault = param_ecc_fault[pair];
      end
    end
  end

  // Write port
  hn_post_write_port #(
      .MESH_DIM(MESH_DIM),
      .GROUP   (GROUP)
  ) u_write_port (
      .clk                 (clk),
      .rst_n               (rst_n),
      .flush               (flush),
      .request_flush       (request_flush),
      .layer               (layer),
      .slot_count          (slot_count),
      .word_valid          (word_valid),
      .word_ready          (word_ready),
      .word                (word),
      .word_accepted       (word_accepted),
      .word_accepted_parity(word_accepted_parity),
      .write_valid         (write_valid),
      .write_ready         (write_ready),
      .write_req           (write_req)
  );

endmodule
