// P0 prediction from the micro-BTB hit, and the pair that a trace entry can issue.
`include "lfe_defs.vh"

module lfe_npc_p0 (
    input wire [`LFE_VA_W-`LFE_WIN_OFF_W-1:0] window,
    input wire                                suppress,
    input wire                                pair_disable,
    input wire [               `LFE_VA_W-1:0] ras_top,

    // micro-BTB hit
    input wire [`LFE_UBTB_ENTRIES-1:0] hit,
    input wire [      `LFE_HOFF_W-1:0] hit_end,
    input wire [      `LFE_XFER_W-1:0] hit_kind,
    input wire [        `LFE_VA_W-1:0] hit_next,
    input wire [        `LFE_VA_W-2:0] hit_fall,
    input wire [                  3:0] hit_xend,
    input wire [  `LFE_GHIST_BITS-1:0] hit_xbits,
    input wire [  `LFE_BLK_HCNT_W-1:0] hit_pre_cnt,
    input wire [ `LFE_BLK_HBITS_W-1:0] hit_pre_bits,
    input wire                         hit_ctr_taken,
    input wire                         hit_taken,
    input wire                         hit_trace,
    input wire [  `LFE_RAS_PCNT_W-1:0] hit_pcnt,
    input wire                         hit_pair,
    input wire [      `LFE_XFER_W-1:0] hit_b_kind,
    input wire                         hit_b_taken,
    input wire [        `LFE_VA_W-2:0] hit_b_fall,
    input wire [  `LFE_BLK_HCNT_W-1:0] hit_b_count,
    input wire [ `LFE_BLK_HBITS_W-1:0] hit_b_bits,

    // prediction of the block in P0
    output wire                                p0_hit,
    output wire [             `LFE_HOFF_W-1:0] p0_end,
    output wire [             `LFE_XFER_W-1:0] p0_kind,
    output wire                                p0_taken,
    output wire                                p0_trace,
    output wire [         `LFE_RAS_PCNT_W-1:0] p0_pcnt,
    output wire [`LFE_VA_W-`LFE_WIN_OFF_W-1:0] p0_win_next,
    output wire [               `LFE_VA_W-1:0] p0_fall,
    output wire [               `LFE_VA_W-1:0] p0_next,
    output wire [         `LFE_BLK_HCNT_W-1:0] p0_count,
    output reg  [        `LFE_BLK_HBITS_W-1:0] p0_bits,
    output wire [                         1:0] p0_ras_op,

    // pair
    output wire                        pair_want,
    output wire [ `LFE_BLK_HCNT_W-1:0] pair_count,
    output reg  [`LFE_BLK_HBITS_W-1:0] pair_bits,
    output wire [       `LFE_VA_W-1:0] b_fall,
    output wire [                 1:0] b_ras_op
);

  // WIDTHS
  localparam integer VA_W = `LFE_VA_W;
  localparam integer HBITS_W = `LFE_GHIST_BITS;
  localparam integer PAIRS_W = `LFE_BLK_HBITS_W;
  localparam integer PCNT_W = `LFE_BLK_HCNT_W;
  localparam integer WIN_OFF_W = `LFE_WIN_OFF_W;
  localparam integer WIN_W = VA_W - WIN_OFF_W;

  localparam [WIN_W-1:0] WIN_ONE = {{(WIN_W - 1) {1'b0}}, 1'b1};
  localparam [PCNT_W-1:0] PAIRS_MAX = 2'd3;
  localparam [PCNT_W:0] PAIR_BITS_MAX = 3'd3;

  localparam [1:0] RAS_NONE = 2'd0;

  `include "lfe_hist_hash.vh"

  `include "lfe_ras_action.vh"

  // Pairs past the count read zero.
  function [PAIRS_W-1:0] pairs_mask;
    input [PCNT_W-1:0] count;
    begin
      case (count)
        2'd0: pairs_mask = 6'b000000;
        2'd1: pairs_mask = 6'b000011;
        2'd2: pairs_mask = 6'b001111;
        default: pairs_mask = 6'b111111;
      endcase
    end
  endfunction

  // P0 PREDICTION
  // A return takes the return-stack top, which already holds every older block's action.
  assign p0_hit   = |hit;
  assign p0_end   = p0_hit ? hit_end : `LFE_HOFF_WIN_END;
  assign p0_kind  = p0_hit ? hit_kind : `LFE_XFER_NONE;
  assign p0_taken = p0_hit && ((hit_kind == `LFE_XFER_COND) ? hit_ctr_taken : hit_taken);
  assign p0_trace = p0_hit && hit_trace;
  assign p0_pcnt  = p0_hit ? hit_pcnt : {`LFE_RAS_PCNT_W{1'b0}};

  // A return to the block's own push takes the stored next PC and pair, not the stack top.
  wire p0_return = p0_taken && ((hit_kind == `LFE_XFER_RET) || (hit_kind == `LFE_XFER_CORET)) &&
                   (p0_pcnt == {`LFE_RAS_PCNT_W{1'b0}});

  assign p0_win_next = window + WIN_ONE;
  assign p0_fall = p0_hit ? {hit_fall, 1'b0} : {p0_win_next, {WIN_OFF_W{1'b0}}};

  assign p0_next = p0_return ? ras_top : ((p0_taken || p0_trace) ? hit_next : p0_fall);
  wire [HBITS_W-1:0] p0_exit_pair = p0_return ? hist_hash(hit_xend, ras_top[4:1]) : hit_xbits;
  wire [ PCNT_W-1:0] p0_pre_cnt = p0_hit ? hit_pre_cnt : {PCNT_W{1'b0}};
  assign p0_count = (p0_taken && (p0_pre_cnt != PAIRS_MAX)) ? p0_pre_cnt + 2'd1 : p0_pre_cnt;

  always @* begin
    p0_bits = p0_hit ? hit_pre_bits & pairs_mask(p0_pre_cnt) : {PAIRS_W{1'b0}};
    case (p0_pre_cnt)
      2'd0: p0_bits[1:0] = p0_bits[1:0] | ({HBITS_W{p0_taken}} & p0_exit_pair);
      2'd1: p0_bits[3:2] = p0_bits[3:2] | ({HBITS_W{p0_taken}} & p0_exit_pair);
      2'd2: p0_bits[5:4] = p0_bits[5:4] | ({HBITS_W{p0_taken}} & p0_exit_pair);
      default: p0_bits = p0_bits;
    endcase
  end

  assign p0_ras_op = p0_taken ? ras_action(p0_kind) : RAS_NONE;

  // P0 PAIR
  // Only a trace block without any return-stack action starts a pair, and the two blocks
  // together take at most three history pairs, so that P0 applies B's return-stack summary and
  // one history update of today's width. The micro-BTB learns only such pairs, and the checks
  // here keep a stale entry from breaking the rule.
  wire [PCNT_W:0] pair_total = {1'b0, p0_count} + {1'b0, hit_b_count};
  assign pair_want = p0_hit && hit_pair && hit_trace && !pair_disable && !suppress && (ras_action(
      hit_kind
  ) == RAS_NONE) && (hit_pcnt == {`LFE_RAS_PCNT_W{1'b0}}) && (pair_total <= PAIR_BITS_MAX);
  assign pair_count = pair_total[PCNT_W-1:0];

  always @* begin
    case (p0_count)
      2'd0: pair_bits = hit_b_bits;
      2'd1: pair_bits = {hit_b_bits[3:0], p0_bits[1:0]};
      2'd2: pair_bits = {hit_b_bits[1:0], p0_bits[3:0]};
      default: pair_bits = p0_bits;
    endcase
  end

  assign b_fall   = {hit_b_fall, 1'b0};
  assign b_ras_op = hit_b_taken ? ras_action(hit_b_kind) : RAS_NONE;

endmodule
