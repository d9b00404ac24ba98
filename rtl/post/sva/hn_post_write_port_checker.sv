// Post-processing write port checker

module hn_post_write_port_checker
  import hn_pkg::*;
#(
    parameter int MESH_DIM = 4,
    parameter int WIDTH    = 8
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            flush,
    input logic [ GB_BANKS-1:0]            queue_push,
    input logic [ GB_BANKS-1:0]            queue_ready,
    input logic [    WIDTH-1:0]            push_word,
    input logic [ GB_BANKS-1:0]            queue_pop,
    input logic [ GB_BANKS-1:0]            queue_valid,
    input logic [ GB_BANKS-1:0][WIDTH-1:0] queue_head,
    input logic [GB_BANK_W-1:0]            slot_bank,
    input logic [ GB_BANKS-1:0]            queue_pick,
    input logic                            request_load,
    input logic                            request_valid_q,
    input logic                            write_valid,
    input logic                            write_ready,
    input logic [ MESH_DIM-1:0]            word_valid,
    input logic [ MESH_DIM-1:0]            word_ready,
    input logic [ MESH_DIM-1:0]            word_accepted
);

  localparam int Depth = 2;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Model each bank queue
  logic [GB_BANKS-1:0][Depth-1:0][WIDTH-1:0] model_word_q;
  logic [GB_BANKS-1:0][1:0] model_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
    end else if (flush) begin
      model_count_q <= '0;
    end else begin
      for (int bank = 0; bank < GB_BANKS; bank++) begin
        logic [Depth-1:0][WIDTH-1:0] words;
        logic [1:0] count;
        words = model_word_q[bank];
        count = model_count_q[bank];
        if (queue_pop[bank] && count != '0) begin
          words[0] = words[1];
          count = count - 1'b1;
        end
        if (queue_push[bank] && count != 2'(Depth)) begin
          words[count[0]] = push_word;
          count = count + 1'b1;
        end
        model_word_q[bank]  <= words;
        model_count_q[bank] <= count;
      end
    end
  end

  for (genvar bank = 0; bank < GB_BANKS; bank++) begin : gen_queue
    // Check no push into a full queue and no pop from an empty one
    a_push_room :
    assert property (queue_push[bank] |-> queue_ready[bank])
    else $error("hn_post_write_port: push into full bank queue %0d", bank);

    a_pop_held :
    assert property (queue_pop[bank] |-> queue_valid[bank])
    else $error("hn_post_write_port: pop from empty bank queue %0d", bank);

    // Check the queue agrees with its model in level and order
    a_level :
    assert property (queue_valid[bank] == (model_count_q[bank] != '0)
        && queue_ready[bank] == (model_count_q[bank] != 2'(Depth)))
    else $error("hn_post_write_port: bank queue %0d level differs from its model", bank);

    a_order :
    assert property (queue_valid[bank] |-> queue_head[bank] == model_word_q[bank][0])
    else $error("hn_post_write_port: bank queue %0d offers a word out of order", bank);

    c_full :
    cover property (model_count_q[bank] == 2'(Depth) && queue_pop[bank]);
  end

  // Check one word enters and one leaves the queues a cycle
  a_one_push :
  assert property ($onehot0(queue_push))
  else $error("hn_post_write_port: two pushes in one cycle");

  a_one_pop :
  assert property ($onehot0(queue_pop) && ((queue_pop != '0) == request_load))
  else $error("hn_post_write_port: pop does not match the request load");

  a_one_take :
  assert property ($onehot0(word_ready) && ((word_ready & ~word_valid) == '0))
  else $error("hn_post_write_port: packer ready without one granted word");

  // Check the slot bank's queue is preferred
  a_slot_first :
  assert property (request_load && queue_valid[slot_bank] |-> queue_pick[slot_bank])
  else $error("hn_post_write_port: slot bank %0d held a word but another was picked", slot_bank);

  a_pick_held :
  assert property (request_load |-> $onehot(queue_pick) && ((queue_pick & ~queue_valid) == '0))
  else $error("hn_post_write_port: picked an empty queue");

  // Check every accepted write reports to exactly one packer
  a_accept_report :
  assert property ((word_accepted != '0) == (write_valid && write_ready) && $onehot0(word_accepted))
  else $error("hn_post_write_port: accepted write not reported to one packer");

  // Check a flush leaves no queued word and no request
  a_flush_empty :
  assert property (flush |=> (queue_valid == '0) && !request_valid_q)
  else $error("hn_post_write_port: word left after a flush");

  c_refused :
  cover property (write_valid && !write_ready ##1 write_valid && write_ready);

  c_fallback :
  cover property (request_load && !queue_valid[slot_bank]);

endmodule
