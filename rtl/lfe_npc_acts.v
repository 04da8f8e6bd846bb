// Return-stack actions of a repaired block and of the committed blocks.
`include "lfe_defs.vh"

module lfe_npc_acts (
    // repair
    input wire                  rep_none,
    input wire                  rep_snap_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the snapshot and the exit fields
    input wire [`LFE_BLK_W-1:0] rep_blk,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [           1:0] rep_ras_op,

    // oldest blocks in flight
    input wire                       p1b_valid,
    input wire [`LFE_RAS_CKPT_W-1:0] p1b_ras_ckpt,
    input wire                       p1_valid,
    input wire [`LFE_RAS_CKPT_W-1:0] p1_ras_ckpt,
    input wire [`LFE_RAS_CKPT_W-1:0] ras_ckpt,

    // committed blocks
    input wire                  trn_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the exit fields
    input wire [`LFE_BLK_W-1:0] trn_blk,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                  trn2_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`LFE_BLK_W-1:0] trn2_blk,
    /* verilator lint_on UNUSEDSIGNAL */

    // to the return stack
    output wire [`LFE_RAS_CKPT_W-1:0] rep_ckpt,
    output wire [`LFE_RAS_PCNT_W-1:0] rep_pcnt,
    output wire [                1:0] rep_op,
    output wire                       rep_addr_own,
    output wire                       commit_valid,
    output wire                       commit2_valid
);

  // WIDTHS
  localparam integer HOFF_W = `LFE_HOFF_W;
  localparam integer XFER_W = `LFE_XFER_W;
  localparam integer CKPT_W = `LFE_RAS_CKPT_W;
  localparam integer XRECS = `LFE_XRECS;
  localparam integer XREC_W = `LFE_XREC_W;

  localparam [1:0] RAS_NONE = 2'd0;
  localparam [1:0] RAS_PUSH = 2'd1;
  localparam [1:0] RAS_POP_PUSH = 2'd3;

  // REPAIR
  // A repair that names no entry only restores the oldest uncommitted state, like the history.
  assign rep_ckpt = rep_snap_valid ? rep_blk[`LFE_BLK_RAS_LSB+:CKPT_W] :
                    (p1b_valid ? p1b_ras_ckpt : (p1_valid ? p1_ras_ckpt : ras_ckpt));

  wire [`LFE_RAS_PCNT_W-1:0] rep_acts_pcnt;
  wire [1:0] rep_acts_op;
  wire rep_acts_own;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [XRECS-1:0] rep_acts_rec;
  wire [XRECS-1:0] trn_acts_rec;
  wire trn_acts_own;
  wire [XRECS-1:0] trn2_acts_rec;
  wire trn2_acts_own;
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

  assign rep_pcnt = rep_none ? {`LFE_RAS_PCNT_W{1'b0}} : rep_acts_pcnt;
  assign rep_op = rep_none ? RAS_NONE : (rep_acts_own ? rep_acts_op : rep_ras_op);
  assign rep_addr_own = rep_acts_own;

  // COMMIT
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

  assign commit_valid  = trn_valid && trn_pushes;
  assign commit2_valid = trn2_valid && trn2_pushes;

endmodule
