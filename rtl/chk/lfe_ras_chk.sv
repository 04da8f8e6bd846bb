// Bound checker for the return-address stack.
`include "lfe_defs.vh"

module lfe_ras_chk (
    input logic clk,
    input logic rst_n,

    input logic [`LFE_RAS_DEPTH_W-1:0] top_depth,
    input logic [       `LFE_VA_W-1:0] top_addr,
    input logic                        adv_valid,
    input logic                        adv_pair,
    input logic [ `LFE_RAS_PCNT_W-1:0] adv_pcnt,
    input logic [   `LFE_RAS_OP_W-1:0] adv_op,
    input logic                        ovr_valid,
    input logic                        p1b_ovr_valid,
    input logic                        rep_valid,
    input logic [ `LFE_RAS_PCNT_W-1:0] rep_pcnt,
    input logic                        commit_valid,
    input logic                        commit2_valid,

    input logic [6:0] alloc_ptr_reg,
    input logic [6:0] commit_ptr_reg,
    input logic [63:0] alloc_below_reg,
    input logic [63:0] commit_above_reg,
    input logic [6:0] rst_ptr,
    input logic [6:0] p1_ptr_reg,
    input logic [6:0] p1b_ptr_reg,
    input logic [1:0] commit_count_reg,
    input logic       p1_first_reg,
    input logic       p1_pair_reg,
    input logic       p1b_first_reg,
    input logic       p1_write,
    input logic       p1b_write,
    input logic [1:0] adv_len,
    input logic [1:0] rep_len,
    input logic [1:0] p1_len,
    input logic [1:0] p1b_len,
    input logic [1:0] commit_len,
    input logic [1:0] commit2_len,

    input logic [`LFE_RAS_DEPTH_W-1:0] depth_reg,
    input logic [ `LFE_VA_W-2+9:0] top_reg,
    input logic [ `LFE_VA_W-2+9:0] below_raw,
    input logic [ `LFE_VA_W-2+9:0] p1b_top_reg,
    input logic [ `LFE_VA_W-2+9:0] p1b_below_reg,
    input logic [ `LFE_VA_W-2+9:0] p1b_deep_reg,
    input logic [ `LFE_VA_W-2+9:0] rst_top,
    input logic [ `LFE_VA_W-2+9:0] rst_below_value,
    input logic [          64*2-1:0] entry_len,
    input logic [        64*3*5-1:0] entry_slot,
    input logic [64*3*(`LFE_VA_W-1+9)-1:0] entry_addr,
    input logic [       `LFE_VA_W-2:0] stack_reg [32]
);

  // CHECK ENABLE
  // The checks are off until rst_n has also been high at a falling edge. The edge that ends a
  // reset samples the reset cycle, and a simulator that reads rst_n after that edge finds it high.
  logic live_reg = 1'b0;
  logic live;

  always @(negedge clk) live_reg <= rst_n;

  assign live = rst_n && live_reg;

  localparam int ENTRIES = 64;
  localparam int PUSHES = 3;
  localparam int ADDR_W = `LFE_VA_W - 1;
  localparam int VAL_W = ADDR_W + 9;  // tagged value: {pending, entry, push, address}

  // Youngest live push to a slot of the current state, else the commit stack's slot, with the
  // placeholder tag that the buffer holds for it.
  function automatic logic [VAL_W-1:0] searched(input logic [4:0] slot);
    logic [VAL_W-1:0] value;
    logic found;
    value = {9'd0, stack_reg[slot]};
    found = 1'b0;
    for (int k = 0; k < ENTRIES; k++) begin
      logic [5:0] idx;
      idx = 6'(alloc_ptr_reg - 7'(k + 1));
      if (!found && 7'(k) < 7'(alloc_ptr_reg - commit_ptr_reg)) begin
        for (int j = PUSHES - 1; j >= 0; j--) begin
          if (!found && j < int'(entry_len[idx*2+:2]) && entry_slot[(idx*PUSHES+j)*5+:5] == slot)
          begin
            found = 1'b1;
            value = entry_addr[(idx*PUSHES+j)*VAL_W+:VAL_W];
          end
        end
      end
    end
    return value;
  endfunction

  logic [VAL_W-1:0] searched_top;
  logic [VAL_W-1:0] searched_below;
  assign searched_top   = (depth_reg == 0) ? '0 : searched(5'(depth_reg - 1));
  assign searched_below = searched(5'(depth_reg - 2));

  logic [6:0] live_count;
  logic [6:0] rst_count;
  logic [6:0] p1_count;
  logic [6:0] p1b_count;
  assign live_count = alloc_ptr_reg - commit_ptr_reg;
  assign rst_count  = rst_ptr - commit_ptr_reg;
  assign p1_count   = p1_ptr_reg - commit_ptr_reg;
  assign p1b_count  = p1b_ptr_reg - commit_ptr_reg;

  // BUFFER POINTERS
  a_live_bound :
  assert property (@(posedge clk) disable iff (!live) live_count <= 7'(ENTRIES))
  else $error("ras: %0d live buffer entries, or commit passed allocation", live_count);

  // The buffer takes one entry per pushing block, and at most 48 FTQ blocks, the blocks in P1,
  // the second-block read stage and P1B, and four commits on their way to the buffer hold one
  // (the proof ras_buffer).
  a_buffer_room :
  assert property (@(posedge clk) disable iff (!live) live_count < 7'(ENTRIES))
  else $error("ras: the speculative buffer is full, %0d live entries", live_count);

  a_restore_range :
  assert property (@(posedge clk) disable iff (!live) rep_valid |-> rst_count <= live_count)
  else $error("ras: restore names buffer entries that were never allocated");

  a_alloc_room :
  assert property (@(posedge clk) disable iff (!live)
      adv_valid && !rep_valid && !ovr_valid && !p1b_ovr_valid && adv_len != 0 |->
      live_count < 7'(ENTRIES))
  else $error("ras: an advance overwrites a live buffer entry");

  a_repair_room :
  assert property (@(posedge clk) disable iff (!live)
      rep_valid && rep_len != 0 |-> rst_count < 7'(ENTRIES))
  else $error("ras: a repair writes past the live buffer");

  a_p1_entry :
  assert property (@(posedge clk) disable iff (!live)
      p1_write |-> (ovr_valid ? p1_count <= live_count : p1_count < live_count))
  else $error("ras: P1 writes an entry that its block does not hold");

  a_p1b_entry :
  assert property (@(posedge clk) disable iff (!live)
      p1b_write |-> (p1b_ovr_valid ? p1b_count <= live_count : p1b_count < live_count))
  else $error("ras: P1B writes an entry that its block does not hold");

  // The first block of a pair has no action, so it shares its entry index with the second.
  a_pair_entry :
  assert property (@(posedge clk) disable iff (!live)
      p1b_first_reg && p1_first_reg |-> p1_count >= p1b_count)
  else $error("ras: the block in P1 starts below the pair's second block in P1B");

  // The range masks follow their pointers.
  function automatic logic [ENTRIES-1:0] below_index(input logic [5:0] index);
    for (int k = 0; k < ENTRIES; k++) below_index[k] = k < int'(index);
  endfunction

  a_alloc_mask :
  assert property (@(posedge clk) disable iff (!live)
      alloc_below_reg == below_index(alloc_ptr_reg[5:0]))
  else $error("ras: allocation mask differs from the allocation pointer");

  a_commit_mask :
  assert property (@(posedge clk) disable iff (!live)
      commit_above_reg == ~below_index(commit_ptr_reg[5:0]))
  else $error("ras: commit mask differs from the commit pointer");

  a_commit_live :
  assert property (@(posedge clk) disable iff (!live)
      commit_count_reg != 0 |-> live_count >= 7'(commit_count_reg))
  else $error("ras: commit of a push that the buffer does not hold");

  // OVERRIDES
  a_override_first :
  assert property (@(posedge clk) disable iff (!live) ovr_valid |-> p1_first_reg)
  else $error("ras: override after the block's first P1 cycle");

  a_p1b_override_first :
  assert property (@(posedge clk) disable iff (!live) p1b_ovr_valid |-> p1b_first_reg)
  else $error("ras: P1B override without a second block in its first P1B cycle");

  // EXACTNESS
  // The state and the buffer agree slot by slot, placeholders included.
  a_top_search :
  assert property (@(posedge clk) disable iff (!live) top_reg == searched_top)
  else $error("ras: top register %h differs from the searched top %h", top_reg, searched_top);

  a_below_search :
  assert property (@(posedge clk) disable iff (!live)
      depth_reg >= 2 |-> below_raw == searched_below)
  else $error("ras: slot below the top %h differs from the searched %h", below_raw,
              searched_below);

  a_empty_top :
  assert property (@(posedge clk) disable iff (!live) top_depth == 0 |-> top_addr == 0)
  else $error("ras: empty stack with a non-zero top");

  // Placeholders never outlive the check that writes them, so a restored state and the start
  // state of a second block hold none.
  a_restore_known :
  assert property (@(posedge clk) disable iff (!live)
      rep_valid |-> !rst_top[VAL_W-1] && !rst_below_value[VAL_W-1])
  else $error("ras: a repair restores a placeholder");

  a_p1b_start_known :
  assert property (@(posedge clk) disable iff (!live)
      p1b_first_reg |-> !p1b_top_reg[VAL_W-1] && !p1b_below_reg[VAL_W-1] &&
                        (p1b_deep_reg[VAL_W-1] == 1'b0))
  else $error("ras: the start state of the block in P1B holds a placeholder");

  // COVERAGE
  c_push_saturated :
  cover property (@(posedge clk) disable iff (!live) adv_valid && adv_len != 0 && top_depth == 63);
  c_pop_empty :
  cover property (@(posedge clk) disable iff (!live)
      adv_valid && adv_op == `LFE_RAS_POP && top_depth == 0);
  c_multi_push :
  cover property (@(posedge clk) disable iff (!live) adv_valid && adv_len > 1);
  c_own_return :
  cover property (@(posedge clk) disable iff (!live)
      adv_valid && adv_pcnt != 0 && adv_op == `LFE_RAS_POP);
  c_repair_own_pushes :
  cover property (@(posedge clk) disable iff (!live) rep_valid && rep_pcnt != 0);
  c_commit_multi :
  cover property (@(posedge clk) disable iff (!live) commit_count_reg != 0 && commit_len > 1);
  c_commit_two :
  cover property (@(posedge clk) disable iff (!live) commit_valid && commit2_valid);
  c_commit_two_multi :
  cover property (@(posedge clk) disable iff (!live)
      commit_count_reg == 2 && commit_len > 1 && commit2_len > 1);
  c_restore_commit :
  cover property (@(posedge clk) disable iff (!live) rep_valid && commit_valid);
  c_repair_full_buffer :
  cover property (@(posedge clk) disable iff (!live) rep_valid && live_count == 7'(ENTRIES));
  c_deep_return :
  cover property (@(posedge clk) disable iff (!live)
      adv_valid && adv_op == `LFE_RAS_POP && top_depth > 32);
  c_pair :
  cover property (@(posedge clk) disable iff (!live) adv_valid && adv_pair && adv_len != 0);
  c_six_pushes :
  cover property (@(posedge clk) disable iff (!live)
      p1_write && p1b_write && p1_len == 3 && p1b_len == 3);
  c_p1b_override :
  cover property (@(posedge clk) disable iff (!live) p1b_ovr_valid && ovr_valid);
  c_top_bypass :
  cover property (@(posedge clk) disable iff (!live)
      p1b_first_reg && top_reg[VAL_W-1] && top_reg[VAL_W-2-:6] == p1b_ptr_reg[5:0]);
  c_pair_first_override :
  cover property (@(posedge clk) disable iff (!live) ovr_valid && p1_pair_reg);

endmodule
