// Formal harness for predecode's first group after a flush.
`include "lfe_defs.vh"

module predecode_first (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       be_flush,
    input wire                       rep_valid,
    input wire                       fb_valid,
    input wire [ `LFE_FTQ_IDX_W-1:0] fb_ftq_idx,
    input wire [      `LFE_VA_W-1:0] fb_start_pc,
    input wire [    `LFE_HOFF_W-1:0] fb_end_hoff,
    input wire                       fb_taken,
    input wire [    `LFE_XFER_W-1:0] fb_kind,
    input wire [      `LFE_VA_W-1:0] fb_next_pc,
    input wire [      `LFE_VA_W-1:0] fb_win_va,
    input wire                       fb_cont,
    input wire                       fb_last,
    input wire [     `LFE_EXC_W-1:0] fb_exc,
    input wire [ `LFE_IC_HALF_W-1:0] fb_data,
    input wire                       fb_src_valid,
    input wire [  `LFE_IC_SET_W-1:0] fb_src_set,
    input wire [  `LFE_IC_WAY_W-1:0] fb_src_way,
    input wire                       fb_unfit,
    input wire                       kill_valid,
    input wire [  `LFE_IC_SET_W-1:0] kill_set,
    input wire [  `LFE_IC_WAY_W-1:0] kill_way,
    input wire                       tc_clear,
    input wire [`LFE_UOPQ_CNT_W-1:0] uopq_free
);

  localparam integer LANES = `LFE_LANES;

  wire [LANES-1:0] pd_valid;

  lfe_predecode dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .be_flush         (be_flush),
      .rep_valid        (rep_valid),
      .fb_valid         (fb_valid),
      .fb_ftq_idx       (fb_ftq_idx),
      .fb_start_pc      (fb_start_pc),
      .fb_end_hoff      (fb_end_hoff),
      .fb_taken         (fb_taken),
      .fb_kind          (fb_kind),
      .fb_next_pc       (fb_next_pc),
      .fb_win_va        (fb_win_va),
      .fb_cont          (fb_cont),
      .fb_last          (fb_last),
      .fb_exc           (fb_exc),
      .fb_data          (fb_data),
      .fb_src_valid     (fb_src_valid),
      .fb_src_set       (fb_src_set),
      .fb_src_way       (fb_src_way),
      .fb_unfit         (fb_unfit),
      .kill_valid       (kill_valid),
      .kill_set         (kill_set),
      .kill_way         (kill_way),
      .tc_clear         (tc_clear),
      .uopq_free        (uopq_free),
      .fb_pop           (),
      .pd_valid         (pd_valid),
      .pd_lane          (),
      .pd_src_valid     (),
      .pd_src_set       (),
      .pd_src_way       (),
      .pd_unfit         (),
      .dec_rdr_valid    (),
      .dec_rdr_idx      (),
      .dec_rdr_slot     (),
      .dec_rdr_at       (),
      .dec_rdr_pc       (),
      .dec_rdr_target   (),
      .dec_rdr_end_hoff (),
      .dec_rdr_taken    (),
      .dec_rdr_kind     ()
  );

  // INPUT RULES
  reg started_reg;
  initial started_reg = 1'b0;

  always @* begin
    if (!started_reg) assume (!rst_n);
  end

  // FIRST BUNDLE
  // From a flush or reset until a bundle is taken, predecode holds nothing. The first bundle
  // meets the bound's preconditions: it is not the second half of a straddler, its first
  // instruction ends inside the window and inside the block, and the micro-op queue is empty, as
  // it is after the flush.
  reg fresh_reg;
  reg first_reg;  // the first bundle was offered in the last cycle

  wire [3:0] start_half = fb_start_pc[`LFE_WIN_OFF_W-1:1];
  wire [1:0] start_bits = fb_data[start_half*16+:2];
  wire [`LFE_HOFF_W-1:0] first_end = {1'b0, start_half} + ((start_bits == 2'b11) ? 5'd2 : 5'd1);
  wire ready_bundle = fb_valid && !fb_cont && first_end <= fb_end_hoff &&
      first_end <= `LFE_HOFF_WIN_END && uopq_free == `LFE_UOPQ_DEPTH && !be_flush && !rep_valid;

  always @(posedge clk) begin
    if (!rst_n || be_flush) fresh_reg <= 1'b1;
    else if (fb_valid) fresh_reg <= 1'b0;
    first_reg   <= rst_n && fresh_reg && ready_bundle;
    started_reg <= 1'b1;
  end

  // PROPERTY
  // The group of the first bundle is registered for F3 in the next cycle.
  always @* begin
    if (rst_n && started_reg && first_reg) assert (pd_valid[0]);
  end

  // INVARIANT
  // Nothing is half done or dropped while no bundle has come since the flush.
  always @* begin
    if (rst_n && started_reg && fresh_reg)
      assert (!dut.phase_reg && !dut.drop_reg && !dut.carry_valid_reg);
  end

endmodule
