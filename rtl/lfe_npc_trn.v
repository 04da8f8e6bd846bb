// Training fan-out of a committed FTQ entry to TAGE and the ITT.
`include "lfe_defs.vh"

module lfe_npc_trn (
    input wire                  trn_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the exit fields, the transfer records and the ITT metadata
    input wire [`LFE_BLK_W-1:0] trn_blk,
    /* verilator lint_on UNUSEDSIGNAL */

    // TAGE: conditional slots of the block in program order
    output wire [`LFE_TAGE_SLOTS-1:0] tage_cond_valid,
    output wire [`LFE_TAGE_SLOTS-1:0] tage_cond_taken,
    output wire [`LFE_TAGE_SLOTS-1:0] tage_cond_pred,

    // ITT: a taken indirect exit to learn
    output wire itt_valid
);

  // WIDTHS
  localparam integer HOFF_W = `LFE_HOFF_W;
  localparam integer XFER_W = `LFE_XFER_W;
  localparam integer XRECS = `LFE_XRECS;
  localparam integer XREC_W = `LFE_XREC_W;
  localparam integer XPOS_W = `LFE_XREC_POS_W;
  localparam integer TLEN_W = `LFE_TC_LEN_W;
  localparam integer SLOTS = `LFE_TAGE_SLOTS;
  localparam integer SLOT_CNT_W = 2;

  `include "lfe_hist_hash.vh"

  wire trace = trn_blk[`LFE_BLK_TRACE_BIT];
  wire taken = trn_blk[`LFE_BLK_TAKEN_BIT];
  wire [XFER_W-1:0] kind = trn_blk[`LFE_BLK_KIND_LSB+:XFER_W];
  wire [HOFF_W-1:0] end_hoff = trn_blk[`LFE_BLK_END_LSB+:HOFF_W];
  wire [TLEN_W-1:0] tlen = trn_blk[`LFE_BLK_TLEN_LSB+:TLEN_W];
  wire [XRECS*XREC_W-1:0] xrec = trn_blk[`LFE_BLK_XREC_LSB+:XRECS*XREC_W];

  // EXIT POSITION
  // The exit is the last micro-op of a trace block and the instruction ending at end_hoff of
  // a window block, in the units of the record positions.
  wire [TLEN_W-1:0] last_slot = tlen - {{(TLEN_W - 1) {1'b0}}, 1'b1};
  wire [XPOS_W-1:0] exit_pos = trace ? {{(XPOS_W - TLEN_W) {1'b0}}, last_slot} : end_hoff;

  // CONDITIONAL SLOTS
  // A recorded conditional counts unless it sits at the exit while the exit is no longer a
  // conditional. At the exit it resolves as the exit, elsewhere as recorded. An exit that is
  // a conditional without a record was not predicted, so it takes a slot predicted not taken.
  reg [SLOTS-1:0] cond_valid;
  reg [SLOTS-1:0] cond_taken;
  reg [SLOTS-1:0] cond_pred;
  reg [SLOT_CNT_W-1:0] used;
  reg exit_recorded;
  reg at_exit;
  integer r;

  always @* begin
    cond_valid    = {SLOTS{1'b0}};
    cond_taken    = {SLOTS{1'b0}};
    cond_pred     = {SLOTS{1'b0}};
    used          = {SLOT_CNT_W{1'b0}};
    exit_recorded = 1'b0;
    for (r = 0; r < XRECS; r = r + 1) begin
      at_exit = xrec[r*XREC_W+`LFE_XREC_POS_LSB+:XPOS_W] == exit_pos;
      if (xrec[r*XREC_W+`LFE_XREC_VALID_BIT] &&
          (xrec[r*XREC_W+`LFE_XREC_KIND_LSB+:XFER_W] == `LFE_XFER_COND) &&
          (!at_exit || (kind == `LFE_XFER_COND)) && (used != SLOTS[SLOT_CNT_W-1:0])) begin
        cond_valid[used] = 1'b1;
        cond_taken[used] = at_exit ? taken : xrec[r*XREC_W+`LFE_XREC_TAKEN_BIT];
        cond_pred[used]  = xrec[r*XREC_W+`LFE_XREC_TAKEN_BIT];
        if (at_exit) exit_recorded = 1'b1;
        used = used + 2'd1;
      end
    end
    if ((kind == `LFE_XFER_COND) && !exit_recorded && (used != SLOTS[SLOT_CNT_W-1:0])) begin
      cond_valid[used] = 1'b1;
      cond_taken[used] = taken;
      cond_pred[used]  = 1'b0;
    end
  end

  assign tage_cond_valid = cond_valid;
  assign tage_cond_taken = cond_taken;
  assign tage_cond_pred = cond_pred;

  // INDIRECT TARGET
  // A return trains the ITT when its target was mispredicted or the ITT hit in P1, so that the
  // table learns only the returns that the return stack gets wrong. A wrong target shows in the
  // exit record's history pair, which P1 hashed from the predicted target, unless both targets
  // hash alike. A record marked not taken was written by the FTQ for a return that the BPU did
  // not predict, so it is no prediction and the return trains.
  wire [3:0] next_half = trn_blk[`LFE_BLK_NEXT_LSB+1+:4];  // next PC [4:1]
  wire itt_hit = trn_blk[`LFE_BLK_META_LSB+`LFE_META_ITT_LSB];
  wire is_return = (kind == `LFE_XFER_RET) || (kind == `LFE_XFER_CORET);

  wire [`LFE_GHIST_BITS-1:0] exit_pair = hist_hash(end_hoff[3:0], next_half);

  reg exit_pair_ok;
  integer e;

  always @* begin
    exit_pair_ok = 1'b0;
    for (e = 0; e < XRECS; e = e + 1) begin
      if (xrec[e*XREC_W+`LFE_XREC_VALID_BIT] && xrec[e*XREC_W+`LFE_XREC_TAKEN_BIT] &&
          (xrec[e*XREC_W+`LFE_XREC_POS_LSB+:XPOS_W] == exit_pos) &&
          (xrec[e*XREC_W+`LFE_XREC_KIND_LSB+:XFER_W] == kind) &&
          (xrec[e*XREC_W+`LFE_XREC_HBITS_LSB+:`LFE_GHIST_BITS] == exit_pair)) begin
        exit_pair_ok = 1'b1;
      end
    end
  end

  assign itt_valid = trn_valid && taken && ((kind == `LFE_XFER_JALR) || (kind == `LFE_XFER_ICALL) ||
      (is_return && (itt_hit || !exit_pair_ok)));

endmodule
