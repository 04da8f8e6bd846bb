// Bound checker for the prediction stages.
`include "lfe_defs.vh"

module lfe_npc_chk (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         rep_valid,
    input wire [        `LFE_VA_W-1:0] rep_target,
    input wire [       `LFE_BLK_W-1:0] rep_blk,
    input wire                         ftq_wr_valid,
    input wire                         ftq_wr_ready,
    input wire [       `LFE_BLK_W-1:0] ftq_wr_blk,
    input wire                         ftq_wr2_valid,
    input wire                         ftq_wr2_ready,
    input wire [       `LFE_BLK_W-1:0] ftq_wr2_blk,
    input wire                         p1_fire,
    input wire                         p1b_fire,
    input wire                         p1b_valid_reg,
    input wire                         br_valid_reg,
    input wire                         p1b_ovr,
    input wire                         p1b_cut,
    input wire                         late_cut,
    input wire                         pair_go,
    input wire                         advb,
    input wire                         p0_valid_reg,
    input wire                         p0_read_reg,
    input wire                         p1_valid_reg,
    input wire [ `LFE_GHIST_PTR_W-1:0] ghist_ptr_reg,
    input wire [`LFE_UBTB_ENTRIES-1:0] ubtb_hit,
    input wire [`LFE_UBTB_ENTRIES-1:0] train_hit,
    input wire                         train_en,
    input wire                         blk_kept,
    input wire                         ubtb_confirm,
    input wire                         override,
    input wire                         lk_valid,
    input wire                         lk_prio,
    input wire                         lk_ready_all,
    input wire                         adv
);

  // CHECK ENABLE
  // The checks are off until rst_n has also been high at a falling edge. The edge that ends a
  // reset samples the reset cycle, and a simulator that reads rst_n after that edge finds it high.
  logic live_reg = 1'b0;
  logic live;

  always @(negedge clk) live_reg <= rst_n;

  assign live = rst_n && live_reg;

  localparam int HPTR_W = `LFE_GHIST_PTR_W;
  localparam int XRECS = `LFE_XRECS;
  localparam int XREC_W = `LFE_XREC_W;

  logic started_reg;  // a redirect has been applied since reset
  logic chain_valid_reg;  // a block has been written since the last repair
  logic [`LFE_VA_W-1:0] chain_next_reg;
  logic [HPTR_W-1:0] chain_hptr_reg;

  wire ftq_fire = ftq_wr_valid && ftq_wr_ready;
  wire ftq_fire2 = ftq_wr2_valid && ftq_wr2_ready;
  wire [`LFE_VA_W-1:0] wr2_start = ftq_wr2_blk[`LFE_BLK_START_LSB+:`LFE_VA_W];
  wire [`LFE_VA_W-1:0] wr2_next = ftq_wr2_blk[`LFE_BLK_NEXT_LSB+:`LFE_VA_W];
  wire [HPTR_W-1:0] wr2_hptr = ftq_wr2_blk[`LFE_BLK_HPTR_LSB+:HPTR_W];
  wire [`LFE_BLK_HCNT_W-1:0] wr2_count = ftq_wr2_blk[`LFE_BLK_HCNT_LSB+:`LFE_BLK_HCNT_W];
  wire wr_trace = ftq_wr_blk[`LFE_BLK_TRACE_BIT];
  wire [`LFE_HOFF_W-1:0] wr_end = ftq_wr_blk[`LFE_BLK_END_LSB+:`LFE_HOFF_W];
  wire [3:0] wr_start_half = ftq_wr_blk[`LFE_BLK_START_LSB+1+:4];
  wire [`LFE_VA_W-1:0] wr_start = ftq_wr_blk[`LFE_BLK_START_LSB+:`LFE_VA_W];
  wire [`LFE_VA_W-1:0] wr_next = ftq_wr_blk[`LFE_BLK_NEXT_LSB+:`LFE_VA_W];
  wire [HPTR_W-1:0] wr_hptr = ftq_wr_blk[`LFE_BLK_HPTR_LSB+:HPTR_W];
  wire [`LFE_BLK_HCNT_W-1:0] wr_count = ftq_wr_blk[`LFE_BLK_HCNT_LSB+:`LFE_BLK_HCNT_W];
  wire [HPTR_W-1:0] wr_hptr_after = wr_hptr + HPTR_W'({wr_count, 1'b0});
  wire [`LFE_TC_LEN_W-1:0] wr_tlen = ftq_wr_blk[`LFE_BLK_TLEN_LSB+:`LFE_TC_LEN_W];
  wire [XRECS*XREC_W-1:0] wr_xrec = ftq_wr_blk[`LFE_BLK_XREC_LSB+:XRECS*XREC_W];

  // RESTART AFTER A TRAINED REPAIR
  // The micro-BTB's block of a repair that restarts at its own start, kept until the first
  // block is written.
  wire [`LFE_VA_W-1:0] rep_start = rep_blk[`LFE_BLK_START_LSB+:`LFE_VA_W];
  wire [`LFE_HOFF_W-1:0] rep_end = rep_blk[`LFE_BLK_END_LSB+:`LFE_HOFF_W];
  wire [`LFE_XFER_W-1:0] rep_kind = rep_blk[`LFE_BLK_KIND_LSB+:`LFE_XFER_W];
  wire [`LFE_XFER_W-1:0] wr_kind = ftq_wr_blk[`LFE_BLK_KIND_LSB+:`LFE_XFER_W];
  wire wr_taken = ftq_wr_blk[`LFE_BLK_TAKEN_BIT];

  logic fixed_valid_reg;
  logic [`LFE_VA_W-1:0] fixed_start_reg;
  logic [`LFE_HOFF_W-1:0] fixed_end_reg;
  logic [`LFE_XFER_W-1:0] fixed_kind_reg;
  logic fixed_taken_reg;
  logic [`LFE_VA_W-1:0] fixed_next_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fixed_valid_reg <= 1'b0;
    end else if (rep_valid) begin
      fixed_valid_reg <= train_en && (rep_start == rep_target);
      fixed_start_reg <= rep_start;
      fixed_end_reg   <= rep_end;
      fixed_kind_reg  <= rep_kind;
      fixed_taken_reg <= rep_blk[`LFE_BLK_TAKEN_BIT];
      fixed_next_reg  <= rep_blk[`LFE_BLK_NEXT_LSB+:`LFE_VA_W];
    end else if (ftq_fire) begin
      fixed_valid_reg <= 1'b0;
    end
  end

  wire fixed_due = fixed_valid_reg && ftq_fire && !rep_valid && !wr_trace &&
      (wr_start == fixed_start_reg);
  wire fixed_open = (fixed_kind_reg == `LFE_XFER_NONE) || (fixed_kind_reg == `LFE_XFER_COND);
  wire fixed_jump = (fixed_kind_reg == `LFE_XFER_JAL) || (fixed_kind_reg == `LFE_XFER_CALL);

  always_ff @(posedge clk) begin
    if (!rst_n) started_reg <= 1'b0;
    else if (rep_valid) started_reg <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || rep_valid) begin
      chain_valid_reg <= 1'b0;
    end else if (ftq_fire2) begin
      chain_valid_reg <= 1'b1;
      chain_next_reg  <= wr2_next;
      chain_hptr_reg  <= wr2_hptr + HPTR_W'({wr2_count, 1'b0});
    end else if (ftq_fire) begin
      chain_valid_reg <= 1'b1;
      chain_next_reg  <= wr_next;
      chain_hptr_reg  <= wr_hptr_after;
    end
  end

  // Valid records of a block are in program order.
  function automatic logic records_ordered(input logic [XRECS*XREC_W-1:0] xrec);
    int last = -1;
    for (int r = 0; r < XRECS; r++) begin
      if (xrec[r*XREC_W+`LFE_XREC_VALID_BIT]) begin
        if (int'(xrec[r*XREC_W+`LFE_XREC_POS_LSB+:`LFE_XREC_POS_W]) <= last) return 1'b0;
        last = int'(xrec[r*XREC_W+`LFE_XREC_POS_LSB+:`LFE_XREC_POS_W]);
      end
    end
    return 1'b1;
  endfunction

  // IDLE UNTIL THE FIRST REDIRECT
  a_idle_no_write :
  assert property (@(posedge clk) disable iff (!live)
      !started_reg |-> !ftq_wr_valid && !p0_valid_reg)
  else $error("npc: FTQ write or active P0 before the first redirect");

  // FTQ WRITE HANDSHAKE
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!live)
      ftq_wr_valid && !ftq_wr_ready && !rep_valid |=> ftq_wr_valid && $stable(
      ftq_wr_blk
  ))
  else $error("npc: FTQ write dropped or changed while not ready");

  a_wr_end_range :
  assert property (@(posedge clk) disable iff (!live)
      ftq_wr_valid && !wr_trace |-> wr_end <= `LFE_HOFF_STRADDLE && wr_end > {1'b0, wr_start_half})
  else $error("npc: block end %0d outside its window", wr_end);

  a_wr_trace_len :
  assert property (@(posedge clk) disable iff (!live)
      ftq_wr_valid && wr_trace |-> wr_tlen != 0 && wr_tlen <= `LFE_TC_UOPS)
  else $error("npc: trace block of %0d micro-ops", wr_tlen);

  a_wr_records_ordered :
  assert property (@(posedge clk) disable iff (!live) ftq_wr_valid |-> records_ordered(wr_xrec))
  else $error("npc: transfer records out of program order");

  a_wr_hist_ptr_even :
  assert property (@(posedge clk) disable iff (!live) ftq_wr_valid |-> !wr_hptr[0])
  else $error("npc: block history pointer is odd");

  // CHAIN OF WRITTEN BLOCKS
  // Between repairs every written block starts at the previous block's next PC, with the
  // history pointer that the previous block's pairs leave.
  a_chain_start :
  assert property (@(posedge clk) disable iff (!live)
      ftq_fire && chain_valid_reg && !rep_valid |-> wr_start == chain_next_reg)
  else $error("npc: block at %h does not follow the previous next PC %h", wr_start, chain_next_reg);

  a_chain_history :
  assert property (@(posedge clk) disable iff (!live)
      ftq_fire && chain_valid_reg && !rep_valid |-> wr_hptr == chain_hptr_reg)
  else $error("npc: block history pointer %0d, previous block leaves %0d", wr_hptr, chain_hptr_reg);

  // The younger of two writes follows the older one in the same way.
  a_chain_second :
  assert property (@(posedge clk) disable iff (!live)
      ftq_fire2 && !rep_valid |-> wr2_start == wr_next && wr2_hptr == wr_hptr_after)
  else $error("npc: second block at %h does not follow %h", wr2_start, wr_next);

  a_second_with_first :
  assert property (@(posedge clk) disable iff (!live) ftq_fire2 |-> ftq_fire)
  else $error("npc: second FTQ write without the first");

  a_second_trace :
  assert property (@(posedge clk) disable iff (!live) ftq_wr2_valid |-> wr_trace)
  else $error("npc: second FTQ write behind a block that is not a pair's trace block");

  // HISTORY POINTER
  a_hist_ptr_even :
  assert property (@(posedge clk) disable iff (!live) !ghist_ptr_reg[0])
  else $error("npc: history pointer is odd");

  // LOOKUPS AND OVERRIDE
  a_lookup_ready :
  assert property (@(posedge clk) disable iff (!live) lk_valid && !lk_prio |-> lk_ready_all)
  else $error("npc: lookup issued while a unit is not ready");

  a_adv_read :
  assert property (@(posedge clk) disable iff (!live) adv |-> p0_read_reg)
  else $error("npc: block advanced before its arrays were read");

  a_repair_lookup :
  assert property (@(posedge clk) disable iff (!live) rep_valid |-> lk_valid && lk_prio)
  else $error("npc: repair without the first lookup");

  a_override_one_bubble :
  assert property (@(posedge clk) disable iff (!live)
      override && p1_fire |=> !ftq_wr_valid || rep_valid)
  else $error("npc: an override was not followed by a bubble");

  a_override_excludes_adv :
  assert property (@(posedge clk) disable iff (!live) !(override && adv))
  else $error("npc: override and advance in one cycle");

  a_adv_p1_free :
  assert property (@(posedge clk) disable iff (!live) adv && p1_valid_reg |-> p1_fire)
  else $error("npc: block advanced into an occupied P1");

  // PAIRS
  a_pair_b_behind_a :
  assert property (@(posedge clk) disable iff (!live) br_valid_reg |-> p1_valid_reg)
  else $error("npc: pair's second block waits without its first block in P1");

  a_advb_p1b_free :
  assert property (@(posedge clk) disable iff (!live) advb && p1b_valid_reg |-> p1b_fire)
  else $error("npc: second block moved into an occupied P1B");

  a_pair_b_older :
  assert property (@(posedge clk) disable iff (!live) p1_fire && p1b_valid_reg && !p1b_cut |-> p1b_fire)
  else $error("npc: P1 block written ahead of the older block in P1B");

  // B is checked once, in the cycle after it enters P1B, and its override never meets the
  // late cut of the pair behind it.
  a_p1b_check_once :
  assert property (@(posedge clk) disable iff (!live) p1b_ovr |-> $past(rst_n && advb))
  else $error("npc: P1B override after the second block's check cycle");

  a_p1b_ovr_alone :
  assert property (@(posedge clk) disable iff (!live) !(p1b_ovr && late_cut))
  else $error("npc: P1B override and late cut in one cycle");

  a_pair_lookup :
  assert property (@(posedge clk) disable iff (!live) pair_go |-> adv && lk_valid && !lk_prio)
  else $error("npc: pair issued without the main lookup");

  // MICRO-BTB
  a_ubtb_single_hit :
  assert property (@(posedge clk) disable iff (!live) p0_valid_reg |-> $onehot0(ubtb_hit))
  else $error("npc: several micro-BTB entries hit one block start");

  a_train_single_hit :
  assert property (@(posedge clk) disable iff (!live) train_en |-> $onehot0(train_hit))
  else $error("npc: several micro-BTB entries hit the trained block start");

  // REPAIRED BLOCK NOT UNDONE
  // The first window block written after a repair that trained the micro-BTB and restarts at
  // the trained start never puts back a transfer that the repair ruled out: it ends before the
  // trained end only at a conditional, has the trained kind at that end (a conditional and no
  // exit may stand for each other there), runs past it only when the trained exit can fall
  // through, and never trades an end at 16 for one at 17 or back. A trained direct jump keeps
  // its target. Without this an At at a straddler would restart into the same stale block
  // forever.
  a_fixed_early :
  assert property (@(posedge clk) disable iff (!live)
      fixed_due && (wr_end < fixed_end_reg) |-> wr_kind == `LFE_XFER_COND)
  else $error("npc: block at %h ends at %0d before its repaired end %0d", wr_start, wr_end,
              fixed_end_reg);

  a_fixed_kind :
  assert property (@(posedge clk) disable iff (!live)
      fixed_due && (wr_end == fixed_end_reg) |-> wr_kind == fixed_kind_reg ||
      (fixed_open && (wr_kind == `LFE_XFER_NONE || wr_kind == `LFE_XFER_COND)))
  else $error("npc: block at %h has kind %0d at its repaired end, repaired kind %0d", wr_start,
              wr_kind, fixed_kind_reg);

  a_fixed_late :
  assert property (@(posedge clk) disable iff (!live)
      fixed_due && (wr_end > fixed_end_reg) |-> fixed_open)
  else $error("npc: block at %h runs past its repaired exit of kind %0d", wr_start,
              fixed_kind_reg);

  a_fixed_straddle :
  assert property (@(posedge clk) disable iff (!live)
      fixed_due |-> !(fixed_end_reg == `LFE_HOFF_STRADDLE && wr_end == `LFE_HOFF_WIN_END) &&
      !(fixed_end_reg == `LFE_HOFF_WIN_END && fixed_open && wr_end == `LFE_HOFF_STRADDLE))
  else $error("npc: block at %h ends at %0d against its repaired end %0d", wr_start, wr_end,
              fixed_end_reg);

  a_fixed_target :
  assert property (@(posedge clk) disable iff (!live)
      fixed_due && fixed_jump && fixed_taken_reg && (wr_end == fixed_end_reg) |-> wr_next ==
      fixed_next_reg)
  else $error("npc: block at %h jumps to %h, repaired target %h", wr_start, wr_next,
              fixed_next_reg);

  // COVERAGE
  c_wr_stall :
  cover property (@(posedge clk) disable iff (!live) ftq_wr_valid && !ftq_wr_ready && !rep_valid);
  c_ubtb_hit_taken :
  cover property (@(posedge clk) disable iff (!live)
      ftq_wr_valid && ftq_wr_blk[`LFE_BLK_UHIT_BIT] && ftq_wr_blk[`LFE_BLK_TAKEN_BIT]);
  c_wr_straddle :
  cover property (@(posedge clk) disable iff (!live)
      ftq_wr_valid && !wr_trace && wr_end == `LFE_HOFF_STRADDLE);
  c_override :
  cover property (@(posedge clk) disable iff (!live) override);
  c_override_stalled :
  cover property (@(posedge clk) disable iff (!live) override && !ftq_fire);
  c_trace_block :
  cover property (@(posedge clk) disable iff (!live) ftq_fire && wr_trace);
  c_three_pairs :
  cover property (@(posedge clk) disable iff (!live) ftq_fire && wr_count == 2'd3);
  c_pair_written :
  cover property (@(posedge clk) disable iff (!live) ftq_fire2);
  c_p1b_override :
  cover property (@(posedge clk) disable iff (!live) p1b_ovr && !p1b_cut);
  c_p1b_cut :
  cover property (@(posedge clk) disable iff (!live) p1b_cut);
  c_repaired_kept :
  cover property (@(posedge clk) disable iff (!live) p1_fire && blk_kept);
  c_repaired_confirmed :
  cover property (@(posedge clk) disable iff (!live) ubtb_confirm);
  c_pair_stalled :
  cover property (@(posedge clk) disable iff (!live) ftq_wr2_valid && !ftq_wr2_ready && !rep_valid);

endmodule
