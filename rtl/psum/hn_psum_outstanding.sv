// Psum skid counts and entry drain

module hn_psum_outstanding
  import hn_psum_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             flush,
    input  logic                             load,
    input  logic                             load_entry,
    input  logic                             accept,
    input  logic                             accept_entry,
    input  logic [MESH_DIM-1:0][ENTRIES-1:0] stream_drained,
    output logic [ ENTRIES-1:0]              drained
);

  logic [ENTRIES-1:0][1:0] count_q;

  // Count the requests of each entry that wait in the skid
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_entry
    logic entry_load;
    logic entry_accept;

    assign entry_load   = load & (load_entry == 1'(entry));
    assign entry_accept = accept & (accept_entry == 1'(entry));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[entry] <= '0;
      end else if (flush) begin
        count_q[entry] <= '0;
      end else if (entry_load != entry_accept) begin
        count_q[entry] <= entry_load ? count_q[entry] + 1'b1 : count_q[entry] - 1'b1;
      end
    end
  end

  // Drained once every stream has left the entry and the buffer took its last request
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      drained[entry] = (count_q[entry] == '0);
      for (int stream = 0; stream < MESH_DIM; stream++) begin
        drained[entry] &= stream_drained[stream][entry];
      end
    end
  end

endmodule
