// P1 block formation: trace selection, BTB window block or the micro-BTB's block.
`include "lfe_defs.vh"

module lfe_npc_p1 #(
    parameter integer XFERS = 4  // BTB transfers per window
) (
    // block in P1
    /* verilator lint_off UNUSEDSIGNAL */
    // block starts are even
    input wire [`LFE_VA_W-1:0] start,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`LFE_VA_W-1:`LFE_WIN_OFF_W] win_next,  // window after the start's
    input wire suppress,  // trace lookup suppressed
    input wire [`LFE_VA_W-1:0] ras_top,  // return-stack top at the block start

    // P0 prediction of the block
    input wire                        p0_hit,
    input wire                        p0_trace,
    input wire                        p0_repaired,  // entry written by a repair, not confirmed
    input wire [     `LFE_HOFF_W-1:0] p0_end,
    input wire                        p0_taken,
    input wire [     `LFE_XFER_W-1:0] p0_kind,
    input wire [       `LFE_VA_W-1:0] p0_next,
    input wire [       `LFE_VA_W-1:0] p0_fall,
    input wire [ `LFE_BLK_HCNT_W-1:0] p0_count,
    input wire [`LFE_BLK_HBITS_W-1:0] p0_bits,

    // BTB
    input wire                         btb_hit,
    input wire [            XFERS-1:0] btb_valid,
    input wire [XFERS*`LFE_HOFF_W-1:0] btb_end,
    input wire [XFERS*`LFE_XFER_W-1:0] btb_kind,
    input wire [            XFERS-1:0] btb_target_ok,  // target within the stored reach
    input wire [  XFERS*`LFE_VA_W-1:0] btb_target,
    input wire                         btb_meta,  // transfers at or after the start

    // TAGE
    input wire [ `LFE_TAGE_SLOTS-1:0] tage_pred,
    input wire [`LFE_TAGE_META_W-1:0] tage_meta,

    // ITT
    input wire                       itt_hit,
    input wire [      `LFE_VA_W-1:0] itt_target,
    input wire [`LFE_ITT_META_W-1:0] itt_meta,

    // trace selection
    input wire                              tc_hit,
    input wire [         `LFE_TC_LEN_W-1:0] tc_len,
    input wire [`LFE_XRECS*`LFE_XREC_W-1:0] tc_xrec,
    input wire [  `LFE_XRECS*`LFE_VA_W-1:0] tc_xret,
    input wire [           `LFE_XFER_W-1:0] tc_exit_kind,
    input wire                              tc_exit_taken,
    input wire [             `LFE_VA_W-1:0] tc_exit_next,
    input wire [             `LFE_VA_W-1:0] tc_exit_fall,
    input wire [                       3:0] tc_exit_end,

    // final block
    output reg                                  blk_trace,
    output reg  [                `LFE_VA_W-1:0] blk_next,
    output reg  [              `LFE_HOFF_W-1:0] blk_end,
    output reg                                  blk_taken,
    output reg  [              `LFE_XFER_W-1:0] blk_kind,
    output reg  [          `LFE_BLK_HCNT_W-1:0] blk_count,
    output reg  [         `LFE_BLK_HBITS_W-1:0] blk_bits,
    output reg  [   `LFE_XRECS*`LFE_XREC_W-1:0] blk_xrec,
    output wire [              `LFE_META_W-1:0] blk_meta,
    output reg  [                `LFE_VA_W-1:0] blk_fall,
    output wire [                          1:0] blk_ras_op,
    output reg  [          `LFE_RAS_PCNT_W-1:0] blk_pcnt,    // embedded pushes
    output reg  [`LFE_RAS_PUSHES*`LFE_VA_W-1:0] blk_push,
    output reg  [                `LFE_VA_W-1:0] blk_ptop,    // address they leave on top

    // micro-BTB form of the block
    output reg  [                 3:0] exit_end,   // exit end address bits [4:1]
    output wire [ `LFE_GHIST_BITS-1:0] exit_bits,  // pair of the exit when taken
    output wire [ `LFE_BLK_HCNT_W-1:0] pre_count,  // pairs before the exit
    output wire [`LFE_BLK_HBITS_W-1:0] pre_bits,

    // the block differs from P0's in next PC, pairs, exit kind or push address
    output wire differs,

    // the repaired entry's block stands against the BTB, or the BTB agrees with it
    output wire kept,
    output wire confirms
);

  // WIDTHS
  localparam integer VA_W = `LFE_VA_W;
  localparam integer HOFF_W = `LFE_HOFF_W;
  localparam integer XFER_W = `LFE_XFER_W;
  localparam integer WIN_OFF_W = `LFE_WIN_OFF_W;
  localparam integer WIN_W = VA_W - WIN_OFF_W;
  localparam integer HBITS_W = `LFE_GHIST_BITS;
  localparam integer PAIRS_W = `LFE_BLK_HBITS_W;
  localparam integer PCNT_W = `LFE_BLK_HCNT_W;
  localparam integer XRECS = `LFE_XRECS;
  localparam integer XREC_W = `LFE_XREC_W;
  localparam integer XPOS_W = `LFE_XREC_POS_W;
  localparam integer RANK_W = 2;

  localparam [PCNT_W-1:0] PAIRS_MAX = 2'd3;
  localparam [RANK_W-1:0] THIRD = 2'd2;

  localparam [1:0] RAS_NONE = 2'd0;
  localparam [1:0] RAS_PUSH = 2'd1;
  localparam [1:0] RAS_POP = 2'd2;
  localparam [1:0] RAS_POP_PUSH = 2'd3;

  `include "lfe_hist_hash.vh"

  `include "lfe_ras_action.vh"

  function is_indirect;
    input [XFER_W-1:0] kind;
    begin
      is_indirect = (kind == `LFE_XFER_JALR) || (kind == `LFE_XFER_ICALL) ||
                    (kind == `LFE_XFER_RET) || (kind == `LFE_XFER_CORET);
    end
  endfunction

  // Target of a jalr kind: the return-stack top for returns, else the ITT, else the fallback.
  function [VA_W-1:0] indirect_target;
    input [XFER_W-1:0] kind;
    input [VA_W-1:0] stack_top;
    input table_hit;
    input [VA_W-1:0] table_target;
    input [VA_W-1:0] fallback;
    begin
      if ((kind == `LFE_XFER_RET) || (kind == `LFE_XFER_CORET)) indirect_target = stack_top;
      else if (table_hit) indirect_target = table_target;
      else indirect_target = fallback;
    end
  endfunction

  wire [WIN_W-1:0] win = start[VA_W-1:WIN_OFF_W];
  wire [3:0] offset = start[4:1];

  // Slots past the third conditional have no prediction.
  wire [3:0] slot_pred = {1'b0, tage_pred};

  // BTB TRANSFERS IN OFFSET ORDER
  // A transfer belongs to the block when it ends after the start. Rank orders the block's
  // transfers by end, and the conditional rank picks the TAGE slot.
  reg [XFERS-1:0] in_range;
  reg [XFERS-1:0] is_cond;
  reg [XFERS*RANK_W-1:0] rank;
  reg [XFERS*RANK_W-1:0] cond_rank;
  reg [XFERS-1:0] predicted;
  reg [XFERS-1:0] ends_block;
  integer i;
  integer j;

  always @* begin
    for (i = 0; i < XFERS; i = i + 1) begin
      in_range[i] = btb_hit && btb_valid[i] && (btb_kind[i*XFER_W+:XFER_W] != `LFE_XFER_NONE) &&
                    (btb_end[i*HOFF_W+:HOFF_W] > {1'b0, offset});
      is_cond[i] = btb_kind[i*XFER_W+:XFER_W] == `LFE_XFER_COND;
    end
    for (i = 0; i < XFERS; i = i + 1) begin
      rank[i*RANK_W+:RANK_W] = {RANK_W{1'b0}};
      cond_rank[i*RANK_W+:RANK_W] = {RANK_W{1'b0}};
      for (j = 0; j < XFERS; j = j + 1) begin
        if ((j != i) && in_range[j] &&
            ((btb_end[j*HOFF_W+:HOFF_W] < btb_end[i*HOFF_W+:HOFF_W]) ||
             ((btb_end[j*HOFF_W+:HOFF_W] == btb_end[i*HOFF_W+:HOFF_W]) && (j < i)))) begin
          rank[i*RANK_W+:RANK_W] = rank[i*RANK_W+:RANK_W] + 2'd1;
          if (is_cond[j]) cond_rank[i*RANK_W+:RANK_W] = cond_rank[i*RANK_W+:RANK_W] + 2'd1;
        end
      end
    end
    // The third conditional ends the block whatever its direction.
    for (i = 0; i < XFERS; i = i + 1) begin
      predicted[i] = is_cond[i] ? slot_pred[cond_rank[i*RANK_W+:RANK_W]] : 1'b1;
      ends_block[i] = in_range[i] &&
                      (predicted[i] || (is_cond[i] && (cond_rank[i*RANK_W+:RANK_W] == THIRD)));
    end
  end

  // WINDOW EXIT
  reg [XFERS-1:0] exit_sel;
  reg [XFERS-1:0] included;
  reg [RANK_W-1:0] exit_rank;
  reg [HOFF_W-1:0] exit_hoff;
  reg [XFER_W-1:0] exit_kind;
  reg [VA_W-1:0] exit_target;
  reg exit_target_ok;
  reg exit_taken;
  integer k;

  always @* begin
    exit_sel = {XFERS{1'b0}};
    for (i = 0; i < XFERS; i = i + 1) begin
      exit_sel[i] = ends_block[i];
      for (j = 0; j < XFERS; j = j + 1) begin
        if (ends_block[j] && (rank[j*RANK_W+:RANK_W] < rank[i*RANK_W+:RANK_W])) begin
          exit_sel[i] = 1'b0;
        end
      end
    end
    exit_rank = {RANK_W{1'b0}};
    exit_hoff = {HOFF_W{1'b0}};
    exit_kind = `LFE_XFER_NONE;
    exit_target = {VA_W{1'b0}};
    exit_target_ok = 1'b0;
    exit_taken = 1'b0;
    for (k = 0; k < XFERS; k = k + 1) begin
      if (exit_sel[k]) begin
        exit_rank = rank[k*RANK_W+:RANK_W];
        exit_hoff = btb_end[k*HOFF_W+:HOFF_W];
        exit_kind = btb_kind[k*XFER_W+:XFER_W];
        exit_target = btb_target[k*VA_W+:VA_W];
        exit_target_ok = btb_target_ok[k];
        exit_taken = predicted[k];
      end
    end
    for (i = 0; i < XFERS; i = i + 1) begin
      included[i] = in_range[i] && (!(|exit_sel) || (rank[i*RANK_W+:RANK_W] <= exit_rank));
    end
  end

  // A block without a taken exit runs to the window end, or 2 bytes into the next window
  // when its last recorded conditional straddles, so that no record lies past the end. It
  // also ends there when P0 predicted that, because predecode trains the micro-BTB with a
  // straddling last instruction that the BTB does not record.
  reg [XFERS-1:0] straddles;
  always @* begin
    for (i = 0; i < XFERS; i = i + 1) begin
      straddles[i] = in_range[i] && (btb_end[i*HOFF_W+:HOFF_W] == `LFE_HOFF_STRADDLE);
    end
  end

  wire window_exit = |exit_sel;
  wire seq_straddle = (p0_hit && !p0_trace && !p0_taken && (p0_end == `LFE_HOFF_STRADDLE)) ||
                      (|straddles);
  wire [HOFF_W-1:0] w_end = window_exit ? exit_hoff :
                            (seq_straddle ? `LFE_HOFF_STRADDLE : `LFE_HOFF_WIN_END);
  wire [VA_W-1:0] w_fall = {w_end[HOFF_W-1] ? win_next : win, w_end[HOFF_W-2:0], 1'b0};
  wire w_taken = window_exit && exit_taken;
  // A direct target that the BTB cannot reach from its stored low bits is P0's guess.
  wire [VA_W-1:0] w_direct = exit_target_ok ? exit_target : p0_next;
  wire w_indirect = is_indirect(exit_kind);
  wire [VA_W-1:0] w_indirect_target = indirect_target(
      exit_kind, ras_top, itt_hit, itt_target, w_direct
  );
  wire [VA_W-1:0] w_target = w_indirect ? w_indirect_target : w_direct;
  wire [VA_W-1:0] w_next = w_taken ? w_target : w_fall;
  wire [HBITS_W-1:0] w_pair = hist_hash(w_end[3:0], w_next[4:1]);

  reg [XRECS*XREC_W-1:0] w_xrec;
  always @* begin
    w_xrec = {XRECS * XREC_W{1'b0}};
    for (k = 0; k < XRECS; k = k + 1) begin
      for (i = 0; i < XFERS; i = i + 1) begin
        if (included[i] && (rank[i*RANK_W+:RANK_W] == k[RANK_W-1:0])) begin
          w_xrec[k*XREC_W+`LFE_XREC_VALID_BIT] = 1'b1;
          w_xrec[k*XREC_W+`LFE_XREC_POS_LSB+:XPOS_W] = btb_end[i*HOFF_W+:HOFF_W];
          w_xrec[k*XREC_W+`LFE_XREC_KIND_LSB+:XFER_W] = btb_kind[i*XFER_W+:XFER_W];
          w_xrec[k*XREC_W+`LFE_XREC_TAKEN_BIT] = exit_sel[i] && exit_taken;
          w_xrec[k*XREC_W+`LFE_XREC_HBITS_LSB+:HBITS_W] = exit_sel[i] ? w_pair : 2'b00;
        end
      end
    end
  end

  // EMBEDDED CALLS
  // The descriptor gives the return address of every call record, so the pushes are only
  // gathered in record order.
  localparam integer PUSHES = `LFE_RAS_PUSHES;
  localparam integer RCNT_W = `LFE_RAS_PCNT_W;

  wire [XRECS-1:0] t_push_rec;
  wire [RCNT_W-1:0] t_pcnt;
  /* verilator lint_off UNUSEDSIGNAL */
  // a trace exit takes its action from its kind
  wire [1:0] t_rec_op;
  wire t_rec_exit;
  /* verilator lint_on UNUSEDSIGNAL */

  lfe_ras_acts u_trace_acts (
      .trace        (1'b1),
      .len          (tc_len),
      .end_hoff     ({HOFF_W{1'b0}}),
      .kind         (tc_exit_kind),
      .taken        (tc_exit_taken),
      .xrec         (tc_xrec),
      .push_rec     (t_push_rec),
      .pcnt         (t_pcnt),
      .exit_op      (t_rec_op),
      .exit_from_rec(t_rec_exit)
  );

  reg [PUSHES*VA_W-1:0] t_push;
  reg [RCNT_W-1:0] t_fill;
  always @* begin
    t_push = {PUSHES * VA_W{1'b0}};
    t_fill = {RCNT_W{1'b0}};
    for (k = 0; k < XRECS; k = k + 1) begin
      if (t_push_rec[k]) begin
        t_push[t_fill*VA_W+:VA_W] = tc_xret[k*VA_W+:VA_W];
        t_fill = t_fill + 1'b1;
      end
    end
  end

  wire [RCNT_W-1:0] t_last_idx = t_pcnt - 1'b1;
  // Index 3 is never read with a push behind it, and reads zero.
  wire [(PUSHES+1)*VA_W-1:0] t_push_pad = {{VA_W{1'b0}}, t_push};
  wire [VA_W-1:0] t_last_push = t_push_pad[t_last_idx*VA_W+:VA_W];
  wire [VA_W-1:0] t_stack_top = (t_pcnt != {RCNT_W{1'b0}}) ? t_last_push : ras_top;

  // TRACE BLOCK
  // The pair of a jalr exit is hashed here from the line's exit end and the target that the
  // return stack or the ITT gives, and every other pair comes with its record. A return after
  // an embedded call returns to that call's push.
  wire t_indirect = is_indirect(tc_exit_kind);
  wire [VA_W-1:0] t_indirect_target = indirect_target(
      tc_exit_kind, t_stack_top, itt_hit, itt_target, p0_next
  );
  wire [VA_W-1:0] t_next = t_indirect ? t_indirect_target : tc_exit_next;
  wire [HBITS_W-1:0] t_exit_pair = hist_hash(tc_exit_end, t_next[4:1]);

  reg [XRECS*XREC_W-1:0] t_xrec;
  reg [PAIRS_W-1:0] t_bits;
  reg [PCNT_W-1:0] t_count;

  always @* begin
    t_xrec  = tc_xrec;
    t_bits  = {PAIRS_W{1'b0}};
    t_count = {PCNT_W{1'b0}};
    for (k = 0; k < XRECS; k = k + 1) begin
      if (is_indirect(t_xrec[k*XREC_W+`LFE_XREC_KIND_LSB+:XFER_W])) begin
        t_xrec[k*XREC_W+`LFE_XREC_HBITS_LSB+:HBITS_W] = t_exit_pair;
      end
      if (t_xrec[k*XREC_W+`LFE_XREC_VALID_BIT] && t_xrec[k*XREC_W+`LFE_XREC_TAKEN_BIT] &&
          (t_count != PAIRS_MAX)) begin
        t_bits[t_count*HBITS_W+:HBITS_W] = t_xrec[k*XREC_W+`LFE_XREC_HBITS_LSB+:HBITS_W];
        t_count = t_count + 2'd1;
      end
    end
  end

  // BTB AGAINST A REPAIRED BLOCK
  // The BTB contradicts the micro-BTB's window block (end E, kind K) with a transfer that
  // would end the block before E whatever TAGE says, another kind or direct target at E, or
  // an instruction end at 16 beside a straddler ending at 17 (or the reverse when the block
  // can fall through at 16). It also contradicts a taken exit that it does not hold. A
  // conditional before E, or at the end of a block without exit, only adds a direction.
  reg [XFERS-1:0] contradicts;
  reg [XFERS-1:0] holds_exit;
  reg [XFERS-1:0] beyond_exit;
  reg [XFERS-1:0] third_before;
  reg [HOFF_W-1:0] x_end;
  reg [XFER_W-1:0] x_kind;
  reg x_before;
  reg x_at_end;
  reg x_same_kind;
  integer c;

  // A transfer of P0's kind is direct when P0's exit is. The function stays out of the loop,
  // because the proof's reader gives its variable one driver per calling block.
  wire p0_direct = !is_indirect(p0_kind);

  always @* begin
    for (c = 0; c < XFERS; c = c + 1) begin
      x_end = btb_end[c*HOFF_W+:HOFF_W];
      x_kind = btb_kind[c*XFER_W+:XFER_W];
      x_before = x_end < p0_end;
      x_at_end = x_end == p0_end;
      x_same_kind = x_kind == p0_kind;
      holds_exit[c] = in_range[c] && x_at_end && x_same_kind;
      beyond_exit[c] = in_range[c] && !x_before && !x_at_end;
      third_before[c] = in_range[c] && x_before && is_cond[c] &&
          (cond_rank[c*RANK_W+:RANK_W] == THIRD);
      contradicts[c] = in_range[c] && (
          (x_before && !is_cond[c]) ||
          (x_at_end && !x_same_kind && !((p0_kind == `LFE_XFER_NONE) && is_cond[c])) ||
          (x_at_end && x_same_kind && p0_taken && p0_direct && btb_target_ok[c] &&
           (btb_target[c*VA_W+:VA_W] != p0_next)) ||
          ((p0_end == `LFE_HOFF_STRADDLE) && (x_end == `LFE_HOFF_WIN_END)) ||
          ((p0_end == `LFE_HOFF_WIN_END) && (x_end == `LFE_HOFF_STRADDLE) &&
           ((p0_kind == `LFE_XFER_NONE) || (p0_kind == `LFE_XFER_COND))));
    end
  end

  // P1 sees only the first four transfers after the start, and a block ends at its third
  // conditional, so an exit is missing only where the BTB shows every transfer up to it and
  // its block would reach it. Otherwise the mark would stay and keep TAGE off the block.
  wire exit_visible = (|beyond_exit) || !(&in_range);
  wire exit_missing = p0_taken && (p0_kind != `LFE_XFER_NONE) && !(|holds_exit) &&
      exit_visible && !(|third_before);
  wire btb_conflict = (|contradicts) || exit_missing;

  // P0 BLOCK KEPT
  // Without a trace hit and without a BTB transfer for the block, the micro-BTB's window
  // block stands, because it may hold an exit learned from a repair that the BTB has not
  // trained yet. A block that a repair wrote also stands against BTB transfers that
  // contradict it, until a commit of it teaches the BTB.
  wire use_trace = tc_hit && !suppress;
  wire p0_window = !use_trace && p0_hit && !p0_trace;
  wire use_p0 = p0_window && (!(|in_range) || (p0_repaired && btb_conflict));

  assign kept = use_p0 && (|in_range);
  assign confirms = p0_window && p0_repaired && !btb_conflict;

  reg [XRECS*XREC_W-1:0] p0_xrec;
  always @* begin
    p0_xrec = {XRECS * XREC_W{1'b0}};
    if (p0_kind != `LFE_XFER_NONE) begin
      p0_xrec[`LFE_XREC_VALID_BIT] = 1'b1;
      p0_xrec[`LFE_XREC_POS_LSB+:XPOS_W] = p0_end;
      p0_xrec[`LFE_XREC_KIND_LSB+:XFER_W] = p0_kind;
      p0_xrec[`LFE_XREC_TAKEN_BIT] = p0_taken;
      p0_xrec[`LFE_XREC_HBITS_LSB+:HBITS_W] = p0_bits[HBITS_W-1:0];
    end
  end

  // FINAL BLOCK
  always @* begin
    if (use_trace) begin
      blk_trace = 1'b1;
      blk_next  = t_next;
      blk_end   = {1'b0, tc_exit_end};
      blk_taken = tc_exit_taken;
      blk_kind  = tc_exit_kind;
      blk_count = t_count;
      blk_bits  = t_bits;
      blk_xrec  = t_xrec;
      blk_fall  = tc_exit_fall;
      exit_end  = tc_exit_end;
    end else if (use_p0) begin
      blk_trace = 1'b0;
      blk_next  = p0_next;
      blk_end   = p0_end;
      blk_taken = p0_taken;
      blk_kind  = p0_kind;
      blk_count = p0_count;
      blk_bits  = p0_bits;
      blk_xrec  = p0_xrec;
      blk_fall  = p0_fall;
      exit_end  = p0_end[3:0];
    end else begin
      blk_trace = 1'b0;
      blk_next  = w_next;
      blk_end   = w_end;
      blk_taken = w_taken;
      blk_kind  = window_exit ? exit_kind : `LFE_XFER_NONE;
      blk_count = w_taken ? 2'd1 : 2'd0;
      blk_bits  = {{(PAIRS_W - HBITS_W) {1'b0}}, w_taken ? w_pair : 2'b00};
      blk_xrec  = w_xrec;
      blk_fall  = w_fall;
      exit_end  = w_end[3:0];
    end
  end

  assign blk_meta[`LFE_META_TAGE_LSB+:`LFE_TAGE_META_W] = tage_meta;
  assign blk_meta[`LFE_META_BTB_LSB+`LFE_BTB_META_SEEN] = btb_meta;
  assign blk_meta[`LFE_META_BTB_LSB+`LFE_BTB_META_KEPT] = kept;
  assign blk_meta[`LFE_META_ITT_LSB+:`LFE_ITT_META_W] = itt_meta;
  assign blk_ras_op = blk_taken ? ras_action(blk_kind) : RAS_NONE;

  // RETURN-STACK SUMMARY
  wire [RCNT_W-1:0] ptop_last = blk_pcnt - 2'd1;
  wire [RCNT_W-1:0] ptop_second = blk_pcnt - 2'd2;
  wire [(PUSHES+1)*VA_W-1:0] blk_push_pad = {{VA_W{1'b0}}, blk_push};

  always @* begin
    blk_pcnt = use_trace ? t_pcnt : {RCNT_W{1'b0}};
    blk_push = use_trace ? t_push : {PUSHES * VA_W{1'b0}};
    blk_ptop = {VA_W{1'b0}};
    if ((blk_ras_op == RAS_NONE) && (blk_pcnt != {RCNT_W{1'b0}})) begin
      blk_ptop = blk_push_pad[ptop_last*VA_W+:VA_W];
    end else if ((blk_ras_op == RAS_POP) && (blk_pcnt > 2'd1)) begin
      blk_ptop = blk_push_pad[ptop_second*VA_W+:VA_W];
    end
  end

  // MICRO-BTB FORM
  // The exit's pair is the last one when the exit is taken, and the pairs before it are
  // replayed by P0 as they are.
  wire [PCNT_W-1:0] last_pair = blk_count - 2'd1;
  wire [PAIRS_W+HBITS_W-1:0] padded_bits = {{HBITS_W{1'b0}}, blk_bits};
  assign exit_bits = padded_bits[last_pair*HBITS_W+:HBITS_W];
  assign pre_count = (blk_taken && (blk_count != 2'd0)) ? last_pair : blk_count;
  assign pre_bits  = blk_bits & ~({PAIRS_W{1'b1}} << (2 * pre_count));

  // OVERRIDE CHECK
  wire [PAIRS_W-1:0] p0_pairs = p0_bits & ~({PAIRS_W{1'b1}} << (2 * p0_count));
  wire push_exit = (blk_ras_op == RAS_PUSH) || (blk_ras_op == RAS_POP_PUSH);

  assign differs = (blk_next != p0_next) || (blk_count != p0_count) || (blk_bits != p0_pairs) ||
                   (blk_kind != p0_kind) || (push_exit && (blk_fall != p0_fall));

endmodule
