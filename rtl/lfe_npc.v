// Prediction stages P0 and P1 with the micro-BTB and the taken-path history ring.
`include "lfe_defs.vh"

module lfe_npc (
    input wire clk,
    input wire rst_n,

    // repair from the FTQ
    input wire                        rep_valid,
    input wire                        rep_none,
    input wire [       `LFE_VA_W-1:0] rep_target,
    input wire                        rep_train,
    /* verilator lint_off UNUSEDSIGNAL */
    // training reads only the start and exit fields of the corrected block
    input wire [      `LFE_BLK_W-1:0] rep_blk,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`LFE_GHIST_PTR_W-1:0] rep_hist_ptr,
    input wire                        rep_hist_push,
    input wire [ `LFE_GHIST_BITS-1:0] rep_hist_bits,

    // P1 block to the FTQ
    output wire                  ftq_wr_valid,
    input  wire                  ftq_wr_ready,
    output wire [`LFE_BLK_W-1:0] ftq_wr_blk,

    // committed block
    input wire                  trn_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the history pointer and the exit direction are kept here
    input wire [`LFE_BLK_W-1:0] trn_blk
    /* verilator lint_on UNUSEDSIGNAL */
);

  // WIDTHS
  localparam integer VA_W = `LFE_VA_W;
  localparam integer HOFF_W = `LFE_HOFF_W;
  localparam integer XFER_W = `LFE_XFER_W;
  localparam integer HPTR_W = `LFE_GHIST_PTR_W;
  localparam integer HBITS_W = `LFE_GHIST_BITS;
  localparam integer HIST_LEN = `LFE_GHIST_LEN;
  localparam integer ENTRIES = `LFE_UBTB_ENTRIES;
  localparam integer UIDX_W = `LFE_UBTB_IDX_W;
  localparam integer WIN_OFF_W = `LFE_WIN_OFF_W;
  localparam integer WIN_W = VA_W - WIN_OFF_W;
  localparam integer TAG_W = VA_W - 1;
  localparam integer CTR_W = 2;

  localparam [WIN_W-1:0] WIN_ONE = {{(WIN_W - 1) {1'b0}}, 1'b1};
  localparam [HPTR_W-1:0] HIST_STEP = HBITS_W[HPTR_W-1:0];
  localparam integer HIST_LAST_INT = HIST_LEN - HBITS_W;
  localparam [HPTR_W-1:0] HIST_LAST = HIST_LAST_INT[HPTR_W-1:0];
  localparam [CTR_W-1:0] CTR_MAX = 2'd3;
  localparam [CTR_W-1:0] CTR_WEAK_TAKEN = 2'd2;
  localparam [CTR_W-1:0] CTR_WEAK_NOT_TAKEN = 2'd1;
  localparam [CTR_W-1:0] CTR_MIN = 2'd0;
  localparam [UIDX_W-1:0] UIDX_ONE = {{(UIDX_W - 1) {1'b0}}, 1'b1};

  `include "lfe_hist_hash.vh"

  function [HPTR_W-1:0] hist_advance;
    input [HPTR_W-1:0] ptr;
    begin
      if (ptr == HIST_LAST) hist_advance = {HPTR_W{1'b0}};
      else hist_advance = ptr + HIST_STEP;
    end
  endfunction

  // P0 STATE
  reg p0_valid_reg;
  reg [VA_W-1:0] pc_reg;

  // P1 STATE
  reg p1_valid_reg;
  reg [VA_W-1:0] p1_start_reg;
  reg [VA_W-1:0] p1_next_reg;
  reg [HOFF_W-1:0] p1_end_reg;
  reg p1_taken_reg;
  reg [XFER_W-1:0] p1_kind_reg;
  reg [HPTR_W-1:0] p1_hist_ptr_reg;
  reg [HBITS_W-1:0] p1_hist_bits_reg;
  reg p1_uhit_reg;
  reg [UIDX_W-1:0] p1_uidx_reg;

  // HISTORY
  /* verilator lint_off UNUSEDSIGNAL */
  // only the observation checker reads the ring until the TAGE folds are built
  reg [HIST_LEN-1:0] ghist_ring_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [HPTR_W-1:0] ghist_ptr_reg;
  reg [HPTR_W-1:0] commit_hist_ptr_reg;  // after the last committed exit

  // MICRO-BTB
  reg [ENTRIES-1:0] ubtb_valid_reg;
  reg [ENTRIES-1:0] ubtb_taken_reg;
  reg [TAG_W-1:0] ubtb_tag_reg[0:ENTRIES-1];  // block start VA[63:1]
  reg [HOFF_W-1:0] ubtb_end_reg[0:ENTRIES-1];
  reg [XFER_W-1:0] ubtb_kind_reg[0:ENTRIES-1];
  reg [VA_W-1:0] ubtb_next_reg[0:ENTRIES-1];  // taken target
  reg [CTR_W-1:0] ubtb_ctr_reg[0:ENTRIES-1];
  reg [UIDX_W-1:0] ubtb_repl_reg;

  // P0 LOOKUP
  reg [ENTRIES-1:0] ubtb_hit;
  reg [HOFF_W-1:0] hit_end;
  reg [XFER_W-1:0] hit_kind;
  reg [VA_W-1:0] hit_next;
  reg [CTR_W-1:0] hit_ctr;
  reg hit_taken;
  reg [UIDX_W-1:0] hit_idx;
  integer i;
  integer j;

  always @* begin
    ubtb_hit  = {ENTRIES{1'b0}};
    hit_end   = {HOFF_W{1'b0}};
    hit_kind  = {XFER_W{1'b0}};
    hit_next  = {VA_W{1'b0}};
    hit_ctr   = {CTR_W{1'b0}};
    hit_taken = 1'b0;
    hit_idx   = {UIDX_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      ubtb_hit[i] = ubtb_valid_reg[i] && (ubtb_tag_reg[i] == pc_reg[VA_W-1:1]);
      hit_end = hit_end | ({HOFF_W{ubtb_hit[i]}} & ubtb_end_reg[i]);
      hit_kind = hit_kind | ({XFER_W{ubtb_hit[i]}} & ubtb_kind_reg[i]);
      hit_next = hit_next | ({VA_W{ubtb_hit[i]}} & ubtb_next_reg[i]);
      hit_ctr = hit_ctr | ({CTR_W{ubtb_hit[i]}} & ubtb_ctr_reg[i]);
      hit_taken = hit_taken | (ubtb_hit[i] & ubtb_taken_reg[i]);
      hit_idx = hit_idx | ({UIDX_W{ubtb_hit[i]}} & i[UIDX_W-1:0]);
    end
  end

  // P0 PREDICTION
  wire p0_hit = |ubtb_hit;
  wire [HOFF_W-1:0] p0_end = p0_hit ? hit_end : `LFE_HOFF_WIN_END;
  wire [XFER_W-1:0] p0_kind = p0_hit ? hit_kind : `LFE_XFER_NONE;
  wire p0_taken = p0_hit && ((hit_kind == `LFE_XFER_COND) ? hit_ctr[1] : hit_taken);

  // Fall-through W + 2 * end without a full adder, because end is at most 17.
  wire [WIN_W-1:0] p0_win = pc_reg[VA_W-1:WIN_OFF_W];
  wire [WIN_W-1:0] p0_win_next = p0_win + WIN_ONE;
  wire [VA_W-1:0] p0_fall = {p0_end[HOFF_W-1] ? p0_win_next : p0_win, p0_end[HOFF_W-2:0], 1'b0};

  // NEXT-PC SELECT
  wire [VA_W-1:0] p0_next = p0_taken ? hit_next : p0_fall;
  wire [HBITS_W-1:0] p0_hash = hist_hash(p0_end[3:0], hit_next[4:1]);
  wire [HBITS_W-1:0] p0_hist_bits = p0_taken ? p0_hash : {HBITS_W{1'b0}};
  wire p0_go = p0_valid_reg && (!p1_valid_reg || ftq_wr_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      p0_valid_reg <= 1'b0;
      pc_reg       <= {VA_W{1'b0}};
      p1_valid_reg <= 1'b0;
    end else if (rep_valid) begin
      p0_valid_reg <= 1'b1;
      pc_reg       <= rep_target;
      p1_valid_reg <= 1'b0;
    end else if (p0_go) begin
      pc_reg       <= p0_next;
      p1_valid_reg <= 1'b1;
    end else if (ftq_wr_ready) begin
      p1_valid_reg <= 1'b0;
    end
  end

  // P1 BLOCK
  always @(posedge clk) begin
    if (p0_go && !rep_valid) begin
      p1_start_reg     <= pc_reg;
      p1_next_reg      <= p0_next;
      p1_end_reg       <= p0_end;
      p1_taken_reg     <= p0_taken;
      p1_kind_reg      <= p0_kind;
      p1_hist_ptr_reg  <= ghist_ptr_reg;
      p1_hist_bits_reg <= p0_hist_bits;
      p1_uhit_reg      <= p0_hit;
      p1_uidx_reg      <= hit_idx;
    end
  end

  assign ftq_wr_valid = p1_valid_reg;
  assign ftq_wr_blk[`LFE_BLK_START_LSB+:VA_W] = p1_start_reg;
  assign ftq_wr_blk[`LFE_BLK_NEXT_LSB+:VA_W] = p1_next_reg;
  assign ftq_wr_blk[`LFE_BLK_END_LSB+:HOFF_W] = p1_end_reg;
  assign ftq_wr_blk[`LFE_BLK_TAKEN_BIT] = p1_taken_reg;
  assign ftq_wr_blk[`LFE_BLK_KIND_LSB+:XFER_W] = p1_kind_reg;
  assign ftq_wr_blk[`LFE_BLK_HPTR_LSB+:HPTR_W] = p1_hist_ptr_reg;
  assign ftq_wr_blk[`LFE_BLK_HBITS_LSB+:HBITS_W] = p1_hist_bits_reg;
  assign ftq_wr_blk[`LFE_BLK_UHIT_BIT] = p1_uhit_reg;
  assign ftq_wr_blk[`LFE_BLK_UIDX_LSB+:UIDX_W] = p1_uidx_reg;

  // Zero until the TAGE tables and the return stack exist.
  assign ftq_wr_blk[`LFE_BLK_FOLD_LSB+:`LFE_FOLD_W] = {`LFE_FOLD_W{1'b0}};
  assign ftq_wr_blk[`LFE_BLK_RAS_LSB+:`LFE_RAS_CKPT_W] = {`LFE_RAS_CKPT_W{1'b0}};

  // COMMITTED HISTORY POINTER
  wire [ HPTR_W-1:0] trn_hist_ptr = trn_blk[`LFE_BLK_HPTR_LSB+:HPTR_W];
  wire               trn_taken = trn_blk[`LFE_BLK_TAKEN_BIT];
  wire [ HPTR_W-1:0] trn_hist_end = trn_taken ? hist_advance(trn_hist_ptr) : trn_hist_ptr;
  wire [ HPTR_W-1:0] commit_hist_ptr = trn_valid ? trn_hist_end : commit_hist_ptr_reg;

  // HISTORY UPDATE
  wire [ HPTR_W-1:0] rep_hist_base = rep_none ? commit_hist_ptr : rep_hist_ptr;
  wire [ HPTR_W-1:0] hist_at = rep_valid ? rep_hist_base : ghist_ptr_reg;
  wire [HBITS_W-1:0] hist_bits = rep_valid ? rep_hist_bits : p0_hist_bits;
  wire               hist_write = rep_valid ? (rep_hist_push && !rep_none) : (p0_go && p0_taken);

  always @(posedge clk) begin
    if (!rst_n) begin
      ghist_ring_reg      <= {HIST_LEN{1'b0}};
      ghist_ptr_reg       <= {HPTR_W{1'b0}};
      commit_hist_ptr_reg <= {HPTR_W{1'b0}};
    end else begin
      commit_hist_ptr_reg <= commit_hist_ptr;
      if (hist_write) begin
        ghist_ring_reg[hist_at+:HBITS_W] <= hist_bits;
        ghist_ptr_reg <= hist_advance(hist_at);
      end else begin
        ghist_ptr_reg <= hist_at;
      end
    end
  end

  // TRAINING LOOKUP
  wire [  TAG_W-1:0] train_tag = rep_blk[`LFE_BLK_START_LSB+1+:TAG_W];
  wire [   VA_W-1:0] train_next = rep_blk[`LFE_BLK_NEXT_LSB+:VA_W];
  wire [ HOFF_W-1:0] train_end = rep_blk[`LFE_BLK_END_LSB+:HOFF_W];
  wire               train_taken = rep_blk[`LFE_BLK_TAKEN_BIT];
  wire [ XFER_W-1:0] train_kind = rep_blk[`LFE_BLK_KIND_LSB+:XFER_W];

  reg  [ENTRIES-1:0] train_hit;
  reg  [ HOFF_W-1:0] train_old_end;
  reg  [ XFER_W-1:0] train_old_kind;
  reg  [  CTR_W-1:0] train_old_ctr;
  reg  [ UIDX_W-1:0] train_hit_idx;

  always @* begin
    train_hit      = {ENTRIES{1'b0}};
    train_old_end  = {HOFF_W{1'b0}};
    train_old_kind = {XFER_W{1'b0}};
    train_old_ctr  = {CTR_W{1'b0}};
    train_hit_idx  = {UIDX_W{1'b0}};
    for (j = 0; j < ENTRIES; j = j + 1) begin
      train_hit[j]   = ubtb_valid_reg[j] && (ubtb_tag_reg[j] == train_tag);
      train_old_end  = train_old_end | ({HOFF_W{train_hit[j]}} & ubtb_end_reg[j]);
      train_old_kind = train_old_kind | ({XFER_W{train_hit[j]}} & ubtb_kind_reg[j]);
      train_old_ctr  = train_old_ctr | ({CTR_W{train_hit[j]}} & ubtb_ctr_reg[j]);
      train_hit_idx  = train_hit_idx | ({UIDX_W{train_hit[j]}} & j[UIDX_W-1:0]);
    end
  end

  // TRAINING UPDATE
  // A block whose end does not lie past its start would predict an empty block, so it is
  // never written.
  wire train_sane = (train_end > {1'b0, train_tag[3:0]}) && (train_end <= `LFE_HOFF_STRADDLE);
  wire train_en = rep_valid && rep_train && train_sane;
  wire train_any = |train_hit;
  wire [UIDX_W-1:0] train_idx = train_any ? train_hit_idx : ubtb_repl_reg;
  wire train_cond = (train_kind == `LFE_XFER_COND);
  wire train_same = train_any && (train_old_end == train_end) && (train_old_kind == train_kind);

  // A not-taken conditional exit that is already stored only moves its counter and keeps
  // the taken target.
  wire train_keep_target = train_cond && !train_taken && train_same;

  reg [CTR_W-1:0] train_ctr;
  always @* begin
    if (!train_cond) begin
      train_ctr = {CTR_W{train_taken}};
    end else if (train_taken) begin
      if (!train_same) train_ctr = CTR_WEAK_TAKEN;
      else if (train_old_ctr == CTR_MAX) train_ctr = CTR_MAX;
      else train_ctr = train_old_ctr + 2'd1;
    end else begin
      if (!train_same) train_ctr = CTR_WEAK_NOT_TAKEN;
      else if (train_old_ctr == CTR_MIN) train_ctr = CTR_MIN;
      else train_ctr = train_old_ctr - 2'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ubtb_valid_reg <= {ENTRIES{1'b0}};
      ubtb_repl_reg  <= {UIDX_W{1'b0}};
    end else if (train_en) begin
      ubtb_valid_reg[train_idx] <= 1'b1;
      if (!train_any) ubtb_repl_reg <= ubtb_repl_reg + UIDX_ONE;
    end
  end

  // Entry payload is read only through a valid hit, so it is not reset.
  always @(posedge clk) begin
    if (train_en) begin
      ubtb_tag_reg[train_idx]   <= train_tag;
      ubtb_end_reg[train_idx]   <= train_end;
      ubtb_kind_reg[train_idx]  <= train_kind;
      ubtb_taken_reg[train_idx] <= train_taken;
      ubtb_ctr_reg[train_idx]   <= train_ctr;
      if (!train_keep_target) ubtb_next_reg[train_idx] <= train_next;
    end
  end

endmodule
