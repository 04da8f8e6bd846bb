// New BTB set row for one committed window block.
`include "lfe_defs.vh"

module lfe_btb_update #(
    parameter integer XFERS = 4,
    parameter integer TAG_W = 15,
    parameter integer LOW_W = 18,
    parameter integer SEL_W = 2,
    parameter integer ROW_BITS = 4 * (XFERS * (`LFE_XFER_W + `LFE_HOFF_W + SEL_W + LOW_W) + TAG_W + 1)
) (
    input wire [   ROW_BITS-1:0] old_row,
    input wire                   old_init,   // the row was written since reset
    input wire [      TAG_W-1:0] req_tag,
    input wire [            3:0] req_off,    // block start VA[4:1]
    input wire [`LFE_HOFF_W-1:0] req_end,
    input wire [`LFE_XFER_W-1:0] req_kind,
    input wire                   req_taken,
    input wire [      SEL_W-1:0] req_sel,
    input wire [      LOW_W-1:0] req_low,

    output reg  [ROW_BITS-1:0] new_row,
    output wire                write
);

  // LAYOUT
  localparam integer HOFF_W = `LFE_HOFF_W;
  localparam integer KIND_W = `LFE_XFER_W;
  localparam integer WAYS = 4;
  localparam integer X_KIND_LSB = 0;
  localparam integer X_END_LSB = X_KIND_LSB + KIND_W;
  localparam integer X_SEL_LSB = X_END_LSB + HOFF_W;
  localparam integer X_LOW_LSB = X_SEL_LSB + SEL_W;
  localparam integer XFER_BITS = X_LOW_LSB + LOW_W;
  localparam integer XFERS_BITS = XFERS * XFER_BITS;
  localparam integer W_XFERS_LSB = 0;
  localparam integer W_TAG_LSB = W_XFERS_LSB + XFERS_BITS;
  localparam integer W_RECENT_BIT = W_TAG_LSB + TAG_W;
  localparam integer WAY_BITS = W_RECENT_BIT + 1;
  localparam integer SLOTS = 2 * XFERS;  // a window's transfers over its two ways
  localparam integer RANK_W = 4;

  localparam [KIND_W-1:0] KIND_NONE = `LFE_XFER_NONE;
  localparam [KIND_W-1:0] KIND_COND = `LFE_XFER_COND;
  localparam [RANK_W-1:0] RANK_ONE = {{(RANK_W - 1) {1'b0}}, 1'b1};

  integer w;
  integer v;
  integer t;
  integer j;

  // WAYS
  reg [WAYS-1:0] way_valid;
  reg [WAYS-1:0] way_match;
  reg [WAYS-1:0] way_recent;
  reg [HOFF_W-1:0] first_end[0:WAYS-1];

  always @* begin
    for (w = 0; w < WAYS; w = w + 1) begin
      way_valid[w] = 1'b0;
      for (t = 0; t < XFERS; t = t + 1) begin
        way_valid[w] = way_valid[w] ||
            (old_row[w*WAY_BITS+W_XFERS_LSB+t*XFER_BITS+X_KIND_LSB+:KIND_W] != KIND_NONE);
      end
      way_valid[w]  = old_init && way_valid[w];
      way_match[w]  = way_valid[w] && (old_row[w*WAY_BITS+W_TAG_LSB+:TAG_W] == req_tag);
      way_recent[w] = way_valid[w] && old_row[w*WAY_BITS+W_RECENT_BIT];
      first_end[w]  = old_row[w*WAY_BITS+W_XFERS_LSB+X_END_LSB+:HOFF_W];
    end
  end

  // WINDOW WAYS
  // Of two matching ways, the one whose first transfer ends lower holds the window's first
  // four transfers and the other holds the rest, as the lookup reads them.
  reg [WAYS-1:0] lower_pick;
  reg [WAYS-1:0] upper_pick;

  always @* begin
    for (w = 0; w < WAYS; w = w + 1) begin
      lower_pick[w] = way_match[w];
      for (v = 0; v < WAYS; v = v + 1) begin
        if (v != w && way_match[v] && first_end[v] < first_end[w]) lower_pick[w] = 1'b0;
      end
      upper_pick[w] = way_match[w] && !lower_pick[w];
    end
  end

  wire hit = |way_match;
  wire has_upper = |upper_pick;

  reg [SLOTS*XFER_BITS-1:0] old_xfers;
  always @* begin
    old_xfers = {(SLOTS * XFER_BITS) {1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      old_xfers = old_xfers | {
        {XFERS_BITS{upper_pick[w]}} & old_row[w*WAY_BITS+W_XFERS_LSB+:XFERS_BITS],
        {XFERS_BITS{lower_pick[w]}} & old_row[w*WAY_BITS+W_XFERS_LSB+:XFERS_BITS]
      };
    end
  end

  // VICTIM
  // The victim is the lowest empty way, else the lowest way not recently used. A spill takes
  // its way after the window's lower way is marked, so it never picks that way.
  wire [WAYS-1:0] claimed = hit ? lower_pick : {WAYS{1'b0}};
  wire [WAYS-1:0] claim_marked = way_recent | claimed;
  wire [WAYS-1:0] claim_recent = (&claim_marked) ? claimed : claim_marked;
  reg [WAYS-1:0] victim_pick;
  reg [WAYS-1:0] stale_pick;
  reg            empty_lower;
  reg            stale_lower;

  always @* begin
    empty_lower = 1'b0;
    stale_lower = 1'b0;
    for (w = 0; w < WAYS; w = w + 1) begin
      victim_pick[w] = !way_valid[w] && !empty_lower;
      empty_lower    = empty_lower || !way_valid[w];
      stale_pick[w]  = !claim_recent[w] && !stale_lower;
      stale_lower    = stale_lower || !claim_recent[w];
    end
    if (!empty_lower) victim_pick = stale_pick;
  end

  // TRANSFERS OF THE BLOCK SPAN
  // A committed block holds no transfer before its end other than not-taken conditionals, so
  // any other stored transfer in its span is stale. The transfer at the end is replaced by
  // the exit. A block without an exit shows nothing against a conditional stored at its end,
  // so that one stays, or a not-taken branch that ends at the window end would be lost.
  // A block ending at 16 shows that no instruction straddles from position 15, and one ending
  // at 17 that none ends at 16, so a transfer at the other of the two ends is stale too.
  reg [SLOTS-1:0] keep;
  reg             cond_at_end;
  reg [SEL_W-1:0] end_sel;
  reg [LOW_W-1:0] end_low;

  always @* begin
    cond_at_end = 1'b0;
    end_sel     = {SEL_W{1'b0}};
    end_low     = {LOW_W{1'b0}};
    for (t = 0; t < SLOTS; t = t + 1) begin : span
      reg [KIND_W-1:0] kind;
      reg [HOFF_W-1:0] xend;
      reg              in_span;
      reg              at_end;
      reg              beside_end;
      kind    = old_xfers[t*XFER_BITS+X_KIND_LSB+:KIND_W];
      xend    = old_xfers[t*XFER_BITS+X_END_LSB+:HOFF_W];
      in_span = (xend > {1'b0, req_off}) && (xend <= req_end);
      at_end  = xend == req_end;
      beside_end = ((req_end == `LFE_HOFF_STRADDLE) && (xend == `LFE_HOFF_WIN_END)) ||
          ((req_end == `LFE_HOFF_WIN_END) && (xend == `LFE_HOFF_STRADDLE));
      keep[t] = (kind != KIND_NONE) && !beside_end &&
          !(in_span && ((at_end && req_kind != KIND_NONE) || kind != KIND_COND));
      if (kind == KIND_COND && at_end) begin
        cond_at_end = 1'b1;
        end_sel     = old_xfers[t*XFER_BITS+X_SEL_LSB+:SEL_W];
        end_low     = old_xfers[t*XFER_BITS+X_LOW_LSB+:LOW_W];
      end
    end
  end

  // EXIT TRANSFER
  // A not-taken exit has no target, so it is only kept when the conditional is stored.
  wire exit_valid = (req_kind != KIND_NONE) && (req_taken || (req_kind == KIND_COND && cond_at_end));
  wire [XFER_BITS-1:0] exit_xfer = {
    req_taken ? req_low : end_low, req_taken ? req_sel : end_sel, req_end, req_kind
  };

  // Only a taken exit allocates a way.
  wire allocate = !hit && exit_valid;
  wire update = hit || allocate;

  // MERGE IN END ORDER
  // With eight transfers kept and an exit to add, the stored transfer that ends last leaves.
  wire [SLOTS-1:0] kept = (exit_valid && (&keep)) ? {1'b0, keep[SLOTS-2:0]} : keep;
  reg [SLOTS-1:0] after_exit;
  reg [RANK_W-1:0] rank;
  reg [RANK_W-1:0] exit_rank;
  reg [SLOTS*XFER_BITS-1:0] merged;

  always @* begin
    for (t = 0; t < SLOTS; t = t + 1) begin
      after_exit[t] = req_end < old_xfers[t*XFER_BITS+X_END_LSB+:HOFF_W];
    end
    merged    = {(SLOTS * XFER_BITS) {1'b0}};
    exit_rank = {RANK_W{1'b0}};
    rank      = {RANK_W{1'b0}};
    for (t = 0; t < SLOTS; t = t + 1) begin
      if (kept[t] && old_xfers[t*XFER_BITS+X_END_LSB+:HOFF_W] < req_end) begin
        exit_rank = exit_rank + RANK_ONE;
      end
    end
    for (t = 0; t < SLOTS; t = t + 1) begin
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (kept[t] && (rank + {{(RANK_W - 1) {1'b0}}, exit_valid && after_exit[t]}) == j[RANK_W-1:0]) begin
          merged[j*XFER_BITS+:XFER_BITS] = old_xfers[t*XFER_BITS+:XFER_BITS];
        end
      end
      rank = rank + {{(RANK_W - 1) {1'b0}}, kept[t]};
    end
    for (j = 0; j < SLOTS; j = j + 1) begin
      if (exit_valid && exit_rank == j[RANK_W-1:0]) merged[j*XFER_BITS+:XFER_BITS] = exit_xfer;
    end
  end

  // SPLIT OVER TWO WAYS
  // The first four transfers go to the lower way and the rest to the upper way. An upper way
  // left without transfers is written empty, which frees it.
  wire spill = merged[XFERS*XFER_BITS+X_KIND_LSB+:KIND_W] != KIND_NONE;
  wire [WAYS-1:0] lower_way = hit ? lower_pick : victim_pick;
  wire [WAYS-1:0] upper_way = has_upper ? upper_pick : (hit && spill ? victim_pick : {WAYS{1'b0}});

  // RECENTLY USED BITS
  // The touched ways are marked, and when every way would be marked only they stay marked.
  wire [WAYS-1:0] touched = lower_way | (spill ? upper_way : {WAYS{1'b0}});
  wire [WAYS-1:0] freed = spill ? {WAYS{1'b0}} : upper_way;
  wire [WAYS-1:0] marked = (way_recent & ~freed) | touched;
  wire [WAYS-1:0] recent_new = (&marked) ? touched : marked;

  // NEW ROW
  // Ways of a row never written since reset are written empty.
  always @* begin
    for (w = 0; w < WAYS; w = w + 1) begin
      if (lower_way[w]) begin
        new_row[w*WAY_BITS+:WAY_BITS] = {recent_new[w], req_tag, merged[0+:XFERS_BITS]};
      end else if (upper_way[w]) begin
        new_row[w*WAY_BITS+:WAY_BITS] = {
          recent_new[w], req_tag, merged[XFERS_BITS+:XFERS_BITS]
        };
      end else if (old_init) begin
        new_row[w*WAY_BITS+:WAY_BITS] = {
          recent_new[w], old_row[w*WAY_BITS+W_TAG_LSB+:TAG_W], old_row[w*WAY_BITS+:XFERS_BITS]
        };
      end else begin
        new_row[w*WAY_BITS+:WAY_BITS] = {WAY_BITS{1'b0}};
      end
    end
  end

  assign write = update && (!old_init || (new_row != old_row));

endmodule
