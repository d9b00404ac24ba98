// Cluster walk of the mapping checks

module hn_cmd_cluster_walk #(
    parameter int COUNT   = 16,
    parameter int INDEX_W = $clog2(COUNT + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic start,
    input logic advance,

    output logic               walking,
    output logic [INDEX_W-1:0] index,
    output logic               last
);

  typedef enum logic {
    WALK_IDLE,
    WALK_BUSY
  } walk_state_e;

  walk_state_e state_q;
  logic [INDEX_W-1:0] index_q;

  assign walking = (state_q == WALK_BUSY);
  assign index = index_q;
  assign last = (index_q == INDEX_W'(COUNT - 1));

  // Step to the next item on each advance, and stop after the last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WALK_IDLE;
      index_q <= '0;
    end else if (clear) begin
      state_q <= WALK_IDLE;
      index_q <= '0;
    end else begin
      case (state_q)
        WALK_IDLE: begin
          if (start) begin
            state_q <= WALK_BUSY;
            index_q <= '0;
          end
        end
        WALK_BUSY: begin
          if (advance && last) begin
            state_q <= WALK_IDLE;
            index_q <= '0;
          end else if (advance) begin
            index_q <= index_q + 1'b1;
          end
        end
      endcase
    end
  end

endmodule
