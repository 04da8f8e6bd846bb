// Pair learning and the pair writes of the micro-BTB.
`include "lfe_defs.vh"

module lfe_npc_learn (
    input wire clk,
    input wire rst_n,
    input wire rep_valid,

    // P1 block
    input wire                        p1_fire,
    input wire                        p1_pair,
    input wire                        p1_uhit,
    input wire                        p1_utrace,
    input wire [ `LFE_UBTB_IDX_W-1:0] p1_uidx,
    input wire [       `LFE_VA_W-1:0] p1_start,
    input wire                        blk_trace,
    input wire [     `LFE_HOFF_W-1:0] blk_end,
    input wire [     `LFE_XFER_W-1:0] blk_kind,
    input wire                        blk_taken,
    input wire [       `LFE_VA_W-1:0] blk_next,
    input wire [       `LFE_VA_W-1:0] blk_fall,
    input wire [ `LFE_BLK_HCNT_W-1:0] blk_count,
    input wire [`LFE_BLK_HBITS_W-1:0] blk_bits,
    input wire [ `LFE_RAS_PCNT_W-1:0] blk_pcnt,
    input wire [       `LFE_VA_W-1:0] blk_ptop,

    // P1B block
    input wire                        p1b_write,
    input wire                        p1b_fire,
    input wire                        p1b_fix,
    input wire                        p1b_cut,
    input wire [ `LFE_UBTB_IDX_W-1:0] p1b_aidx,
    input wire [       `LFE_VA_W-1:0] p1b_astart,
    input wire [ `LFE_BLK_HCNT_W-1:0] p1b_acount,
    input wire [     `LFE_HOFF_W-1:0] blkb_end,
    input wire [     `LFE_XFER_W-1:0] blkb_kind,
    input wire                        blkb_taken,
    input wire [       `LFE_VA_W-1:0] blkb_next,
    input wire [       `LFE_VA_W-1:0] blkb_fall,
    input wire [ `LFE_BLK_HCNT_W-1:0] blkb_count,
    input wire [`LFE_BLK_HBITS_W-1:0] blkb_bits,
    input wire [ `LFE_RAS_PCNT_W-1:0] blkb_pcnt,
    input wire [       `LFE_VA_W-1:0] blkb_ptop,

    // micro-BTB pair write and cut
    output wire                        pair_write,
    output wire [ `LFE_UBTB_IDX_W-1:0] pair_idx,
    output wire [       `LFE_VA_W-1:0] pair_start,
    output wire [     `LFE_HOFF_W-1:0] pair_end,
    output wire [     `LFE_XFER_W-1:0] pair_kind,
    output wire                        pair_taken,
    output wire [       `LFE_VA_W-1:0] pair_next,
    output wire [       `LFE_VA_W-1:0] pair_fall,
    output wire [ `LFE_BLK_HCNT_W-1:0] pair_count,
    output wire [`LFE_BLK_HBITS_W-1:0] pair_bits,
    output wire [ `LFE_RAS_PCNT_W-1:0] pair_pcnt,
    output wire [       `LFE_VA_W-1:0] pair_ptop,
    output wire                        pair_cut
);

  // WIDTHS
  localparam integer VA_W = `LFE_VA_W;
  localparam integer XFER_W = `LFE_XFER_W;
  localparam integer PCNT_W = `LFE_BLK_HCNT_W;
  localparam integer UIDX_W = `LFE_UBTB_IDX_W;

  localparam [PCNT_W:0] PAIR_BITS_MAX = 3'd3;
  localparam [1:0] RAS_NONE = 2'd0;

  `include "lfe_ras_action.vh"

  function is_return;
    input [XFER_W-1:0] kind;
    begin
      is_return = (kind == `LFE_XFER_RET) || (kind == `LFE_XFER_CORET);
    end
  endfunction

  // LEARNING FROM P1
  // The last block written from P1 is remembered while it can start a pair: a trace block
  // issued alone from a trace entry of the micro-BTB, with no return-stack action. The next
  // block written from P1 then becomes its B when it is a trace block that does not exit by a
  // return and the two fit one history update. A write of B from P1B ends the chance.
  reg last_ok_reg;
  reg [UIDX_W-1:0] last_idx_reg;
  reg [VA_W-1:0] last_start_reg;
  reg [PCNT_W-1:0] last_count_reg;

  wire p1_no_ras = (blk_pcnt == {`LFE_RAS_PCNT_W{1'b0}}) && (ras_action(blk_kind) == RAS_NONE);
  wire p1_can_start = !p1_pair && p1_uhit && p1_utrace && blk_trace && p1_no_ras;
  wire [PCNT_W:0] learn_total = {1'b0, last_count_reg} + {1'b0, blk_count};
  wire learn = p1_fire && !p1b_write && last_ok_reg && blk_trace && !is_return(
      blk_kind
  ) && (learn_total <= PAIR_BITS_MAX);

  always @(posedge clk) begin
    if (!rst_n || rep_valid) begin
      last_ok_reg <= 1'b0;
    end else if (p1_fire) begin
      last_ok_reg <= p1_can_start;
    end else if (p1b_fire) begin
      last_ok_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (p1_fire) begin
      last_idx_reg   <= p1_uidx;
      last_start_reg <= p1_start;
      last_count_reg <= blk_count;
    end
  end

  // FIX FROM P1B
  // A P1B override writes the corrected B into A's entry when it still fits a pair, and cuts
  // the pair otherwise.
  wire [PCNT_W:0] fix_total = {1'b0, p1b_acount} + {1'b0, blkb_count};
  wire fix_fits = !is_return(blkb_kind) && (fix_total <= PAIR_BITS_MAX);
  wire fix_write = p1b_fix && fix_fits;

  assign pair_write = fix_write || learn;
  assign pair_cut   = p1b_cut || (p1b_fix && !fix_fits);
  assign pair_idx   = fix_write ? p1b_aidx : last_idx_reg;
  assign pair_start = fix_write ? p1b_astart : last_start_reg;
  assign pair_end   = fix_write ? blkb_end : blk_end;
  assign pair_kind  = fix_write ? blkb_kind : blk_kind;
  assign pair_taken = fix_write ? blkb_taken : blk_taken;
  assign pair_next  = fix_write ? blkb_next : blk_next;
  assign pair_fall  = fix_write ? blkb_fall : blk_fall;
  assign pair_count = fix_write ? blkb_count : blk_count;
  assign pair_bits  = fix_write ? blkb_bits : blk_bits;
  assign pair_pcnt  = fix_write ? blkb_pcnt : blk_pcnt;
  assign pair_ptop  = fix_write ? blkb_ptop : blk_ptop;

endmodule
