// Bound checker for the indirect target table.
`include "lfe_defs.vh"

module lfe_itt_chk (
    input logic clk,
    input logic rst_n,

    input logic trn_valid,
    input logic req_valid_reg,
    input logic trn_drop_event,

    input logic       rd_grant,
    input logic       rd_hazard,
    input logic       mod_valid_reg,
    input logic       new_write,
    input logic [3:0] old_match,
    input logic [1:0] wbuf_valid_reg,
    input logic       wbuf_head_reg,
    input logic       wbuf_tail_reg,
    input logic [2:0] q_count_reg
);

  // CHECK ENABLE
  // The checks are off until rst_n has also been high at a falling edge. The edge that ends a
  // reset samples the reset cycle, and a simulator that reads rst_n after that edge finds it high.
  logic live_reg = 1'b0;
  logic live;

  always @(negedge clk) live_reg <= rst_n;

  assign live = rst_n && live_reg;

  localparam int QUEUE = 4;

  // UPDATE PIPELINE
  a_wbuf_room :
  assert property (@(posedge clk) disable iff (!live)
      mod_valid_reg && new_write |-> !(&wbuf_valid_reg))
  else $error("itt: updated entry with no room in the write buffer");

  // The oldest entry waits at the head, and the tail is the free slot whenever one is free.
  a_wbuf_order :
  assert property (@(posedge clk) disable iff (!live)
      (wbuf_valid_reg == 2'b00 || wbuf_valid_reg == 2'b11) ? wbuf_head_reg == wbuf_tail_reg :
      wbuf_valid_reg[wbuf_head_reg] && wbuf_tail_reg != wbuf_head_reg)
  else $error("itt: write buffer head is not its oldest entry");

  a_one_way :
  assert property (@(posedge clk) disable iff (!live) mod_valid_reg |-> $onehot0(old_match))
  else $error("itt: two ways of a set hold the same tag");

  a_read_order :
  assert property (@(posedge clk) disable iff (!live) rd_grant |-> !rd_hazard)
  else $error("itt: entry read while an older update of it is pending");

  // TRAINING QUEUE
  a_request :
  assert property (@(posedge clk) disable iff (!live) trn_valid |=> req_valid_reg)
  else $error("itt: committed jalr exit not registered");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!live) q_count_reg <= QUEUE)
  else $error("itt: training queue over %0d", QUEUE);

  a_drop_full :
  assert property (@(posedge clk) disable iff (!live)
      trn_drop_event |-> req_valid_reg && q_count_reg == QUEUE)
  else $error("itt: training dropped with room in the queue");

  // COVERAGE
  c_hazard_wait :
  cover property (@(posedge clk) disable iff (!live) q_count_reg != 0 && rd_hazard);
  c_drop :
  cover property (@(posedge clk) disable iff (!live) trn_drop_event);

endmodule
