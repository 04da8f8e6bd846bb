// Prediction stages P0 and P1 with the micro-BTB, the history and the predictor units.
`include "lfe_defs.vh"

module lfe_npc (
    input wire clk,
    input wire rst_n,

    // repair from the FTQ
    input wire                        rep_valid,
    input wire                        rep_none,
    input wire                        rep_snap_valid,
    input wire [       `LFE_VA_W-1:0] rep_target,
    input wire                        rep_train,
    /* verilator lint_off UNUSEDSIGNAL */
    // training reads the start and exit fields, repair the snapshot fields
    input wire [      `LFE_BLK_W-1:0] rep_blk,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`LFE_GHIST_PTR_W-1:0] rep_hist_ptr,
    input wire [ `LFE_BLK_HCNT_W-1:0] rep_hist_cnt,
    input wire [`LFE_BLK_HBITS_W-1:0] rep_hist_bits,
    input wire [                 1:0] rep_ras_op,
    /* verilator lint_off UNUSEDSIGNAL */
    // return addresses are even
    input wire [       `LFE_VA_W-1:0] rep_ras_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                        rep_tc_suppress,

    // P1 block to the FTQ
    output wire                  ftq_wr_valid,
    input  wire                  ftq_wr_ready,
    output wire [`LFE_BLK_W-1:0] ftq_wr_blk,
    output wire [ `LFE_VA_W-1:0] ftq_wr_fall,

    // committed block
    input wire                  trn_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the units take the fields they train on
    input wire [`LFE_BLK_W-1:0] trn_blk,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    // the return stack takes committed addresses from its own buffer
    input wire [ `LFE_VA_W-1:0] trn_fall,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire trn2_valid,
    input wire [`LFE_BLK_W-1:0] trn2_blk,

    // trace-cache lookup and P1 selection
    output wire                              tc_lk_valid,
    output wire                              tc_lk_prio,
    output wire [             `LFE_VA_W-1:0] tc_lk_pc,
    input  wire                              tc_lk_ready,
    output wire                              tc_adv,
    output wire [       `LFE_TAGE_SLOTS-1:0] tc_pred,
    input  wire                              tc_hit,
    input  wire                              tc_partial,
    input  wire [         `LFE_TC_WAY_W-1:0] tc_way,
    input  wire [         `LFE_TC_SET_W-1:0] tc_set,
    input  wire [         `LFE_TC_LEN_W-1:0] tc_len,
    input  wire [        `LFE_TC_PATH_W-1:0] tc_path,
    input  wire [`LFE_XRECS*`LFE_XREC_W-1:0] tc_xrec,
    input  wire [  `LFE_XRECS*`LFE_VA_W-1:0] tc_xret,
    input  wire [           `LFE_XFER_W-1:0] tc_exit_kind,
    input  wire                              tc_exit_taken,
    input  wire [             `LFE_VA_W-1:0] tc_exit_next,
    input  wire [             `LFE_VA_W-1:0] tc_exit_fall,
    input  wire [                       3:0] tc_exit_end,

    // events
    output wire override_event
);

  // WIDTHS
  localparam integer VA_W = `LFE_VA_W;
  localparam integer HOFF_W = `LFE_HOFF_W;
  localparam integer XFER_W = `LFE_XFER_W;
  localparam integer HPTR_W = `LFE_GHIST_PTR_W;
  localparam integer HBITS_W = `LFE_GHIST_BITS;
  localparam integer PAIRS_W = `LFE_BLK_HBITS_W;
  localparam integer PCNT_W = `LFE_BLK_HCNT_W;
  localparam integer HIST_LEN = `LFE_GHIST_LEN;
  localparam integer FOLD_W = `LFE_FOLD_W;
  localparam integer CKPT_W = `LFE_RAS_CKPT_W;
  localparam integer ENTRIES = `LFE_UBTB_ENTRIES;
  localparam integer UIDX_W = `LFE_UBTB_IDX_W;
  localparam integer WIN_OFF_W = `LFE_WIN_OFF_W;
  localparam integer WIN_W = VA_W - WIN_OFF_W;
  localparam integer TAG_W = VA_W - 1;
  localparam integer XFERS = 4;
  localparam integer XRECS = `LFE_XRECS;
  localparam integer XREC_W = `LFE_XREC_W;
  localparam integer SLOTS = `LFE_TAGE_SLOTS;

  localparam [WIN_W-1:0] WIN_ONE = {{(WIN_W - 1) {1'b0}}, 1'b1};
  localparam [PCNT_W-1:0] PAIRS_MAX = 2'd3;

  localparam [1:0] RAS_NONE = 2'd0;
  localparam [1:0] RAS_PUSH = 2'd1;
  localparam [1:0] RAS_POP = 2'd2;
  localparam [1:0] RAS_POP_PUSH = 2'd3;

  `include "lfe_hist_hash.vh"

  function [1:0] ras_action;
    input [XFER_W-1:0] kind;
    begin
      case (kind)
        `LFE_XFER_CALL, `LFE_XFER_ICALL: ras_action = RAS_PUSH;
        `LFE_XFER_RET: ras_action = RAS_POP;
        `LFE_XFER_CORET: ras_action = RAS_POP_PUSH;
        default: ras_action = RAS_NONE;
      endcase
    end
  endfunction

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

  // P0 STATE
  reg p0_valid_reg;
  reg p0_read_reg;  // the arrays have been read for the block in P0
  reg [VA_W-1:0] pc_reg;
  reg p0_suppress_reg;  // trace lookup suppressed for the block in P0

  // P1 STATE
  reg p1_valid_reg;
  reg p1_done_reg;  // the override of the block in P1 has been applied
  reg [VA_W-1:0] p1_start_reg;
  reg [WIN_W-1:0] p1_win_next_reg;
  reg p1_suppress_reg;
  reg [HPTR_W-1:0] p1_hptr_reg;
  reg [FOLD_W-1:0] p1_fold_reg;
  reg [CKPT_W-1:0] p1_ras_ckpt_reg;
  reg [VA_W-1:0] p1_ras_top_reg;
  reg p1_uhit_reg;
  reg [UIDX_W-1:0] p1_uidx_reg;
  reg p1_utrace_reg;
  reg [HOFF_W-1:0] p1_p0_end_reg;
  reg p1_p0_taken_reg;
  reg [XFER_W-1:0] p1_p0_kind_reg;
  reg [VA_W-1:0] p1_p0_next_reg;
  reg [VA_W-1:0] p1_p0_fall_reg;
  reg [PCNT_W-1:0] p1_p0_count_reg;
  reg [PAIRS_W-1:0] p1_p0_bits_reg;

  // HISTORY
  reg [HIST_LEN-1:0] ghist_ring_reg;
  reg [HPTR_W-1:0] ghist_ptr_reg;

  // UNIT RESULTS
  wire tage_lk_ready;
  wire itt_lk_ready;
  wire btb_lk_ready;
  wire [SLOTS-1:0] tage_pred;
  wire [`LFE_TAGE_META_W-1:0] tage_meta;
  wire itt_hit;
  wire [VA_W-1:0] itt_target;
  wire [`LFE_ITT_META_W-1:0] itt_meta;
  wire btb_hit;
  wire [XFERS-1:0] btb_valid;
  wire [XFERS*HOFF_W-1:0] btb_end;
  wire [XFERS*XFER_W-1:0] btb_kind;
  wire [XFERS-1:0] btb_target_ok;
  wire [XFERS*VA_W-1:0] btb_target;
  wire [`LFE_BTB_META_W-1:0] btb_meta;
  wire [VA_W-1:0] ras_top;
  wire [CKPT_W-1:0] ras_ckpt;
  wire [FOLD_W-1:0] fold_now;
  wire [FOLD_W-1:0] fold_next;
  wire ras_p1_differs;

  // MICRO-BTB
  wire [ENTRIES-1:0] ubtb_hit;
  wire [HOFF_W-1:0] hit_end;
  wire [XFER_W-1:0] hit_kind;
  wire [VA_W-1:0] hit_next;
  wire [TAG_W-1:0] hit_fall;
  wire [3:0] hit_xend;
  wire [HBITS_W-1:0] hit_xbits;
  wire [PCNT_W-1:0] hit_pre_cnt;
  wire [PAIRS_W-1:0] hit_pre_bits;
  wire hit_ctr_taken;
  wire hit_taken;
  wire hit_trace;
  wire [`LFE_RAS_PCNT_W-1:0] hit_pcnt;
  wire [VA_W-1:0] hit_ptop;
  wire [UIDX_W-1:0] hit_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker
  wire [ENTRIES-1:0] train_hit;
  wire train_en;
  /* verilator lint_on UNUSEDSIGNAL */

  // P0 PREDICTION
  // A return takes the return-stack top, which already holds every older block's action.
  wire p0_hit = |ubtb_hit;
  wire [HOFF_W-1:0] p0_end = p0_hit ? hit_end : `LFE_HOFF_WIN_END;
  wire [XFER_W-1:0] p0_kind = p0_hit ? hit_kind : `LFE_XFER_NONE;
  wire p0_taken = p0_hit && ((hit_kind == `LFE_XFER_COND) ? hit_ctr_taken : hit_taken);
  wire p0_trace = p0_hit && hit_trace;
  wire [`LFE_RAS_PCNT_W-1:0] p0_pcnt = p0_hit ? hit_pcnt : {`LFE_RAS_PCNT_W{1'b0}};

  // A return to the block's own push takes the stored next PC and pair, not the stack top.
  wire p0_return = p0_taken && ((hit_kind == `LFE_XFER_RET) || (hit_kind == `LFE_XFER_CORET)) &&
                   (p0_pcnt == {`LFE_RAS_PCNT_W{1'b0}});

  wire [WIN_W-1:0] p0_win = pc_reg[VA_W-1:WIN_OFF_W];
  wire [WIN_W-1:0] p0_win_next = p0_win + WIN_ONE;
  wire [VA_W-1:0] p0_fall = p0_hit ? {hit_fall, 1'b0} : {p0_win_next, {WIN_OFF_W{1'b0}}};

  wire [VA_W-1:0] p0_next = p0_return ? ras_top : ((p0_taken || p0_trace) ? hit_next : p0_fall);
  wire [HBITS_W-1:0] p0_exit_pair = p0_return ? hist_hash(hit_xend, ras_top[4:1]) : hit_xbits;
  wire [PCNT_W-1:0] p0_pre_cnt = p0_hit ? hit_pre_cnt : {PCNT_W{1'b0}};
  wire [PCNT_W-1:0] p0_count = (p0_taken && (p0_pre_cnt != PAIRS_MAX)) ?
                               p0_pre_cnt + 2'd1 : p0_pre_cnt;

  reg [PAIRS_W-1:0] p0_bits;
  always @* begin
    p0_bits = p0_hit ? hit_pre_bits & pairs_mask(p0_pre_cnt) : {PAIRS_W{1'b0}};
    case (p0_pre_cnt)
      2'd0: p0_bits[1:0] = p0_bits[1:0] | ({HBITS_W{p0_taken}} & p0_exit_pair);
      2'd1: p0_bits[3:2] = p0_bits[3:2] | ({HBITS_W{p0_taken}} & p0_exit_pair);
      2'd2: p0_bits[5:4] = p0_bits[5:4] | ({HBITS_W{p0_taken}} & p0_exit_pair);
      default: p0_bits = p0_bits;
    endcase
  end

  wire [1:0] p0_ras_op = p0_taken ? ras_action(p0_kind) : RAS_NONE;

  // P1 FORMATION
  wire blk_trace;
  wire [VA_W-1:0] blk_next;
  wire [HOFF_W-1:0] blk_end;
  wire blk_taken;
  wire [XFER_W-1:0] blk_kind;
  wire [PCNT_W-1:0] blk_count;
  wire [PAIRS_W-1:0] blk_bits;
  wire [XRECS*XREC_W-1:0] blk_xrec;
  wire [`LFE_META_W-1:0] blk_meta;
  wire [VA_W-1:0] blk_fall;
  wire [1:0] blk_ras_op;
  wire [3:0] blk_exit_end;
  wire [HBITS_W-1:0] blk_exit_bits;
  wire [PCNT_W-1:0] blk_pre_count;
  wire [PAIRS_W-1:0] blk_pre_bits;
  wire [`LFE_RAS_PCNT_W-1:0] blk_pcnt;
  wire [`LFE_RAS_PUSHES*VA_W-1:0] blk_push;
  wire [VA_W-1:0] blk_ptop;
  wire blk_differs;

  lfe_npc_p1 #(
      .XFERS(XFERS)
  ) u_p1 (
      .start        (p1_start_reg),
      .win_next     (p1_win_next_reg),
      .suppress     (p1_suppress_reg),
      .ras_top      (p1_ras_top_reg),
      .p0_hit       (p1_uhit_reg),
      .p0_trace     (p1_utrace_reg),
      .p0_end       (p1_p0_end_reg),
      .p0_taken     (p1_p0_taken_reg),
      .p0_kind      (p1_p0_kind_reg),
      .p0_next      (p1_p0_next_reg),
      .p0_fall      (p1_p0_fall_reg),
      .p0_count     (p1_p0_count_reg),
      .p0_bits      (p1_p0_bits_reg),
      .btb_hit      (btb_hit),
      .btb_valid    (btb_valid),
      .btb_end      (btb_end),
      .btb_kind     (btb_kind),
      .btb_target_ok(btb_target_ok),
      .btb_target   (btb_target),
      .btb_meta     (btb_meta),
      .tage_pred    (tage_pred),
      .tage_meta    (tage_meta),
      .itt_hit      (itt_hit),
      .itt_target   (itt_target),
      .itt_meta     (itt_meta),
      .tc_hit       (tc_hit),
      .tc_len       (tc_len),
      .tc_xrec      (tc_xrec),
      .tc_xret      (tc_xret),
      .tc_exit_kind (tc_exit_kind),
      .tc_exit_taken(tc_exit_taken),
      .tc_exit_next (tc_exit_next),
      .tc_exit_fall (tc_exit_fall),
      .tc_exit_end  (tc_exit_end),
      .blk_trace    (blk_trace),
      .blk_next     (blk_next),
      .blk_end      (blk_end),
      .blk_taken    (blk_taken),
      .blk_kind     (blk_kind),
      .blk_count    (blk_count),
      .blk_bits     (blk_bits),
      .blk_xrec     (blk_xrec),
      .blk_meta     (blk_meta),
      .blk_fall     (blk_fall),
      .blk_ras_op   (blk_ras_op),
      .blk_pcnt     (blk_pcnt),
      .blk_push     (blk_push),
      .blk_ptop     (blk_ptop),
      .exit_end     (blk_exit_end),
      .exit_bits    (blk_exit_bits),
      .pre_count    (blk_pre_count),
      .pre_bits     (blk_pre_bits),
      .differs      (blk_differs)
  );

  // PIPELINE CONTROL
  // A block moves from P0 to P1 whether or not the units can take the next lookup, so that
  // a training write never delays the block in P0. A lookup that a unit refuses is issued
  // again from pc_reg, and the block behind it waits in P0 until its arrays are read. An
  // override squashes the block in P0, and the FTQ write of the overriding block can go in
  // the same cycle, so the override costs one bubble.
  wire lk_ready_all = btb_lk_ready && tage_lk_ready && itt_lk_ready && tc_lk_ready;
  wire p1_pending = p1_valid_reg && !p1_done_reg && (blk_differs || ras_p1_differs);
  wire override = !rep_valid && p1_pending;

  assign ftq_wr_valid = p1_valid_reg;
  wire ftq_fire = ftq_wr_valid && ftq_wr_ready;
  wire adv_ready = p0_valid_reg && p0_read_reg && (!p1_valid_reg || ftq_fire);
  wire adv = !rep_valid && !p1_pending && adv_ready;
  wire reissue = !rep_valid && !p1_pending && p0_valid_reg && !p0_read_reg;

  wire lk_want = override || adv || reissue;
  wire lk_valid = rep_valid || (lk_want && lk_ready_all);
  wire lk_prio = rep_valid;
  wire [VA_W-1:0] lk_pc = rep_valid ? rep_target :
                          (p1_pending ? blk_next : (p0_read_reg ? p0_next : pc_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      p0_valid_reg    <= 1'b0;
      p0_read_reg     <= 1'b0;
      pc_reg          <= {VA_W{1'b0}};
      p0_suppress_reg <= 1'b0;
      p1_valid_reg    <= 1'b0;
      p1_done_reg     <= 1'b0;
    end else if (rep_valid) begin
      p0_valid_reg    <= 1'b1;
      p0_read_reg     <= 1'b1;
      pc_reg          <= rep_target;
      p0_suppress_reg <= rep_tc_suppress;
      p1_valid_reg    <= 1'b0;
    end else begin
      if (lk_want) p0_read_reg <= lk_ready_all;
      if (override || adv) begin
        pc_reg          <= lk_pc;
        p0_suppress_reg <= 1'b0;
      end
      if (adv) begin
        p1_valid_reg <= 1'b1;
        p1_done_reg  <= 1'b0;
      end else if (ftq_fire) begin
        p1_valid_reg <= 1'b0;
      end else if (override) begin
        p1_done_reg <= 1'b1;
      end
    end
  end

  // P1 REGISTERS
  // The snapshot is the state at the block start, before its own pairs and action.
  always @(posedge clk) begin
    if (adv) begin
      p1_start_reg    <= pc_reg;
      p1_win_next_reg <= p0_win_next;
      p1_suppress_reg <= p0_suppress_reg;
      p1_hptr_reg     <= ghist_ptr_reg;
      p1_fold_reg     <= fold_now;
      p1_ras_ckpt_reg <= ras_ckpt;
      p1_ras_top_reg  <= ras_top;
      p1_uhit_reg     <= p0_hit;
      p1_uidx_reg     <= hit_idx;
      p1_utrace_reg   <= p0_trace;
      p1_p0_end_reg   <= p0_end;
      p1_p0_taken_reg <= p0_taken;
      p1_p0_kind_reg  <= p0_kind;
      p1_p0_next_reg  <= p0_next;
      p1_p0_fall_reg  <= p0_fall;
      p1_p0_count_reg <= p0_count;
      p1_p0_bits_reg  <= p0_bits;
    end
  end

  // FTQ ENTRY
  assign ftq_wr_blk[`LFE_BLK_START_LSB+:VA_W] = p1_start_reg;
  assign ftq_wr_blk[`LFE_BLK_NEXT_LSB+:VA_W] = blk_next;
  assign ftq_wr_blk[`LFE_BLK_END_LSB+:HOFF_W] = blk_end;
  assign ftq_wr_blk[`LFE_BLK_TAKEN_BIT] = blk_taken;
  assign ftq_wr_blk[`LFE_BLK_KIND_LSB+:XFER_W] = blk_kind;
  assign ftq_wr_blk[`LFE_BLK_HPTR_LSB+:HPTR_W] = p1_hptr_reg;
  assign ftq_wr_blk[`LFE_BLK_HBITS_LSB+:PAIRS_W] = blk_bits;
  assign ftq_wr_blk[`LFE_BLK_HCNT_LSB+:PCNT_W] = blk_count;
  assign ftq_wr_blk[`LFE_BLK_FOLD_LSB+:FOLD_W] = p1_fold_reg;
  assign ftq_wr_blk[`LFE_BLK_RAS_LSB+:CKPT_W] = p1_ras_ckpt_reg;
  assign ftq_wr_blk[`LFE_BLK_UHIT_BIT] = p1_uhit_reg;
  assign ftq_wr_blk[`LFE_BLK_UIDX_LSB+:UIDX_W] = p1_uidx_reg;
  assign ftq_wr_blk[`LFE_BLK_XREC_LSB+:XRECS*XREC_W] = blk_xrec;
  assign ftq_wr_blk[`LFE_BLK_META_LSB+:`LFE_META_W] = blk_meta;
  assign ftq_wr_blk[`LFE_BLK_TRACE_BIT] = blk_trace;
  assign ftq_wr_blk[`LFE_BLK_TSET_LSB+:`LFE_TC_SET_W] = blk_trace ? tc_set : {`LFE_TC_SET_W{1'b0}};
  assign ftq_wr_blk[`LFE_BLK_TWAY_LSB+:`LFE_TC_WAY_W] = blk_trace ? tc_way : {`LFE_TC_WAY_W{1'b0}};
  assign ftq_wr_blk[`LFE_BLK_TLEN_LSB+:`LFE_TC_LEN_W] = blk_trace ? tc_len : {`LFE_TC_LEN_W{1'b0}};
  assign ftq_wr_blk[`LFE_BLK_TPATH_LSB+:`LFE_TC_PATH_W] =
      blk_trace ? tc_path : {`LFE_TC_PATH_W{1'b0}};
  assign ftq_wr_blk[`LFE_BLK_TPARTIAL_BIT] = blk_trace && tc_partial;
  assign ftq_wr_blk[`LFE_BLK_TMARK_BIT] = 1'b0;
  assign ftq_wr_fall = blk_fall;

  // HISTORY UPDATE
  // One update per cycle: a repair restores a snapshot and reapplies the pairs up to the
  // redirect point, an override restores the P1 block's start and applies its final pairs,
  // and an advance applies the P0 prediction to the current state. A repair that names no
  // entry takes the oldest uncommitted block's snapshot, from the FTQ or from P1, or keeps
  // the current state when no block is in flight. The override's folds are formed apart
  // from the other two and picked last, because its pairs come out of P1 late.
  reg [HPTR_W-1:0] early_ptr;
  reg [FOLD_W-1:0] early_fold;
  reg [PCNT_W-1:0] early_count;
  reg [PAIRS_W-1:0] early_bits;
  wire early_valid = rep_valid || adv_ready;

  always @* begin
    if (rep_valid) begin
      if (rep_snap_valid) begin
        early_ptr  = rep_hist_ptr;
        early_fold = rep_blk[`LFE_BLK_FOLD_LSB+:FOLD_W];
      end else if (p1_valid_reg) begin
        early_ptr  = p1_hptr_reg;
        early_fold = p1_fold_reg;
      end else begin
        early_ptr  = ghist_ptr_reg;
        early_fold = fold_now;
      end
      early_count = rep_hist_cnt;
      early_bits  = rep_hist_bits;
    end else begin
      early_ptr   = ghist_ptr_reg;
      early_fold  = fold_now;
      early_count = p0_count;
      early_bits  = p0_bits;
    end
  end

  lfe_hist u_hist (
      .clk      (clk),
      .rst_n    (rst_n),
      .ring     (ghist_ring_reg),
      .upd_valid(early_valid),
      .base_ptr (early_ptr),
      .base_fold(early_fold),
      .upd_count(early_count),
      .upd_bits (early_bits),
      .ovr_load (adv),
      .ovr_start(ghist_ptr_reg),
      .ovr_valid(override),
      .ovr_fold (p1_fold_reg),
      .ovr_count(blk_count),
      .ovr_bits (blk_bits),
      .fold     (fold_now),
      .fold_next(fold_next)
  );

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
  wire [HPTR_W-1:0] ovr_span = {{(HPTR_W - PCNT_W - 1) {1'b0}}, blk_count, 1'b0};
  wire [HPTR_W-1:0] early_span = {{(HPTR_W - PCNT_W - 1) {1'b0}}, early_count, 1'b0};
  integer position;
  reg [HPTR_W-1:0] ovr_offset;
  reg [HPTR_W-1:0] early_offset;
  reg [HIST_LEN-1:0] ring_next;

  always @* begin
    ring_next = ghist_ring_reg;
    for (position = 0; position < HIST_LEN; position = position + 1) begin
      ovr_offset   = position[HPTR_W-1:0] - p1_hptr_reg;
      early_offset = position[HPTR_W-1:0] - early_ptr;
      if (override) begin
        if (ovr_offset < ovr_span) ring_next[position] = pair_bit(blk_bits, ovr_offset);
      end else if (early_write) begin
        if (early_offset < early_span) ring_next[position] = pair_bit(early_bits, early_offset);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ghist_ring_reg <= {HIST_LEN{1'b0}};
      ghist_ptr_reg  <= {HPTR_W{1'b0}};
    end else begin
      ghist_ring_reg <= ring_next;
      if (override) ghist_ptr_reg <= p1_hptr_reg + ovr_span;
      else if (early_write) ghist_ptr_reg <= early_ptr + early_span;
    end
  end

  // RETURN STACK
  // A repair that names no entry only restores the oldest uncommitted state, like the history.
  wire [CKPT_W-1:0] rep_ckpt = rep_snap_valid ? rep_blk[`LFE_BLK_RAS_LSB+:CKPT_W] :
                               (p1_valid_reg ? p1_ras_ckpt_reg : ras_ckpt);

  wire [`LFE_RAS_PCNT_W-1:0] rep_acts_pcnt;
  wire [1:0] rep_acts_op;
  wire rep_acts_own;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [XRECS-1:0] rep_acts_rec;
  wire [XRECS-1:0] trn_acts_rec;
  wire trn_acts_own;
  /* verilator lint_on UNUSEDSIGNAL */

  lfe_ras_acts u_rep_acts (
      .trace        (rep_blk[`LFE_BLK_TRACE_BIT]),
      .len          (rep_blk[`LFE_BLK_TLEN_LSB+:`LFE_TC_LEN_W]),
      .end_hoff     (rep_blk[`LFE_BLK_END_LSB+:HOFF_W]),
      .kind         (rep_blk[`LFE_BLK_KIND_LSB+:XFER_W]),
      .taken        (rep_blk[`LFE_BLK_TAKEN_BIT]),
      .xrec         (rep_blk[`LFE_BLK_XREC_LSB+:XRECS*XREC_W]),
      .push_rec     (rep_acts_rec),
      .pcnt         (rep_acts_pcnt),
      .exit_op      (rep_acts_op),
      .exit_from_rec(rep_acts_own)
  );

  wire [`LFE_RAS_PCNT_W-1:0] trn_acts_pcnt;
  wire [1:0] trn_acts_op;

  lfe_ras_acts u_trn_acts (
      .trace        (trn_blk[`LFE_BLK_TRACE_BIT]),
      .len          (trn_blk[`LFE_BLK_TLEN_LSB+:`LFE_TC_LEN_W]),
      .end_hoff     (trn_blk[`LFE_BLK_END_LSB+:HOFF_W]),
      .kind         (trn_blk[`LFE_BLK_KIND_LSB+:XFER_W]),
      .taken        (trn_blk[`LFE_BLK_TAKEN_BIT]),
      .xrec         (trn_blk[`LFE_BLK_XREC_LSB+:XRECS*XREC_W]),
      .push_rec     (trn_acts_rec),
      .pcnt         (trn_acts_pcnt),
      .exit_op      (trn_acts_op),
      .exit_from_rec(trn_acts_own)
  );

  wire trn_pushes = (trn_acts_pcnt != {`LFE_RAS_PCNT_W{1'b0}}) || (trn_acts_op == RAS_PUSH) ||
                    (trn_acts_op == RAS_POP_PUSH);

  wire [`LFE_RAS_PCNT_W-1:0] trn2_acts_pcnt;
  wire [1:0] trn2_acts_op;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [XRECS-1:0] trn2_acts_rec;
  wire trn2_acts_own;
  /* verilator lint_on UNUSEDSIGNAL */

  lfe_ras_acts u_trn2_acts (
      .trace        (trn2_blk[`LFE_BLK_TRACE_BIT]),
      .len          (trn2_blk[`LFE_BLK_TLEN_LSB+:`LFE_TC_LEN_W]),
      .end_hoff     (trn2_blk[`LFE_BLK_END_LSB+:HOFF_W]),
      .kind         (trn2_blk[`LFE_BLK_KIND_LSB+:XFER_W]),
      .taken        (trn2_blk[`LFE_BLK_TAKEN_BIT]),
      .xrec         (trn2_blk[`LFE_BLK_XREC_LSB+:XRECS*XREC_W]),
      .push_rec     (trn2_acts_rec),
      .pcnt         (trn2_acts_pcnt),
      .exit_op      (trn2_acts_op),
      .exit_from_rec(trn2_acts_own)
  );

  wire trn2_pushes = (trn2_acts_pcnt != {`LFE_RAS_PCNT_W{1'b0}}) || (trn2_acts_op == RAS_PUSH) ||
                     (trn2_acts_op == RAS_POP_PUSH);

  /* verilator lint_off UNUSEDSIGNAL */
  // the observation checker reads the depth
  wire [`LFE_RAS_DEPTH_W-1:0] ras_depth;
  /* verilator lint_on UNUSEDSIGNAL */

  lfe_ras u_ras (
      .clk         (clk),
      .rst_n       (rst_n),
      .top_addr    (ras_top),
      .top_depth   (ras_depth),
      .ckpt        (ras_ckpt),
      .adv_valid   (adv),
      .adv_pcnt    (p0_pcnt),
      .adv_ptop    (hit_ptop),
      .adv_op      (p0_ras_op),
      .adv_addr    (p0_fall),
      .p1_pcnt     (blk_pcnt),
      .p1_push     (blk_push),
      .p1_op       (blk_ras_op),
      .p1_addr     (blk_fall),
      .p1_ptop     (blk_ptop),
      .p1_differs  (ras_p1_differs),
      .ovr_valid   (override),
      .rep_valid   (rep_valid),
      .rep_ckpt    (rep_ckpt),
      .rep_pcnt    (rep_none ? {`LFE_RAS_PCNT_W{1'b0}} : rep_acts_pcnt),
      .rep_op      (rep_none ? RAS_NONE : (rep_acts_own ? rep_acts_op : rep_ras_op)),
      .rep_addr_own(rep_acts_own),
      .rep_addr    (rep_ras_addr),
      .commit_valid(trn_valid && trn_pushes),
      .commit2_valid(trn2_valid && trn2_pushes)
  );

  // MICRO-BTB
  // P1 writes the block it overrides with, and a repair trains the corrected window block.
  lfe_ubtb u_ubtb (
      .clk          (clk),
      .rst_n        (rst_n),
      .pc           (pc_reg[VA_W-1:1]),
      .hit          (ubtb_hit),
      .hit_end      (hit_end),
      .hit_kind     (hit_kind),
      .hit_next     (hit_next),
      .hit_fall     (hit_fall),
      .hit_xend     (hit_xend),
      .hit_xbits    (hit_xbits),
      .hit_pre_cnt  (hit_pre_cnt),
      .hit_pre_bits (hit_pre_bits),
      .hit_ctr_taken(hit_ctr_taken),
      .hit_taken    (hit_taken),
      .hit_trace    (hit_trace),
      .hit_pcnt     (hit_pcnt),
      .hit_ptop     (hit_ptop),
      .hit_idx      (hit_idx),
      .train_valid  (rep_valid && rep_train),
      .train_blk    (rep_blk),
      .train_en     (train_en),
      .train_hit    (train_hit),
      .p1_write     (override),
      .p1_hit       (p1_uhit_reg),
      .p1_idx       (p1_uidx_reg),
      .p1_start     (p1_start_reg),
      .blk_trace    (blk_trace),
      .blk_next     (blk_next),
      .blk_end      (blk_end),
      .blk_taken    (blk_taken),
      .blk_kind     (blk_kind),
      .blk_fall     (blk_fall),
      .exit_end     (blk_exit_end),
      .exit_bits    (blk_exit_bits),
      .pre_count    (blk_pre_count),
      .pre_bits     (blk_pre_bits),
      .blk_pcnt     (blk_pcnt),
      .blk_ptop     (blk_ptop)
  );

  // TRAINING FAN-OUT
  wire [SLOTS-1:0] tage_cond_valid;
  wire [SLOTS-1:0] tage_cond_taken;
  wire [SLOTS-1:0] tage_cond_pred;
  wire itt_trn_valid;

  lfe_npc_trn u_trn (
      .trn_valid      (trn_valid),
      .trn_blk        (trn_blk),
      .tage_cond_valid(tage_cond_valid),
      .tage_cond_taken(tage_cond_taken),
      .tage_cond_pred (tage_cond_pred),
      .itt_valid      (itt_trn_valid)
  );

  // TAGE
  /* verilator lint_off UNUSEDSIGNAL */
  // a dropped update is counted by the TAGE checker
  wire tage_drop_event;
  /* verilator lint_on UNUSEDSIGNAL */

  lfe_tage u_tage (
      .clk           (clk),
      .rst_n         (rst_n),
      .lk_valid      (lk_valid),
      .lk_prio       (lk_prio),
      .lk_pc         (lk_pc),
      .lk_fold       (fold_next),
      .lk_ready      (tage_lk_ready),
      .adv           (adv),
      .p1_pred       (tage_pred),
      .p1_meta       (tage_meta),
      .trn_valid     (trn_valid),
      .trn_pc        (trn_blk[`LFE_BLK_START_LSB+:VA_W]),
      .trn_fold      (trn_blk[`LFE_BLK_FOLD_LSB+:FOLD_W]),
      .trn_cond_valid(tage_cond_valid),
      .trn_cond_taken(tage_cond_taken),
      .trn_cond_pred (tage_cond_pred),
      .trn_meta      (trn_blk[`LFE_BLK_META_LSB+`LFE_META_TAGE_LSB+:`LFE_TAGE_META_W]),
      .trn_drop_event(tage_drop_event)
  );

  // ITT
  lfe_itt u_itt (
      .clk       (clk),
      .rst_n     (rst_n),
      .lk_valid  (lk_valid),
      .lk_prio   (lk_prio),
      .lk_pc     (lk_pc),
      .lk_fold   (fold_next),
      .lk_ready  (itt_lk_ready),
      .adv       (adv),
      .flush     (rep_valid),
      .p1_kill   (override),
      .p1_hit    (itt_hit),
      .p1_target (itt_target),
      .p1_meta   (itt_meta),
      .trn_valid (itt_trn_valid),
      .trn_pc    (trn_blk[`LFE_BLK_START_LSB+:VA_W]),
      .trn_fold  (trn_blk[`LFE_BLK_FOLD_LSB+:FOLD_W]),
      .trn_target(trn_blk[`LFE_BLK_NEXT_LSB+:VA_W]),
      .trn_meta  (trn_blk[`LFE_BLK_META_LSB+`LFE_META_ITT_LSB+:`LFE_ITT_META_W])
  );

  // BTB
  /* verilator lint_off UNUSEDSIGNAL */
  // fall-through addresses are formed in P1 from the end, and drops are counted by its checker
  wire [XFERS*VA_W-1:0] btb_fall;
  wire [VA_W-1:0] btb_seq;
  wire btb_drop_event;
  /* verilator lint_on UNUSEDSIGNAL */

  lfe_btb #(
      .XFERS(XFERS)
  ) u_btb (
      .clk              (clk),
      .rst_n            (rst_n),
      .lk_valid         (lk_valid),
      .lk_prio          (lk_prio),
      .lk_pc            (lk_pc),
      .lk_ready         (btb_lk_ready),
      .adv              (adv),
      .flush            (rep_valid),
      .p1_kill          (override),
      .p1_hit           (btb_hit),
      .p1_xfer_valid    (btb_valid),
      .p1_xfer_end      (btb_end),
      .p1_xfer_kind     (btb_kind),
      .p1_xfer_target_ok(btb_target_ok),
      .p1_xfer_target   (btb_target),
      .p1_xfer_fall     (btb_fall),
      .p1_seq           (btb_seq),
      .p1_meta          (btb_meta),
      .trn_valid        (trn_valid),
      .trn_blk          (trn_blk),
      .trn_drop_event   (btb_drop_event)
  );

  // TRACE CACHE
  assign tc_lk_valid = lk_valid;
  assign tc_lk_prio = lk_prio;
  assign tc_lk_pc = lk_pc;
  assign tc_adv = adv;
  assign tc_pred = tage_pred;

  assign override_event = override;

endmodule
