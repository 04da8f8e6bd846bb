// Bound checker for the return-address stack.
`include "lfe_defs.vh"

module lfe_ras_chk (
    input logic clk,
    input logic rst_n,

    input logic [       `LFE_VA_W-1:0] top_addr,
    input logic [`LFE_RAS_DEPTH_W-1:0] top_depth,
    input logic                        restore_valid,
    input logic                        act_valid,
    input logic [                 1:0] act_op,
    input logic                        commit_valid,
    input logic [                 1:0] commit_op,

    input logic [6:0] alloc_ptr_reg,
    input logic [6:0] commit_ptr_reg,
    input logic [6:0] base_ptr,
    input logic       act_push,
    input logic       commit_push,

    input logic [`LFE_RAS_DEPTH_W-1:0] depth_reg,
    input logic [       `LFE_VA_W-2:0] top_reg,
    input logic [64*(`LFE_VA_W-1)-1:0] entry_addr,
    input logic [            64*5-1:0] entry_slot,
    input logic [       `LFE_VA_W-2:0] stack_reg [32]
);

  localparam int ENTRIES = 64;
  localparam int ADDR_W = `LFE_VA_W - 1;

  // The top register stands in for a search of the current state, so it must equal the
  // youngest live writer of the top slot, or the commit stack's slot.
  logic [ADDR_W-1:0] searched_top;
  always_comb begin
    logic [4:0] top_slot;
    logic       found;
    top_slot     = 5'(depth_reg - 1);
    found        = 1'b0;
    searched_top = stack_reg[top_slot];
    for (int k = 0; k < ENTRIES; k++) begin
      logic [5:0] idx;
      idx = 6'(alloc_ptr_reg - 7'(k + 1));
      if (!found && 7'(k) < 7'(alloc_ptr_reg - commit_ptr_reg) &&
          entry_slot[idx*5+:5] == top_slot) begin
        found        = 1'b1;
        searched_top = entry_addr[idx*ADDR_W+:ADDR_W];
      end
    end
    if (depth_reg == 0) searched_top = '0;
  end

  logic [6:0] live_count;
  logic [6:0] base_count;
  assign live_count = alloc_ptr_reg - commit_ptr_reg;
  assign base_count = base_ptr - commit_ptr_reg;

  // BUFFER POINTERS
  a_live_bound :
  assert property (@(posedge clk) disable iff (!rst_n) live_count <= ENTRIES)
  else $error("ras: %0d live buffer entries, or commit passed allocation", live_count);

  a_restore_range :
  assert property (@(posedge clk) disable iff (!rst_n) restore_valid |-> base_count <= live_count)
  else $error("ras: restore names buffer entries that were never allocated");

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) act_push |-> base_count < ENTRIES)
  else $error("ras: push into a full speculative buffer");

  // TOP
  a_top_search :
  assert property (@(posedge clk) disable iff (!rst_n) top_reg == searched_top)
  else $error("ras: top register %h differs from the searched top %h", top_reg, searched_top);

  a_empty_top :
  assert property (@(posedge clk) disable iff (!rst_n) top_depth == 0 |-> top_addr == 0)
  else $error("ras: empty stack with a non-zero top");

  // COVERAGE
  c_push_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) act_push && !restore_valid && top_depth == 63);
  c_pop_empty :
  cover property (@(posedge clk) disable iff (!rst_n)
      act_valid && act_op == 2'd2 && !restore_valid && top_depth == 0);
  c_restore_action :
  cover property (@(posedge clk) disable iff (!rst_n) restore_valid && act_valid);
  c_restore_commit :
  cover property (@(posedge clk) disable iff (!rst_n) restore_valid && commit_valid);
  c_deep_return :
  cover property (@(posedge clk) disable iff (!rst_n)
      act_valid && act_op == 2'd2 && top_depth > 32);
  c_commit_pop_push :
  cover property (@(posedge clk) disable iff (!rst_n) commit_valid && commit_op == 2'd3);

endmodule
