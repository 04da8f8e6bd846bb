// P1 trace selection: agreement of each candidate with the predictions, winner and its exit.
`include "lfe_defs.vh"
`include "lfe_tcache_desc.vh"

module lfe_tcache_select (
    input wire [     `LFE_TCC_W-1:0] cand_0,
    input wire [     `LFE_TCC_W-1:0] cand_1,
    input wire [                3:0] better,  // candidate 1 ranks first, by pred[1:0]
    input wire [`LFE_TAGE_SLOTS-1:0] pred,

    output wire                              hit,
    output wire                              partial,
    output wire [         `LFE_TC_WAY_W-1:0] way,
    output wire [         `LFE_TC_LEN_W-1:0] len,
    output wire [        `LFE_TC_PATH_W-1:0] path,
    output wire [`LFE_XRECS*`LFE_XREC_W-1:0] xrec,
    output wire [ `LFE_XRECS*`LFE_VA_W-1:0] xret,
    output wire [           `LFE_XFER_W-1:0] exit_kind,
    output wire                              exit_taken,
    output wire [             `LFE_VA_W-1:0] exit_next,
    output wire [             `LFE_VA_W-1:0] exit_fall,
    output wire [                       3:0] exit_end
);

  // WIDTHS
  localparam integer CAND_W = `LFE_TCC_W;
  localparam integer WAY_W = `LFE_TC_WAY_W;
  localparam integer LEN_W = `LFE_TC_LEN_W;
  localparam integer PATH_W = `LFE_TC_PATH_W;
  localparam integer SLOT_W = `LFE_TC_SLOT_W;
  localparam integer XFER_W = `LFE_XFER_W;
  localparam integer HBITS_W = `LFE_GHIST_BITS;
  localparam integer PC_W = `LFE_VA_W - 1;
  localparam integer RECS = `LFE_XRECS;
  localparam integer TCR_W = `LFE_TCR_W;
  localparam integer XREC_W = `LFE_XREC_W;
  localparam integer XPOS_W = `LFE_XREC_POS_W;
  localparam integer OUT_W = LEN_W + PATH_W + WAY_W + RECS * XREC_W + RECS * PC_W + XFER_W + 2 +
      2 * PC_W + 4;

  // descriptor field offsets inside a candidate
  localparam integer D = `LFE_TCC_DESC_LSB - `LFE_TCD_PATH_LSB;
  localparam integer PATH_LSB = D + `LFE_TCD_PATH_LSB;
  localparam integer LEN_LSB = D + `LFE_TCD_LEN_LSB;
  localparam integer REC_LSB = D + `LFE_TCD_REC_LSB;
  localparam integer END_LSB = D + `LFE_TCD_END_LSB;
  localparam integer FALL_LSB = D + `LFE_TCD_FALL_LSB;
  localparam integer TARGET_LSB = D + `LFE_TCD_TARGET_LSB;
  localparam integer ALT0_LSB = D + `LFE_TCD_ALT0_LSB;
  localparam integer ALT1_LSB = D + `LFE_TCD_ALT1_LSB;
  localparam integer TERM_LSB = D + `LFE_TCD_TERM_LSB;
  localparam integer C0REC_BIT = D + `LFE_TCD_C0REC_BIT;
  localparam integer LEN0_LSB = D + `LFE_TCD_LEN0_LSB;
  localparam integer LEN1_LSB = D + `LFE_TCD_LEN1_LSB;

  localparam [1:0] TERM_NONE = 2'd3;

  // PER CANDIDATE
  // Branch k of the line diverges when its stored outcome differs from prediction slot k,
  // and the block is then the prefix through that branch. A full hit takes the exit's
  // direction from the slot after the embedded branches.
  wire [        1:0] cand_valid;
  wire [2*OUT_W-1:0] cand_out;

  genvar cand;
  genvar rec;
  generate
    for (cand = 0; cand < 2; cand = cand + 1) begin : g_cand
      wire [CAND_W-1:0] bits = (cand == 0) ? cand_0 : cand_1;
      wire [PATH_W-1:0] cand_path = bits[PATH_LSB+:PATH_W];
      wire [1:0] branches = cand_path[3:2];
      wire [1:0] stored = cand_path[1:0];
      wire [1:0] term = bits[TERM_LSB+:2];
      wire c0_rec = bits[C0REC_BIT];

      wire div_0 = (branches != 2'd0) && (stored[0] != pred[0]);
      wire div_1 = !div_0 && (branches[1]) && (stored[1] != pred[1]);
      wire full = !div_0 && !div_1;
      wire exit_pred = branches[1] ? pred[2] : branches[0] ? pred[1] : pred[0];

      wire [XFER_W-1:0] term_kind = (term == TERM_NONE) ? `LFE_XFER_NONE :
          bits[REC_LSB+term*TCR_W+`LFE_TCR_KIND_LSB+:XFER_W];
      wire term_cond = (term_kind == `LFE_XFER_COND);
      wire term_fall = (term_kind == `LFE_XFER_NONE) || (term_cond && !exit_pred);

      wire [XFER_W-1:0] out_kind = full ? term_kind : `LFE_XFER_COND;
      wire out_taken = div_0 ? pred[0] : div_1 ? pred[1] :
          (term_cond ? exit_pred : (term_kind != `LFE_XFER_NONE));
      wire [PC_W-1:0] out_next = div_0 ? bits[ALT0_LSB+:PC_W] : div_1 ? bits[ALT1_LSB+:PC_W] :
          term_fall ? bits[FALL_LSB+:PC_W] : bits[TARGET_LSB+:PC_W];
      wire [PC_W-1:0] out_fall = full ? bits[FALL_LSB+:PC_W] : {PC_W{1'b0}};
      wire [3:0] out_end = full ? bits[END_LSB+:4] : 4'd0;
      wire [LEN_W-1:0] out_len = div_0 ? bits[LEN0_LSB+:LEN_W] :
          div_1 ? bits[LEN1_LSB+:LEN_W] : bits[LEN_LSB+:LEN_W];

      // delivered records and call return addresses
      wire [RECS*XREC_W-1:0] out_xrec;
      wire [  RECS*PC_W-1:0] out_xret;
      wire first_call = bits[REC_LSB+`LFE_TCR_KIND_LSB+:XFER_W] == `LFE_XFER_CALL;
      for (rec = 0; rec < RECS; rec = rec + 1) begin : g_rec
        wire [TCR_W-1:0] stored_rec = bits[REC_LSB+rec*TCR_W+:TCR_W];
        wire at_div_0 = div_0 && (rec == (c0_rec ? 1 : 0));
        wire at_div_1 = div_1 && (rec == 1);
        wire at_exit = full && term_cond && (term == rec);
        wire past_div = (div_0 && (rec > (c0_rec ? 1 : 0))) || (div_1 && (rec > 1));
        wire taken = at_div_0 ? pred[0] : at_div_1 ? pred[1] : at_exit ? exit_pred :
            stored_rec[`LFE_TCR_TAKEN_BIT];

        assign out_xrec[rec*XREC_W+`LFE_XREC_VALID_BIT] = stored_rec[`LFE_TCR_VALID_BIT] &&
            !past_div;
        assign out_xrec[rec*XREC_W+`LFE_XREC_POS_LSB+:XPOS_W] = {
          {(XPOS_W - SLOT_W) {1'b0}}, stored_rec[`LFE_TCR_SLOT_LSB+:SLOT_W]
        };
        assign out_xrec[rec*XREC_W+`LFE_XREC_KIND_LSB+:XFER_W] =
            stored_rec[`LFE_TCR_KIND_LSB+:XFER_W];
        assign out_xrec[rec*XREC_W+`LFE_XREC_TAKEN_BIT] = taken;
        assign out_xrec[rec*XREC_W+`LFE_XREC_HBITS_LSB+:HBITS_W] =
            stored_rec[`LFE_TCR_HBITS_LSB+:HBITS_W];

        wire is_call = stored_rec[`LFE_TCR_VALID_BIT] && !past_div &&
            (stored_rec[`LFE_TCR_KIND_LSB+:XFER_W] == `LFE_XFER_CALL);
        wire [PC_W-1:0] ret = (term == rec) ? bits[FALL_LSB+:PC_W] :
            (rec == 1 && first_call) ? bits[ALT0_LSB+:PC_W] : bits[ALT1_LSB+:PC_W];
        assign out_xret[rec*PC_W+:PC_W] = is_call ? ret : {PC_W{1'b0}};
      end

      assign cand_valid[cand] = bits[`LFE_TCC_VALID_BIT];
      assign cand_out[cand*OUT_W+:OUT_W] = {
        out_len,
        cand_path,
        bits[`LFE_TCC_WAY_LSB+:WAY_W],
        out_xrec,
        out_xret,
        out_kind,
        out_taken,
        !full,
        out_next,
        out_fall,
        out_end
      };
    end
  endgenerate

  // WINNER
  // Longest agreement first, then the longer delivered prefix, then the lower way.
  wire pick_1 = cand_valid[1] && (!cand_valid[0] || better[pred[1:0]]);

  wire [OUT_W-1:0] out = pick_1 ? cand_out[OUT_W+:OUT_W] : cand_out[0+:OUT_W];
  wire out_partial;
  wire [PC_W-1:0] out_next;
  wire [PC_W-1:0] out_fall;
  wire [RECS*PC_W-1:0] out_ret;

  assign hit = |cand_valid;
  assign {len, path, way, xrec, out_ret, exit_kind, exit_taken, out_partial, out_next, out_fall,
          exit_end} = out;

  genvar ret_index;
  generate
    for (ret_index = 0; ret_index < RECS; ret_index = ret_index + 1) begin : g_ret
      assign xret[ret_index*`LFE_VA_W+:`LFE_VA_W] = {out_ret[ret_index*PC_W+:PC_W], 1'b0};
    end
  endgenerate
  assign partial = hit && out_partial;
  assign exit_next = {out_next, 1'b0};
  assign exit_fall = {out_fall, 1'b0};

endmodule
