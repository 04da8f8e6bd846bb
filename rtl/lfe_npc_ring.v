// Next value of the history ring and its pointer, and the base of the folded-history update.
`include "lfe_defs.vh"

module lfe_npc_ring (
    input wire [  `LFE_GHIST_LEN-1:0] ring,
    input wire [`LFE_GHIST_PTR_W-1:0] ptr,
    input wire [     `LFE_FOLD_W-1:0] fold_now,

    // repair
    input wire                        rep_valid,
    input wire                        rep_snap_valid,
    input wire [`LFE_GHIST_PTR_W-1:0] rep_hist_ptr,
    input wire [     `LFE_FOLD_W-1:0] rep_fold,
    input wire [ `LFE_BLK_HCNT_W-1:0] rep_hist_cnt,
    input wire [`LFE_BLK_HBITS_W-1:0] rep_hist_bits,

    // advance from P0
    input wire                        adv,
    input wire [ `LFE_BLK_HCNT_W-1:0] p0_count,
    input wire [`LFE_BLK_HBITS_W-1:0] p0_bits,
    input wire                        pair_go,
    input wire [ `LFE_BLK_HCNT_W-1:0] pair_count,
    input wire [`LFE_BLK_HBITS_W-1:0] pair_bits,

    // P1 override
    input wire                        p1_valid,
    input wire [`LFE_GHIST_PTR_W-1:0] p1_hptr,
    input wire [     `LFE_FOLD_W-1:0] p1_fold,
    input wire                        override,
    input wire [ `LFE_BLK_HCNT_W-1:0] blk_count,
    input wire [`LFE_BLK_HBITS_W-1:0] blk_bits,

    // P1B override or cut
    input wire                        p1b_valid,
    input wire [`LFE_GHIST_PTR_W-1:0] p1b_hptr,
    input wire [     `LFE_FOLD_W-1:0] p1b_fold,
    input wire                        b_ovr,
    input wire                        b_empty,
    input wire                        late_cut,
    input wire [`LFE_GHIST_PTR_W-1:0] br_hptr,
    input wire [     `LFE_FOLD_W-1:0] br_fold,
    input wire [ `LFE_BLK_HCNT_W-1:0] blkb_count,
    input wire [`LFE_BLK_HBITS_W-1:0] blkb_bits,

    // early update of the folded histories
    output reg [`LFE_GHIST_PTR_W-1:0] early_ptr,
    output reg [     `LFE_FOLD_W-1:0] early_fold,
    output reg [ `LFE_BLK_HCNT_W-1:0] early_count,
    output reg [`LFE_BLK_HBITS_W-1:0] early_bits,

    // P1B override of the folded histories
    output wire [ `LFE_BLK_HCNT_W-1:0] ovrb_count,
    output wire [`LFE_BLK_HBITS_W-1:0] ovrb_bits,
    output wire [     `LFE_FOLD_W-1:0] ovrb_fold,

    output reg  [  `LFE_GHIST_LEN-1:0] ring_next,
    output wire [`LFE_GHIST_PTR_W-1:0] ptr_next
);

  // WIDTHS
  localparam integer HPTR_W = `LFE_GHIST_PTR_W;
  localparam integer PAIRS_W = `LFE_BLK_HBITS_W;
  localparam integer PCNT_W = `LFE_BLK_HCNT_W;
  localparam integer HIST_LEN = `LFE_GHIST_LEN;

  // UPDATE BASE
  // A repair that names no entry takes the oldest uncommitted block's snapshot, from P1B or
  // P1, or keeps the current state when no block is in flight.
  always @* begin
    if (rep_valid) begin
      if (rep_snap_valid) begin
        early_ptr  = rep_hist_ptr;
        early_fold = rep_fold;
      end else if (p1b_valid) begin
        early_ptr  = p1b_hptr;
        early_fold = p1b_fold;
      end else if (p1_valid) begin
        early_ptr  = p1_hptr;
        early_fold = p1_fold;
      end else begin
        early_ptr  = ptr;
        early_fold = fold_now;
      end
      early_count = rep_hist_cnt;
      early_bits  = rep_hist_bits;
    end else begin
      early_ptr   = ptr;
      early_fold  = fold_now;
      early_count = p0_count;
      early_bits  = p0_bits;
    end
  end

  // A cut restores B's start with no pairs.
  assign ovrb_count = b_empty ? {PCNT_W{1'b0}} : blkb_count;
  assign ovrb_bits  = b_empty ? {PAIRS_W{1'b0}} : blkb_bits;
  assign ovrb_fold  = late_cut ? br_fold : p1b_fold;
  wire [HPTR_W-1:0] ovrb_hptr = late_cut ? br_hptr : p1b_hptr;

  // RING WRITE
  // The ring length is a power of two, so the pointer wraps by itself. Every position matches
  // its offset from the override's start and from the early update's start apart, so that the
  // late override picks between two written values instead of steering the position decode.
  function pair_bit;
    input [PAIRS_W-1:0] bits;
    input [HPTR_W-1:0] offset;
    integer k;
    begin
      pair_bit = 1'b0;
      for (k = 0; k < PAIRS_W; k = k + 1) begin
        if (offset == k[HPTR_W-1:0]) pair_bit = bits[k];
      end
    end
  endfunction

  wire early_write = rep_valid || adv;
  wire [PCNT_W-1:0] write_count = pair_go ? pair_count : early_count;
  wire [PAIRS_W-1:0] write_bits = pair_go ? pair_bits : early_bits;
  wire [HPTR_W-1:0] ovrb_span = {{(HPTR_W - PCNT_W - 1) {1'b0}}, ovrb_count, 1'b0};
  wire [HPTR_W-1:0] ovr_span = {{(HPTR_W - PCNT_W - 1) {1'b0}}, blk_count, 1'b0};
  wire [HPTR_W-1:0] early_span = {{(HPTR_W - PCNT_W - 1) {1'b0}}, write_count, 1'b0};
  integer position;
  reg [HPTR_W-1:0] ovrb_offset;
  reg [HPTR_W-1:0] ovr_offset;
  reg [HPTR_W-1:0] early_offset;

  always @* begin
    ring_next = ring;
    for (position = 0; position < HIST_LEN; position = position + 1) begin
      ovrb_offset  = position[HPTR_W-1:0] - ovrb_hptr;
      ovr_offset   = position[HPTR_W-1:0] - p1_hptr;
      early_offset = position[HPTR_W-1:0] - early_ptr;
      if (b_ovr) begin
        if (ovrb_offset < ovrb_span) ring_next[position] = pair_bit(ovrb_bits, ovrb_offset);
      end else if (override) begin
        if (ovr_offset < ovr_span) ring_next[position] = pair_bit(blk_bits, ovr_offset);
      end else if (early_write) begin
        if (early_offset < early_span) ring_next[position] = pair_bit(write_bits, early_offset);
      end
    end
  end

  assign ptr_next = b_ovr ? ovrb_hptr + ovrb_span :
                    (override ? p1_hptr + ovr_span :
                    (early_write ? early_ptr + early_span : ptr));

endmodule
