// Prediction stages P0 and P1 with the micro-BTB, the history and the predictor units.
`include "lfe_defs.vh"

module lfe_npc (
    input wire clk,
    input wire rst_n,

    // control
    input wire pair_disable,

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

    // younger of two blocks to the FTQ in one cycle
    output wire                  ftq_wr2_valid,
    input  wire                  ftq_wr2_ready,
    output wire [`LFE_BLK_W-1:0] ftq_wr2_blk,
    output wire [ `LFE_VA_W-1:0] ftq_wr2_fall,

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
    input wire                  trn2_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`LFE_BLK_W-1:0] trn2_blk,
    input wire [ `LFE_VA_W-1:0] trn2_fall,
    /* verilator lint_on UNUSEDSIGNAL */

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

    // second trace-cache lookup and P1B selection
    output wire                              tc_lkb_valid,
    output wire [             `LFE_VA_W-1:0] tc_lkb_pc,
    output wire                              tc_advb,
    output wire [       `LFE_TAGE_SLOTS-1:0] tc_p1b_pred,
    input  wire                              tc_p1b_hit,
    input  wire                              tc_p1b_partial,
    input  wire [         `LFE_TC_WAY_W-1:0] tc_p1b_way,
    input  wire [         `LFE_TC_SET_W-1:0] tc_p1b_set,
    input  wire [         `LFE_TC_LEN_W-1:0] tc_p1b_len,
    input  wire [        `LFE_TC_PATH_W-1:0] tc_p1b_path,
    input  wire [`LFE_XRECS*`LFE_XREC_W-1:0] tc_p1b_xrec,
    input  wire [  `LFE_XRECS*`LFE_VA_W-1:0] tc_p1b_xret,
    input  wire [           `LFE_XFER_W-1:0] tc_p1b_exit_kind,
    input  wire                              tc_p1b_exit_taken,
    input  wire [             `LFE_VA_W-1:0] tc_p1b_exit_next,
    input  wire [             `LFE_VA_W-1:0] tc_p1b_exit_fall,
    input  wire [                       3:0] tc_p1b_exit_end,

    // events
    output wire override_event,
    output wire pair_event,
    output wire p1b_override_event,
    output wire lk_conflict_event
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

  localparam [1:0] RAS_NONE = 2'd0;

  `include "lfe_ras_action.vh"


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
  reg p1_urepaired_reg;  // P0 hit an entry that a repair wrote
  reg [HOFF_W-1:0] p1_p0_end_reg;
  reg p1_p0_taken_reg;
  reg [XFER_W-1:0] p1_p0_kind_reg;
  reg [VA_W-1:0] p1_p0_next_reg;
  reg [VA_W-1:0] p1_p0_fall_reg;
  reg [PCNT_W-1:0] p1_p0_count_reg;
  reg [PAIRS_W-1:0] p1_p0_bits_reg;
  reg p1_pair_reg;  // the block in P1 started a pair

  // SECOND BLOCK STATE
  // B spends one cycle in its read stage and enters P1B when A is written in that cycle.
  reg br_valid_reg;
  reg br_late_reg;  // A was not written in B's read cycle
  reg [VA_W-1:0] br_start_reg;
  reg [VA_W-1:0] br_astart_reg;  // A's start, to find A's micro-BTB entry again
  reg [UIDX_W-1:0] br_aidx_reg;
  reg [PCNT_W-1:0] br_acount_reg;
  reg [HPTR_W-1:0] br_hptr_reg;
  reg [FOLD_W-1:0] br_fold_reg;
  reg [CKPT_W-1:0] br_ras_ckpt_reg;
  reg [VA_W-1:0] br_ras_top_reg;
  reg [HOFF_W-1:0] br_p0_end_reg;
  reg br_p0_taken_reg;
  reg [XFER_W-1:0] br_p0_kind_reg;
  reg [VA_W-1:0] br_p0_next_reg;
  reg [VA_W-1:0] br_p0_fall_reg;
  reg [PCNT_W-1:0] br_p0_count_reg;
  reg [PAIRS_W-1:0] br_p0_bits_reg;

  reg p1b_valid_reg;
  reg p1b_checked_reg;  // the block in P1B has had its check cycle
  reg [VA_W-1:0] p1b_start_reg;
  reg [VA_W-1:0] p1b_astart_reg;
  reg [UIDX_W-1:0] p1b_aidx_reg;
  reg [PCNT_W-1:0] p1b_acount_reg;
  reg [HPTR_W-1:0] p1b_hptr_reg;
  reg [FOLD_W-1:0] p1b_fold_reg;
  reg [CKPT_W-1:0] p1b_ras_ckpt_reg;
  reg [VA_W-1:0] p1b_ras_top_reg;
  reg [HOFF_W-1:0] p1b_p0_end_reg;
  reg p1b_p0_taken_reg;
  reg [XFER_W-1:0] p1b_p0_kind_reg;
  reg [VA_W-1:0] p1b_p0_next_reg;
  reg [VA_W-1:0] p1b_p0_fall_reg;
  reg [PCNT_W-1:0] p1b_p0_count_reg;
  reg [PAIRS_W-1:0] p1b_p0_bits_reg;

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
  wire btb_meta;
  wire [VA_W-1:0] ras_top;
  wire [CKPT_W-1:0] ras_ckpt;
  wire [FOLD_W-1:0] fold_now;
  wire [FOLD_W-1:0] fold_first;
  wire [FOLD_W-1:0] fold_next;
  wire ras_p1_differs;
  wire ras_p1b_differs;
  wire [SLOTS-1:0] tage_p1b_pred;
  wire [`LFE_TAGE_META_W-1:0] tage_p1b_meta;
  wire itt_p1b_hit;
  wire [VA_W-1:0] itt_p1b_target;
  wire [`LFE_ITT_META_W-1:0] itt_p1b_meta;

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
  wire hit_repaired;
  wire hit_pair;
  wire [HOFF_W-1:0] hit_b_end;
  wire [XFER_W-1:0] hit_b_kind;
  wire hit_b_taken;
  wire [VA_W-1:0] hit_b_next;
  wire [TAG_W-1:0] hit_b_fall;
  wire [PCNT_W-1:0] hit_b_count;
  wire [PAIRS_W-1:0] hit_b_bits;
  wire [`LFE_RAS_PCNT_W-1:0] hit_b_pcnt;
  wire [VA_W-1:0] hit_b_ptop;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker
  wire [ENTRIES-1:0] train_hit;
  wire train_en;
  /* verilator lint_on UNUSEDSIGNAL */

  // P0 PREDICTION
  wire p0_hit;
  wire [HOFF_W-1:0] p0_end;
  wire [XFER_W-1:0] p0_kind;
  wire p0_taken;
  wire p0_trace;
  wire [`LFE_RAS_PCNT_W-1:0] p0_pcnt;
  wire [WIN_W-1:0] p0_win_next;
  wire [VA_W-1:0] p0_fall;
  wire [VA_W-1:0] p0_next;
  wire [PCNT_W-1:0] p0_count;
  wire [PAIRS_W-1:0] p0_bits;
  wire [1:0] p0_ras_op;
  wire pair_want;
  wire [PCNT_W-1:0] pair_count;
  wire [PAIRS_W-1:0] pair_bits;
  wire [VA_W-1:0] b_fall;
  wire [1:0] b_ras_op;

  lfe_npc_p0 u_p0 (
      .window       (pc_reg[VA_W-1:WIN_OFF_W]),
      .suppress     (p0_suppress_reg),
      .pair_disable (pair_disable),
      .ras_top      (ras_top),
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
      .hit_pair     (hit_pair),
      .hit_b_kind   (hit_b_kind),
      .hit_b_taken  (hit_b_taken),
      .hit_b_fall   (hit_b_fall),
      .hit_b_count  (hit_b_count),
      .hit_b_bits   (hit_b_bits),
      .p0_hit       (p0_hit),
      .p0_end       (p0_end),
      .p0_kind      (p0_kind),
      .p0_taken     (p0_taken),
      .p0_trace     (p0_trace),
      .p0_pcnt      (p0_pcnt),
      .p0_win_next  (p0_win_next),
      .p0_fall      (p0_fall),
      .p0_next      (p0_next),
      .p0_count     (p0_count),
      .p0_bits      (p0_bits),
      .p0_ras_op    (p0_ras_op),
      .pair_want    (pair_want),
      .pair_count   (pair_count),
      .pair_bits    (pair_bits),
      .b_fall       (b_fall),
      .b_ras_op     (b_ras_op)
  );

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
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker
  wire blk_kept;
  /* verilator lint_on UNUSEDSIGNAL */
  wire blk_confirms;

  lfe_npc_p1 #(
      .XFERS(XFERS)
  ) u_p1 (
      .start        (p1_start_reg),
      .win_next     (p1_win_next_reg),
      .suppress     (p1_suppress_reg),
      .ras_top      (p1_ras_top_reg),
      .p0_hit       (p1_uhit_reg),
      .p0_trace     (p1_utrace_reg),
      .p0_repaired  (p1_urepaired_reg),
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
      .differs      (blk_differs),
      .kept         (blk_kept),
      .confirms     (blk_confirms)
  );

  // P1B FORMATION
  // B is a trace block, so its transfers come from the descriptor and the BTB is not read.
  // The window fields of the formation are unused, because a trace miss cuts the pair.
  wire blkb_trace;
  wire [VA_W-1:0] blkb_next;
  wire [HOFF_W-1:0] blkb_end;
  wire blkb_taken;
  wire [XFER_W-1:0] blkb_kind;
  wire [PCNT_W-1:0] blkb_count;
  wire [PAIRS_W-1:0] blkb_bits;
  wire [XRECS*XREC_W-1:0] blkb_xrec;
  wire [`LFE_META_W-1:0] blkb_meta;
  wire [VA_W-1:0] blkb_fall;
  wire [1:0] blkb_ras_op;
  wire [`LFE_RAS_PCNT_W-1:0] blkb_pcnt;
  wire [`LFE_RAS_PUSHES*VA_W-1:0] blkb_push;
  wire [VA_W-1:0] blkb_ptop;
  wire blkb_differs;
  /* verilator lint_off UNUSEDSIGNAL */
  // the micro-BTB keeps B's whole pairs
  wire [3:0] blkb_exit_end;
  wire [HBITS_W-1:0] blkb_exit_bits;
  wire [PCNT_W-1:0] blkb_pre_count;
  wire [PAIRS_W-1:0] blkb_pre_bits;
  // B is a trace block, never a repaired window entry
  wire blkb_kept;
  wire blkb_confirms;
  /* verilator lint_on UNUSEDSIGNAL */

  lfe_npc_p1 #(
      .XFERS(XFERS)
  ) u_p1b (
      .start        (p1b_start_reg),
      .win_next     ({WIN_W{1'b0}}),
      .suppress     (1'b0),
      .ras_top      (p1b_ras_top_reg),
      .p0_hit       (1'b1),
      .p0_trace     (1'b1),
      .p0_repaired  (1'b0),
      .p0_end       (p1b_p0_end_reg),
      .p0_taken     (p1b_p0_taken_reg),
      .p0_kind      (p1b_p0_kind_reg),
      .p0_next      (p1b_p0_next_reg),
      .p0_fall      (p1b_p0_fall_reg),
      .p0_count     (p1b_p0_count_reg),
      .p0_bits      (p1b_p0_bits_reg),
      .btb_hit      (1'b0),
      .btb_valid    ({XFERS{1'b0}}),
      .btb_end      ({XFERS * HOFF_W{1'b0}}),
      .btb_kind     ({XFERS * XFER_W{1'b0}}),
      .btb_target_ok({XFERS{1'b0}}),
      .btb_target   ({XFERS * VA_W{1'b0}}),
      .btb_meta     (1'b0),
      .tage_pred    (tage_p1b_pred),
      .tage_meta    (tage_p1b_meta),
      .itt_hit      (itt_p1b_hit),
      .itt_target   (itt_p1b_target),
      .itt_meta     (itt_p1b_meta),
      .tc_hit       (tc_p1b_hit),
      .tc_len       (tc_p1b_len),
      .tc_xrec      (tc_p1b_xrec),
      .tc_xret      (tc_p1b_xret),
      .tc_exit_kind (tc_p1b_exit_kind),
      .tc_exit_taken(tc_p1b_exit_taken),
      .tc_exit_next (tc_p1b_exit_next),
      .tc_exit_fall (tc_p1b_exit_fall),
      .tc_exit_end  (tc_p1b_exit_end),
      .blk_trace    (blkb_trace),
      .blk_next     (blkb_next),
      .blk_end      (blkb_end),
      .blk_taken    (blkb_taken),
      .blk_kind     (blkb_kind),
      .blk_count    (blkb_count),
      .blk_bits     (blkb_bits),
      .blk_xrec     (blkb_xrec),
      .blk_meta     (blkb_meta),
      .blk_fall     (blkb_fall),
      .blk_ras_op   (blkb_ras_op),
      .blk_pcnt     (blkb_pcnt),
      .blk_push     (blkb_push),
      .blk_ptop     (blkb_ptop),
      .exit_end     (blkb_exit_end),
      .exit_bits    (blkb_exit_bits),
      .pre_count    (blkb_pre_count),
      .pre_bits     (blkb_pre_bits),
      .differs      (blkb_differs),
      .kept         (blkb_kept),
      .confirms     (blkb_confirms)
  );

  // PIPELINE CONTROL
  // A block moves from P0 to P1 whether or not the units can take the next lookup, so that
  // a training write never delays the block in P0. A lookup that a unit refuses is issued
  // again from pc_reg, and the block behind it waits in P0 until its arrays are read. An
  // override squashes the block in P0, and the FTQ write of the overriding block can go in
  // the same cycle, so the override costs one bubble.
  //
  // A pair moves A into P1 and B into its read stage, and goes out only when the units take
  // both lookups. Otherwise A advances alone and B waits in P0 as a first block. B enters P1B
  // when A is written, so B is written after A and before the block behind it. P1B is older
  // than P1, so its override or cut wins and squashes P1, the read stage and P0.
  //
  // The return stack checks B exactly two cycles after the pair's advance. When A could not
  // be written in B's read cycle, B is cut in that check cycle instead, behind A in P1, and P0
  // starts again at B. This costs cycles only while the FTQ is full.
  wire lk_ready_all = btb_lk_ready && tage_lk_ready && itt_lk_ready && tc_lk_ready;

  // B is checked only in its first cycle in P1B, which is the return stack's check cycle. A B
  // that waits there for the FTQ must not take the return stack's check of the next pair, or
  // that pair's late cut would meet B's override and restart behind the squashed A.
  wire p1b_miss = !tc_p1b_hit;
  wire p1b_pending = p1b_valid_reg && !p1b_checked_reg &&
      (p1b_miss || blkb_differs || ras_p1b_differs);
  wire p1b_ovr = !rep_valid && p1b_pending;
  wire p1b_cut = p1b_ovr && p1b_miss;
  wire p1b_fix = p1b_ovr && !p1b_miss;
  wire late_cut = !rep_valid && br_valid_reg && br_late_reg;
  wire b_ovr = p1b_ovr || late_cut;

  // A pair's A that turns out not to be a trace block, or to touch the return stack, is
  // overridden even when its next PC holds, so that its entry is written back without B.
  wire p1_unpaired = p1_pair_reg && !(blk_trace && (blk_pcnt == {`LFE_RAS_PCNT_W{1'b0}}) &&
                                      (ras_action(
      blk_kind
  ) == RAS_NONE));
  wire p1_pending = p1_valid_reg && !p1_done_reg && (blk_differs || ras_p1_differs || p1_unpaired);
  wire override = !rep_valid && !p1b_pending && !late_cut && p1_pending;

  // FTQ writes: B on the first port and the P1 block behind it on the second.
  wire p1b_write = p1b_valid_reg && !p1b_miss;
  wire p1_write = p1_valid_reg && !p1b_pending;
  assign ftq_wr_valid  = p1b_write || p1_write;
  assign ftq_wr2_valid = p1b_write && p1_write;
  wire p1b_fire = p1b_write && ftq_wr_ready;
  wire p1_fire = p1_write && (p1b_write ? ftq_wr2_ready : ftq_wr_ready);

  // A block waiting in P1B after its override holds P0 until it is written, because the trace
  // cache keeps the second lookup's stale lines only up to the next advance.
  wire adv_ready = p0_valid_reg && p0_read_reg && (!p1_valid_reg || p1_fire) &&
      (!p1b_write || p1b_fire);
  wire adv = !rep_valid && !p1_pending && !b_ovr && adv_ready;
  wire reissue = !rep_valid && !p1_pending && !b_ovr && p0_valid_reg && !p0_read_reg;
  wire advb = !rep_valid && br_valid_reg && !br_late_reg && p1_fire && !p1_pending;

  wire lk_want = b_ovr || override || adv || reissue;
  wire lk_valid = rep_valid || (lk_want && lk_ready_all);
  wire lk_prio = rep_valid;
  wire pair_go = adv && pair_want && lk_ready_all;
  wire lkb_valid = pair_go;
  wire [VA_W-1:0] lkb_pc = hit_next;
  wire [VA_W-1:0] p1b_restart = late_cut ? br_start_reg : (p1b_miss ? p1b_start_reg : blkb_next);
  wire [VA_W-1:0] p0_issue = pair_want ? hit_b_next : p0_next;
  wire [VA_W-1:0] p0_landing = pair_go ? hit_b_next : p0_next;
  wire [VA_W-1:0] lk_pc = rep_valid ? rep_target :
                          (b_ovr ? p1b_restart :
                          (p1_pending ? blk_next : (p0_read_reg ? p0_issue : pc_reg)));

  always @(posedge clk) begin
    if (!rst_n) begin
      p0_valid_reg    <= 1'b0;
      p0_read_reg     <= 1'b0;
      pc_reg          <= {VA_W{1'b0}};
      p0_suppress_reg <= 1'b0;
      p1_valid_reg    <= 1'b0;
      p1_done_reg     <= 1'b0;
      br_valid_reg    <= 1'b0;
      br_late_reg     <= 1'b0;
      p1b_valid_reg   <= 1'b0;
      p1b_checked_reg <= 1'b0;
    end else if (rep_valid) begin
      p0_valid_reg    <= 1'b1;
      p0_read_reg     <= 1'b1;
      pc_reg          <= rep_target;
      p0_suppress_reg <= rep_tc_suppress;
      p1_valid_reg    <= 1'b0;
      br_valid_reg    <= 1'b0;
      p1b_valid_reg   <= 1'b0;
    end else begin
      if (lk_want) p0_read_reg <= lk_ready_all;
      if (b_ovr) begin
        pc_reg          <= p1b_restart;
        p0_suppress_reg <= 1'b0;
      end
      if (override || adv) begin
        pc_reg          <= override ? blk_next : p0_landing;
        p0_suppress_reg <= 1'b0;
      end

      if (p1b_ovr) begin
        p1_valid_reg <= 1'b0;
      end else if (adv) begin
        p1_valid_reg <= 1'b1;
        p1_done_reg  <= 1'b0;
      end else if (p1_fire) begin
        p1_valid_reg <= 1'b0;
      end else if (override) begin
        p1_done_reg <= 1'b1;
      end

      if (b_ovr || override) br_valid_reg <= 1'b0;
      else if (pair_go) br_valid_reg <= 1'b1;
      else if (advb) br_valid_reg <= 1'b0;
      br_late_reg <= br_valid_reg && !advb && !pair_go;

      if (advb) begin
        p1b_valid_reg   <= 1'b1;
        p1b_checked_reg <= 1'b0;
      end else if (p1b_cut || p1b_fire) begin
        p1b_valid_reg <= 1'b0;
      end else begin
        p1b_checked_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) p1_urepaired_reg <= 1'b0;
    else if (adv) p1_urepaired_reg <= hit_repaired;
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
      p1_pair_reg     <= pair_go;
    end
  end

  // SECOND BLOCK REGISTERS
  // B's snapshot is the state after A, and its return-stack state is A's, because A has no
  // action.
  always @(posedge clk) begin
    if (pair_go) begin
      br_start_reg    <= p0_next;
      br_astart_reg   <= pc_reg;
      br_aidx_reg     <= hit_idx;
      br_acount_reg   <= p0_count;
      br_hptr_reg     <= ghist_ptr_reg + {{(HPTR_W - PCNT_W - 1) {1'b0}}, p0_count, 1'b0};
      br_fold_reg     <= fold_first;
      br_ras_ckpt_reg <= ras_ckpt;
      br_ras_top_reg  <= ras_top;
      br_p0_end_reg   <= hit_b_end;
      br_p0_taken_reg <= hit_b_taken;
      br_p0_kind_reg  <= hit_b_kind;
      br_p0_next_reg  <= hit_b_next;
      br_p0_fall_reg  <= b_fall;
      br_p0_count_reg <= hit_b_count;
      br_p0_bits_reg  <= hit_b_bits;
    end
    if (advb) begin
      p1b_start_reg    <= br_start_reg;
      p1b_astart_reg   <= br_astart_reg;
      p1b_aidx_reg     <= br_aidx_reg;
      p1b_acount_reg   <= br_acount_reg;
      p1b_hptr_reg     <= br_hptr_reg;
      p1b_fold_reg     <= br_fold_reg;
      p1b_ras_ckpt_reg <= br_ras_ckpt_reg;
      p1b_ras_top_reg  <= br_ras_top_reg;
      p1b_p0_end_reg   <= br_p0_end_reg;
      p1b_p0_taken_reg <= br_p0_taken_reg;
      p1b_p0_kind_reg  <= br_p0_kind_reg;
      p1b_p0_next_reg  <= br_p0_next_reg;
      p1b_p0_fall_reg  <= br_p0_fall_reg;
      p1b_p0_count_reg <= br_p0_count_reg;
      p1b_p0_bits_reg  <= br_p0_bits_reg;
    end
  end

  // FTQ WRITE SIDE
  lfe_npc_ftq u_ftq (
      .p1_start      (p1_start_reg),
      .p1_hptr       (p1_hptr_reg),
      .p1_fold       (p1_fold_reg),
      .p1_ras_ckpt   (p1_ras_ckpt_reg),
      .p1_uhit       (p1_uhit_reg),
      .p1_uidx       (p1_uidx_reg),
      .blk_trace     (blk_trace),
      .blk_next      (blk_next),
      .blk_end       (blk_end),
      .blk_taken     (blk_taken),
      .blk_kind      (blk_kind),
      .blk_bits      (blk_bits),
      .blk_count     (blk_count),
      .blk_xrec      (blk_xrec),
      .blk_meta      (blk_meta),
      .blk_fall      (blk_fall),
      .tc_partial    (tc_partial),
      .tc_way        (tc_way),
      .tc_set        (tc_set),
      .tc_len        (tc_len),
      .tc_path       (tc_path),
      .p1b_write     (p1b_write),
      .p1b_start     (p1b_start_reg),
      .p1b_hptr      (p1b_hptr_reg),
      .p1b_fold      (p1b_fold_reg),
      .p1b_ras_ckpt  (p1b_ras_ckpt_reg),
      .blkb_trace    (blkb_trace),
      .blkb_next     (blkb_next),
      .blkb_end      (blkb_end),
      .blkb_taken    (blkb_taken),
      .blkb_kind     (blkb_kind),
      .blkb_bits     (blkb_bits),
      .blkb_count    (blkb_count),
      .blkb_xrec     (blkb_xrec),
      .blkb_meta     (blkb_meta),
      .blkb_fall     (blkb_fall),
      .tc_p1b_partial(tc_p1b_partial),
      .tc_p1b_way    (tc_p1b_way),
      .tc_p1b_set    (tc_p1b_set),
      .tc_p1b_len    (tc_p1b_len),
      .tc_p1b_path   (tc_p1b_path),
      .wr_blk        (ftq_wr_blk),
      .wr_fall       (ftq_wr_fall),
      .wr2_blk       (ftq_wr2_blk),
      .wr2_fall      (ftq_wr2_fall)
  );


  // HISTORY UPDATE
  // One update per cycle: a repair restores a snapshot and reapplies the pairs up to the
  // redirect point, an override restores the P1 or P1B block's start and applies its final
  // pairs, and an advance applies the P0 prediction, both blocks' pairs for a pair, to the
  // current state. The overrides' folds are formed apart from the other two and picked last,
  // because their pairs come out of P1 and P1B late.
  wire [HPTR_W-1:0] early_ptr;
  wire [FOLD_W-1:0] early_fold;
  wire [PCNT_W-1:0] early_count;
  wire [PAIRS_W-1:0] early_bits;
  wire [PCNT_W-1:0] ovrb_count;
  wire [PAIRS_W-1:0] ovrb_bits;
  wire [FOLD_W-1:0] ovrb_fold;
  wire [HIST_LEN-1:0] ring_next;
  wire [HPTR_W-1:0] ptr_next;
  wire early_valid = rep_valid || adv_ready;
  wire b_empty = late_cut || p1b_miss;

  lfe_npc_ring u_ring (
      .ring          (ghist_ring_reg),
      .ptr           (ghist_ptr_reg),
      .fold_now      (fold_now),
      .rep_valid     (rep_valid),
      .rep_snap_valid(rep_snap_valid),
      .rep_hist_ptr  (rep_hist_ptr),
      .rep_fold      (rep_blk[`LFE_BLK_FOLD_LSB+:FOLD_W]),
      .rep_hist_cnt  (rep_hist_cnt),
      .rep_hist_bits (rep_hist_bits),
      .adv           (adv),
      .p0_count      (p0_count),
      .p0_bits       (p0_bits),
      .pair_go       (pair_go),
      .pair_count    (pair_count),
      .pair_bits     (pair_bits),
      .p1_valid      (p1_valid_reg),
      .p1_hptr       (p1_hptr_reg),
      .p1_fold       (p1_fold_reg),
      .override      (override),
      .blk_count     (blk_count),
      .blk_bits      (blk_bits),
      .p1b_valid     (p1b_valid_reg),
      .p1b_hptr      (p1b_hptr_reg),
      .p1b_fold      (p1b_fold_reg),
      .b_ovr         (b_ovr),
      .b_empty       (b_empty),
      .late_cut      (late_cut),
      .br_hptr       (br_hptr_reg),
      .br_fold       (br_fold_reg),
      .blkb_count    (blkb_count),
      .blkb_bits     (blkb_bits),
      .early_ptr     (early_ptr),
      .early_fold    (early_fold),
      .early_count   (early_count),
      .early_bits    (early_bits),
      .ovrb_count    (ovrb_count),
      .ovrb_bits     (ovrb_bits),
      .ovrb_fold     (ovrb_fold),
      .ring_next     (ring_next),
      .ptr_next      (ptr_next)
  );

  lfe_hist u_hist (
      .clk       (clk),
      .rst_n     (rst_n),
      .ring      (ghist_ring_reg),
      .upd_valid (early_valid),
      .base_ptr  (early_ptr),
      .base_fold (early_fold),
      .upd_count (early_count),
      .upd_bits  (early_bits),
      .pair_look (pair_want && !rep_valid),
      .pair_valid(pair_go),
      .pair_count(pair_count),
      .pair_bits (pair_bits),
      .ovr_load  (adv),
      .ovr_start (ghist_ptr_reg),
      .ovr_valid (override),
      .ovr_fold  (p1_fold_reg),
      .ovr_count (blk_count),
      .ovr_bits  (blk_bits),
      .ovrb_load (advb),
      .ovrb_start(br_hptr_reg),
      .ovrb_valid(b_ovr),
      .ovrb_fold (ovrb_fold),
      .ovrb_count(ovrb_count),
      .ovrb_bits (ovrb_bits),
      .fold      (fold_now),
      .fold_first(fold_first),
      .fold_next (fold_next)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      ghist_ring_reg <= {HIST_LEN{1'b0}};
      ghist_ptr_reg  <= {HPTR_W{1'b0}};
    end else begin
      ghist_ring_reg <= ring_next;
      ghist_ptr_reg  <= ptr_next;
    end
  end

  // RETURN STACK
  wire [CKPT_W-1:0] rep_ckpt;
  wire [`LFE_RAS_PCNT_W-1:0] rep_pcnt;
  wire [1:0] rep_op;
  wire rep_addr_own;
  wire commit_valid;
  wire commit2_valid;

  lfe_npc_acts u_acts (
      .rep_none      (rep_none),
      .rep_snap_valid(rep_snap_valid),
      .rep_blk       (rep_blk),
      .rep_ras_op    (rep_ras_op),
      .p1b_valid     (p1b_valid_reg),
      .p1b_ras_ckpt  (p1b_ras_ckpt_reg),
      .p1_valid      (p1_valid_reg),
      .p1_ras_ckpt   (p1_ras_ckpt_reg),
      .ras_ckpt      (ras_ckpt),
      .trn_valid     (trn_valid),
      .trn_blk       (trn_blk),
      .trn2_valid    (trn2_valid),
      .trn2_blk      (trn2_blk),
      .rep_ckpt      (rep_ckpt),
      .rep_pcnt      (rep_pcnt),
      .rep_op        (rep_op),
      .rep_addr_own  (rep_addr_own),
      .commit_valid  (commit_valid),
      .commit2_valid (commit2_valid)
  );


  /* verilator lint_off UNUSEDSIGNAL */
  // the observation checker reads the depth
  wire [`LFE_RAS_DEPTH_W-1:0] ras_depth;
  /* verilator lint_on UNUSEDSIGNAL */

  lfe_ras u_ras (
      .clk          (clk),
      .rst_n        (rst_n),
      .top_addr     (ras_top),
      .top_depth    (ras_depth),
      .ckpt         (ras_ckpt),
      .adv_valid    (adv),
      .adv_pair     (pair_go),
      .adv_pcnt     (pair_go ? hit_b_pcnt : p0_pcnt),
      .adv_ptop     (pair_go ? hit_b_ptop : hit_ptop),
      .adv_op       (pair_go ? b_ras_op : p0_ras_op),
      .adv_addr     (pair_go ? b_fall : p0_fall),
      .p1_pcnt      (blk_pcnt),
      .p1_push      (blk_push),
      .p1_op        (blk_ras_op),
      .p1_addr      (blk_fall),
      .p1_ptop      (blk_ptop),
      .p1_differs   (ras_p1_differs),
      .ovr_valid    (override),
      .p1b_pcnt     (b_empty ? {`LFE_RAS_PCNT_W{1'b0}} : blkb_pcnt),
      .p1b_push     (blkb_push),
      .p1b_op       (b_empty ? RAS_NONE : blkb_ras_op),
      .p1b_addr     (blkb_fall),
      .p1b_ptop     (blkb_ptop),
      .p1b_differs  (ras_p1b_differs),
      .p1b_ovr_valid(b_ovr),
      .rep_valid    (rep_valid),
      .rep_ckpt     (rep_ckpt),
      .rep_pcnt     (rep_pcnt),
      .rep_op       (rep_op),
      .rep_addr_own (rep_addr_own),
      .rep_addr     (rep_ras_addr),
      .commit_valid (commit_valid),
      .commit2_valid(commit2_valid)
  );

  // PAIR LEARNING
  wire ubtb_pair_write;
  wire [UIDX_W-1:0] ubtb_pair_idx;
  wire [VA_W-1:0] ubtb_pair_start;
  wire [HOFF_W-1:0] ubtb_pair_end;
  wire [XFER_W-1:0] ubtb_pair_kind;
  wire ubtb_pair_taken;
  wire [VA_W-1:0] ubtb_pair_next;
  wire [VA_W-1:0] ubtb_pair_fall;
  wire [PCNT_W-1:0] ubtb_pair_count;
  wire [PAIRS_W-1:0] ubtb_pair_bits;
  wire [`LFE_RAS_PCNT_W-1:0] ubtb_pair_pcnt;
  wire [VA_W-1:0] ubtb_pair_ptop;
  wire ubtb_pair_cut;

  lfe_npc_learn u_learn (
      .clk       (clk),
      .rst_n     (rst_n),
      .rep_valid (rep_valid),
      .p1_fire   (p1_fire),
      .p1_pair   (p1_pair_reg),
      .p1_uhit   (p1_uhit_reg),
      .p1_utrace (p1_utrace_reg),
      .p1_uidx   (p1_uidx_reg),
      .p1_start  (p1_start_reg),
      .blk_trace (blk_trace),
      .blk_end   (blk_end),
      .blk_kind  (blk_kind),
      .blk_taken (blk_taken),
      .blk_next  (blk_next),
      .blk_fall  (blk_fall),
      .blk_count (blk_count),
      .blk_bits  (blk_bits),
      .blk_pcnt  (blk_pcnt),
      .blk_ptop  (blk_ptop),
      .p1b_write (p1b_write),
      .p1b_fire  (p1b_fire),
      .p1b_fix   (p1b_fix),
      .p1b_cut   (p1b_cut),
      .p1b_aidx  (p1b_aidx_reg),
      .p1b_astart(p1b_astart_reg),
      .p1b_acount(p1b_acount_reg),
      .blkb_end  (blkb_end),
      .blkb_kind (blkb_kind),
      .blkb_taken(blkb_taken),
      .blkb_next (blkb_next),
      .blkb_fall (blkb_fall),
      .blkb_count(blkb_count),
      .blkb_bits (blkb_bits),
      .blkb_pcnt (blkb_pcnt),
      .blkb_ptop (blkb_ptop),
      .pair_write(ubtb_pair_write),
      .pair_idx  (ubtb_pair_idx),
      .pair_start(ubtb_pair_start),
      .pair_end  (ubtb_pair_end),
      .pair_kind (ubtb_pair_kind),
      .pair_taken(ubtb_pair_taken),
      .pair_next (ubtb_pair_next),
      .pair_fall (ubtb_pair_fall),
      .pair_count(ubtb_pair_count),
      .pair_bits (ubtb_pair_bits),
      .pair_pcnt (ubtb_pair_pcnt),
      .pair_ptop (ubtb_pair_ptop),
      .pair_cut  (ubtb_pair_cut)
  );


  // MICRO-BTB
  // P1 writes the block it overrides with, and a repair trains the corrected window block.
  // A trace block that P1 confirms from a window entry is written too, without an override,
  // because only a trace entry can start a pair and such an entry would never be overridden.
  wire p1_promote = p1_fire && !p1_pending && !p1_done_reg && p1_uhit_reg && !p1_utrace_reg &&
      blk_trace;
  wire ubtb_confirm = p1_fire && blk_confirms;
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
      .hit_repaired (hit_repaired),
      .hit_pair     (hit_pair),
      .hit_b_end    (hit_b_end),
      .hit_b_kind   (hit_b_kind),
      .hit_b_taken  (hit_b_taken),
      .hit_b_next   (hit_b_next),
      .hit_b_fall   (hit_b_fall),
      .hit_b_count  (hit_b_count),
      .hit_b_bits   (hit_b_bits),
      .hit_b_pcnt   (hit_b_pcnt),
      .hit_b_ptop   (hit_b_ptop),
      .train_valid  (rep_valid && rep_train),
      .train_blk    (rep_blk),
      .train_en     (train_en),
      .train_hit    (train_hit),
      .confirm_valid(ubtb_confirm),
      .confirm_idx  (p1_uidx_reg),
      .p1_write     (override || p1_promote),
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
      .blk_ptop     (blk_ptop),
      .pair_write   (ubtb_pair_write),
      .pair_idx     (ubtb_pair_idx),
      .pair_start   (ubtb_pair_start),
      .pair_end     (ubtb_pair_end),
      .pair_kind    (ubtb_pair_kind),
      .pair_taken   (ubtb_pair_taken),
      .pair_next    (ubtb_pair_next),
      .pair_fall    (ubtb_pair_fall),
      .pair_count   (ubtb_pair_count),
      .pair_bits    (ubtb_pair_bits),
      .pair_pcnt    (ubtb_pair_pcnt),
      .pair_ptop    (ubtb_pair_ptop),
      .cut_valid    (ubtb_pair_cut),
      .cut_idx      (p1b_aidx_reg)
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

  wire [SLOTS-1:0] tage_cond2_valid;
  wire [SLOTS-1:0] tage_cond2_taken;
  wire [SLOTS-1:0] tage_cond2_pred;
  wire itt_trn2_valid;

  lfe_npc_trn u_trn2 (
      .trn_valid      (trn2_valid),
      .trn_blk        (trn2_blk),
      .tage_cond_valid(tage_cond2_valid),
      .tage_cond_taken(tage_cond2_taken),
      .tage_cond_pred (tage_cond2_pred),
      .itt_valid      (itt_trn2_valid)
  );

  // TAGE
  /* verilator lint_off UNUSEDSIGNAL */
  // a dropped update is counted by the TAGE checker
  wire tage_drop_event;
  wire tage_drop2_event;
  /* verilator lint_on UNUSEDSIGNAL */

  lfe_tage u_tage (
      .clk            (clk),
      .rst_n          (rst_n),
      .lk_valid       (lk_valid),
      .lk_prio        (lk_prio),
      .lk_pc          (lk_pc),
      .lk_fold        (fold_next),
      .lk_ready       (tage_lk_ready),
      .adv            (adv),
      .p1_pred        (tage_pred),
      .p1_meta        (tage_meta),
      .lkb_valid      (lkb_valid),
      .lkb_pc         (lkb_pc),
      .lkb_fold       (fold_first),
      .advb           (advb),
      .p1b_pred       (tage_p1b_pred),
      .p1b_meta       (tage_p1b_meta),
      .trn_valid      (trn_valid),
      .trn_pc         (trn_blk[`LFE_BLK_START_LSB+:VA_W]),
      .trn_fold       (trn_blk[`LFE_BLK_FOLD_LSB+:FOLD_W]),
      .trn_cond_valid (tage_cond_valid),
      .trn_cond_taken (tage_cond_taken),
      .trn_cond_pred  (tage_cond_pred),
      .trn_meta       (trn_blk[`LFE_BLK_META_LSB+`LFE_META_TAGE_LSB+:`LFE_TAGE_META_W]),
      .trn_drop_event (tage_drop_event),
      .trn2_valid     (trn2_valid),
      .trn2_pc        (trn2_blk[`LFE_BLK_START_LSB+:VA_W]),
      .trn2_fold      (trn2_blk[`LFE_BLK_FOLD_LSB+:FOLD_W]),
      .trn2_cond_valid(tage_cond2_valid),
      .trn2_cond_taken(tage_cond2_taken),
      .trn2_cond_pred (tage_cond2_pred),
      .trn2_meta      (trn2_blk[`LFE_BLK_META_LSB+`LFE_META_TAGE_LSB+:`LFE_TAGE_META_W]),
      .trn2_drop_event(tage_drop2_event)
  );

  // ITT
  lfe_itt u_itt (
      .clk        (clk),
      .rst_n      (rst_n),
      .lk_valid   (lk_valid),
      .lk_prio    (lk_prio),
      .lk_pc      (lk_pc),
      .lk_fold    (fold_next),
      .lk_ready   (itt_lk_ready),
      .adv        (adv),
      .flush      (rep_valid),
      .p1_kill    (override || b_ovr),
      .p1_hit     (itt_hit),
      .p1_target  (itt_target),
      .p1_meta    (itt_meta),
      .lkb_valid  (lkb_valid),
      .lkb_pc     (lkb_pc),
      .lkb_fold   (fold_first),
      .advb       (advb),
      .p1b_kill   (override || b_ovr),
      .p1b_hit    (itt_p1b_hit),
      .p1b_target (itt_p1b_target),
      .p1b_meta   (itt_p1b_meta),
      .trn_valid  (itt_trn_valid),
      .trn_pc     (trn_blk[`LFE_BLK_START_LSB+:VA_W]),
      .trn_fold   (trn_blk[`LFE_BLK_FOLD_LSB+:FOLD_W]),
      .trn_target (trn_blk[`LFE_BLK_NEXT_LSB+:VA_W]),
      .trn_meta   (trn_blk[`LFE_BLK_META_LSB+`LFE_META_ITT_LSB+:`LFE_ITT_META_W]),
      .trn2_valid (itt_trn2_valid),
      .trn2_pc    (trn2_blk[`LFE_BLK_START_LSB+:VA_W]),
      .trn2_fold  (trn2_blk[`LFE_BLK_FOLD_LSB+:FOLD_W]),
      .trn2_target(trn2_blk[`LFE_BLK_NEXT_LSB+:VA_W]),
      .trn2_meta  (trn2_blk[`LFE_BLK_META_LSB+`LFE_META_ITT_LSB+:`LFE_ITT_META_W])
  );

  // BTB
  /* verilator lint_off UNUSEDSIGNAL */
  // fall-through addresses are formed in P1 from the end, and drops are counted by its checker
  wire [XFERS*VA_W-1:0] btb_fall;
  wire [VA_W-1:0] btb_seq;
  wire btb_drop_event;
  wire btb_drop2_event;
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
      .p1_kill          (override || b_ovr),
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
      .trn_drop_event   (btb_drop_event),
      .trn2_valid       (trn2_valid),
      .trn2_blk         (trn2_blk),
      .trn2_drop_event  (btb_drop2_event)
  );

  // TRACE CACHE
  assign tc_lk_valid = lk_valid;
  assign tc_lk_prio = lk_prio;
  assign tc_lk_pc = lk_pc;
  assign tc_adv = adv;
  assign tc_pred = tage_pred;
  assign tc_lkb_valid = lkb_valid;
  assign tc_lkb_pc = lkb_pc;
  assign tc_advb = advb;
  assign tc_p1b_pred = tage_p1b_pred;

  // EVENTS
  assign override_event = override;
  assign pair_event = p1b_fire;
  assign p1b_override_event = p1b_ovr;
  assign lk_conflict_event = lk_want && !lk_ready_all;

endmodule
