// FTQ entries of the P1 and P1B blocks and their order on the two write ports.
`include "lfe_defs.vh"

module lfe_npc_ftq (
    // P1 block
    input wire [             `LFE_VA_W-1:0] p1_start,
    input wire [      `LFE_GHIST_PTR_W-1:0] p1_hptr,
    input wire [           `LFE_FOLD_W-1:0] p1_fold,
    input wire [       `LFE_RAS_CKPT_W-1:0] p1_ras_ckpt,
    input wire                              p1_uhit,
    input wire [       `LFE_UBTB_IDX_W-1:0] p1_uidx,
    input wire                              blk_trace,
    input wire [             `LFE_VA_W-1:0] blk_next,
    input wire [           `LFE_HOFF_W-1:0] blk_end,
    input wire                              blk_taken,
    input wire [           `LFE_XFER_W-1:0] blk_kind,
    input wire [      `LFE_BLK_HBITS_W-1:0] blk_bits,
    input wire [       `LFE_BLK_HCNT_W-1:0] blk_count,
    input wire [`LFE_XRECS*`LFE_XREC_W-1:0] blk_xrec,
    input wire [           `LFE_META_W-1:0] blk_meta,
    input wire [             `LFE_VA_W-1:0] blk_fall,
    input wire                              tc_partial,
    input wire [         `LFE_TC_WAY_W-1:0] tc_way,
    input wire [         `LFE_TC_SET_W-1:0] tc_set,
    input wire [         `LFE_TC_LEN_W-1:0] tc_len,
    input wire [        `LFE_TC_PATH_W-1:0] tc_path,

    // P1B block
    input wire                              p1b_write,
    input wire [             `LFE_VA_W-1:0] p1b_start,
    input wire [      `LFE_GHIST_PTR_W-1:0] p1b_hptr,
    input wire [           `LFE_FOLD_W-1:0] p1b_fold,
    input wire [       `LFE_RAS_CKPT_W-1:0] p1b_ras_ckpt,
    input wire                              blkb_trace,
    input wire [             `LFE_VA_W-1:0] blkb_next,
    input wire [           `LFE_HOFF_W-1:0] blkb_end,
    input wire                              blkb_taken,
    input wire [           `LFE_XFER_W-1:0] blkb_kind,
    input wire [      `LFE_BLK_HBITS_W-1:0] blkb_bits,
    input wire [       `LFE_BLK_HCNT_W-1:0] blkb_count,
    input wire [`LFE_XRECS*`LFE_XREC_W-1:0] blkb_xrec,
    input wire [           `LFE_META_W-1:0] blkb_meta,
    input wire [             `LFE_VA_W-1:0] blkb_fall,
    input wire                              tc_p1b_partial,
    input wire [         `LFE_TC_WAY_W-1:0] tc_p1b_way,
    input wire [         `LFE_TC_SET_W-1:0] tc_p1b_set,
    input wire [         `LFE_TC_LEN_W-1:0] tc_p1b_len,
    input wire [        `LFE_TC_PATH_W-1:0] tc_p1b_path,

    // write ports
    output wire [`LFE_BLK_W-1:0] wr_blk,
    output wire [ `LFE_VA_W-1:0] wr_fall,
    output wire [`LFE_BLK_W-1:0] wr2_blk,
    output wire [ `LFE_VA_W-1:0] wr2_fall
);

  // WIDTHS
  localparam integer VA_W = `LFE_VA_W;
  localparam integer HOFF_W = `LFE_HOFF_W;
  localparam integer XFER_W = `LFE_XFER_W;
  localparam integer HPTR_W = `LFE_GHIST_PTR_W;
  localparam integer PAIRS_W = `LFE_BLK_HBITS_W;
  localparam integer PCNT_W = `LFE_BLK_HCNT_W;
  localparam integer FOLD_W = `LFE_FOLD_W;
  localparam integer CKPT_W = `LFE_RAS_CKPT_W;
  localparam integer UIDX_W = `LFE_UBTB_IDX_W;
  localparam integer XRECS = `LFE_XRECS;
  localparam integer XREC_W = `LFE_XREC_W;

  // P1 ENTRY
  wire [`LFE_BLK_W-1:0] p1_entry;

  assign p1_entry[`LFE_BLK_START_LSB+:VA_W] = p1_start;
  assign p1_entry[`LFE_BLK_NEXT_LSB+:VA_W] = blk_next;
  assign p1_entry[`LFE_BLK_END_LSB+:HOFF_W] = blk_end;
  assign p1_entry[`LFE_BLK_TAKEN_BIT] = blk_taken;
  assign p1_entry[`LFE_BLK_KIND_LSB+:XFER_W] = blk_kind;
  assign p1_entry[`LFE_BLK_HPTR_LSB+:HPTR_W] = p1_hptr;
  assign p1_entry[`LFE_BLK_HBITS_LSB+:PAIRS_W] = blk_bits;
  assign p1_entry[`LFE_BLK_HCNT_LSB+:PCNT_W] = blk_count;
  assign p1_entry[`LFE_BLK_FOLD_LSB+:FOLD_W] = p1_fold;
  assign p1_entry[`LFE_BLK_RAS_LSB+:CKPT_W] = p1_ras_ckpt;
  assign p1_entry[`LFE_BLK_UHIT_BIT] = p1_uhit;
  assign p1_entry[`LFE_BLK_UIDX_LSB+:UIDX_W] = p1_uidx;
  assign p1_entry[`LFE_BLK_XREC_LSB+:XRECS*XREC_W] = blk_xrec;
  assign p1_entry[`LFE_BLK_META_LSB+:`LFE_META_W] = blk_meta;
  assign p1_entry[`LFE_BLK_TRACE_BIT] = blk_trace;
  assign p1_entry[`LFE_BLK_TSET_LSB+:`LFE_TC_SET_W] = blk_trace ? tc_set : {`LFE_TC_SET_W{1'b0}};
  assign p1_entry[`LFE_BLK_TWAY_LSB+:`LFE_TC_WAY_W] = blk_trace ? tc_way : {`LFE_TC_WAY_W{1'b0}};
  assign p1_entry[`LFE_BLK_TLEN_LSB+:`LFE_TC_LEN_W] = blk_trace ? tc_len : {`LFE_TC_LEN_W{1'b0}};
  assign p1_entry[`LFE_BLK_TPATH_LSB+:`LFE_TC_PATH_W] =
      blk_trace ? tc_path : {`LFE_TC_PATH_W{1'b0}};
  assign p1_entry[`LFE_BLK_TPARTIAL_BIT] = blk_trace && tc_partial;
  assign p1_entry[`LFE_BLK_TMARK_BIT] = 1'b0;

  // P1B ENTRY
  // B is written only on a trace hit, and has no micro-BTB entry of its own.
  wire [`LFE_BLK_W-1:0] p1b_entry;

  assign p1b_entry[`LFE_BLK_START_LSB+:VA_W] = p1b_start;
  assign p1b_entry[`LFE_BLK_NEXT_LSB+:VA_W] = blkb_next;
  assign p1b_entry[`LFE_BLK_END_LSB+:HOFF_W] = blkb_end;
  assign p1b_entry[`LFE_BLK_TAKEN_BIT] = blkb_taken;
  assign p1b_entry[`LFE_BLK_KIND_LSB+:XFER_W] = blkb_kind;
  assign p1b_entry[`LFE_BLK_HPTR_LSB+:HPTR_W] = p1b_hptr;
  assign p1b_entry[`LFE_BLK_HBITS_LSB+:PAIRS_W] = blkb_bits;
  assign p1b_entry[`LFE_BLK_HCNT_LSB+:PCNT_W] = blkb_count;
  assign p1b_entry[`LFE_BLK_FOLD_LSB+:FOLD_W] = p1b_fold;
  assign p1b_entry[`LFE_BLK_RAS_LSB+:CKPT_W] = p1b_ras_ckpt;
  assign p1b_entry[`LFE_BLK_UHIT_BIT] = 1'b0;
  assign p1b_entry[`LFE_BLK_UIDX_LSB+:UIDX_W] = {UIDX_W{1'b0}};
  assign p1b_entry[`LFE_BLK_XREC_LSB+:XRECS*XREC_W] = blkb_xrec;
  assign p1b_entry[`LFE_BLK_META_LSB+:`LFE_META_W] = blkb_meta;
  assign p1b_entry[`LFE_BLK_TRACE_BIT] = blkb_trace;
  assign p1b_entry[`LFE_BLK_TSET_LSB+:`LFE_TC_SET_W] = tc_p1b_set;
  assign p1b_entry[`LFE_BLK_TWAY_LSB+:`LFE_TC_WAY_W] = tc_p1b_way;
  assign p1b_entry[`LFE_BLK_TLEN_LSB+:`LFE_TC_LEN_W] = tc_p1b_len;
  assign p1b_entry[`LFE_BLK_TPATH_LSB+:`LFE_TC_PATH_W] = tc_p1b_path;
  assign p1b_entry[`LFE_BLK_TPARTIAL_BIT] = tc_p1b_partial;
  assign p1b_entry[`LFE_BLK_TMARK_BIT] = 1'b0;

  // WRITE PORTS
  // B goes on the first port and the P1 block behind it on the second.
  assign wr_blk = p1b_write ? p1b_entry : p1_entry;
  assign wr_fall = p1b_write ? blkb_fall : blk_fall;
  assign wr2_blk = p1_entry;
  assign wr2_fall = blk_fall;

endmodule
