// Formal harness for next-PC select from a repair to the FTQ write of its block.
`include "lfe_defs.vh"

module npc_redirect (
    input wire clk,
    input wire rst_n,
    input wire pair_disable,

    input wire                        rep_valid,
    input wire                        rep_none,
    input wire                        rep_snap_valid,
    input wire [       `LFE_VA_W-1:0] rep_target,
    input wire                        rep_train,
    input wire [      `LFE_BLK_W-1:0] rep_blk,
    input wire [`LFE_GHIST_PTR_W-1:0] rep_hist_ptr,
    input wire [ `LFE_BLK_HCNT_W-1:0] rep_hist_cnt,
    input wire [`LFE_BLK_HBITS_W-1:0] rep_hist_bits,
    input wire [                 1:0] rep_ras_op,
    input wire [       `LFE_VA_W-1:0] rep_ras_addr,
    input wire                        rep_tc_suppress,

    input wire ftq_wr_ready,
    input wire ftq_wr2_ready,

    input wire                  trn_valid,
    input wire [`LFE_BLK_W-1:0] trn_blk,
    input wire [ `LFE_VA_W-1:0] trn_fall,
    input wire                  trn2_valid,
    input wire [`LFE_BLK_W-1:0] trn2_blk,
    input wire [ `LFE_VA_W-1:0] trn2_fall,

    input wire                              tc_lk_ready,
    input wire                              tc_hit,
    input wire                              tc_partial,
    input wire [         `LFE_TC_WAY_W-1:0] tc_way,
    input wire [         `LFE_TC_SET_W-1:0] tc_set,
    input wire [         `LFE_TC_LEN_W-1:0] tc_len,
    input wire [        `LFE_TC_PATH_W-1:0] tc_path,
    input wire [`LFE_XRECS*`LFE_XREC_W-1:0] tc_xrec,
    input wire [  `LFE_XRECS*`LFE_VA_W-1:0] tc_xret,
    input wire [           `LFE_XFER_W-1:0] tc_exit_kind,
    input wire                              tc_exit_taken,
    input wire [             `LFE_VA_W-1:0] tc_exit_next,
    input wire [             `LFE_VA_W-1:0] tc_exit_fall,
    input wire [                       3:0] tc_exit_end,

    input wire                              tc_p1b_hit,
    input wire                              tc_p1b_partial,
    input wire [         `LFE_TC_WAY_W-1:0] tc_p1b_way,
    input wire [         `LFE_TC_SET_W-1:0] tc_p1b_set,
    input wire [         `LFE_TC_LEN_W-1:0] tc_p1b_len,
    input wire [        `LFE_TC_PATH_W-1:0] tc_p1b_path,
    input wire [`LFE_XRECS*`LFE_XREC_W-1:0] tc_p1b_xrec,
    input wire [  `LFE_XRECS*`LFE_VA_W-1:0] tc_p1b_xret,
    input wire [           `LFE_XFER_W-1:0] tc_p1b_exit_kind,
    input wire                              tc_p1b_exit_taken,
    input wire [             `LFE_VA_W-1:0] tc_p1b_exit_next,
    input wire [             `LFE_VA_W-1:0] tc_p1b_exit_fall,
    input wire [                       3:0] tc_p1b_exit_end
);

  localparam integer VA_W = `LFE_VA_W;

  wire                  ftq_wr_valid;
  wire [`LFE_BLK_W-1:0] ftq_wr_blk;
  wire                  tc_lk_valid;
  wire                  tc_lk_prio;
  wire [      VA_W-1:0] tc_lk_pc;

  lfe_npc dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .pair_disable   (pair_disable),
      .rep_valid      (rep_valid),
      .rep_none       (rep_none),
      .rep_snap_valid (rep_snap_valid),
      .rep_target     (rep_target),
      .rep_train      (rep_train),
      .rep_blk        (rep_blk),
      .rep_hist_ptr   (rep_hist_ptr),
      .rep_hist_cnt   (rep_hist_cnt),
      .rep_hist_bits  (rep_hist_bits),
      .rep_ras_op     (rep_ras_op),
      .rep_ras_addr   (rep_ras_addr),
      .rep_tc_suppress(rep_tc_suppress),
      .ftq_wr_valid   (ftq_wr_valid),
      .ftq_wr_ready   (ftq_wr_ready),
      .ftq_wr_blk     (ftq_wr_blk),
      .ftq_wr_fall    (),
      .ftq_wr2_valid  (),
      .ftq_wr2_ready  (ftq_wr2_ready),
      .ftq_wr2_blk    (),
      .ftq_wr2_fall   (),
      .trn_valid      (trn_valid),
      .trn_blk        (trn_blk),
      .trn_fall       (trn_fall),
      .trn2_valid     (trn2_valid),
      .trn2_blk       (trn2_blk),
      .trn2_fall      (trn2_fall),
      .tc_lk_valid    (tc_lk_valid),
      .tc_lk_prio     (tc_lk_prio),
      .tc_lk_pc       (tc_lk_pc),
      .tc_lk_ready    (tc_lk_ready),
      .tc_adv         (),
      .tc_pred        (),
      .tc_hit         (tc_hit),
      .tc_partial     (tc_partial),
      .tc_way         (tc_way),
      .tc_set         (tc_set),
      .tc_len         (tc_len),
      .tc_path        (tc_path),
      .tc_xrec        (tc_xrec),
      .tc_xret        (tc_xret),
      .tc_exit_kind   (tc_exit_kind),
      .tc_exit_taken  (tc_exit_taken),
      .tc_exit_next   (tc_exit_next),
      .tc_exit_fall   (tc_exit_fall),
      .tc_exit_end    (tc_exit_end),
      .tc_lkb_valid   (),
      .tc_lkb_pc      (),
      .tc_advb        (),
      .tc_p1b_pred    (),
      .tc_p1b_hit     (tc_p1b_hit),
      .tc_p1b_partial (tc_p1b_partial),
      .tc_p1b_way     (tc_p1b_way),
      .tc_p1b_set     (tc_p1b_set),
      .tc_p1b_len     (tc_p1b_len),
      .tc_p1b_path    (tc_p1b_path),
      .tc_p1b_xrec    (tc_p1b_xrec),
      .tc_p1b_xret    (tc_p1b_xret),
      .tc_p1b_exit_kind(tc_p1b_exit_kind),
      .tc_p1b_exit_taken(tc_p1b_exit_taken),
      .tc_p1b_exit_next(tc_p1b_exit_next),
      .tc_p1b_exit_fall(tc_p1b_exit_fall),
      .tc_p1b_exit_end(tc_p1b_exit_end),
      .override_event (),
      .pair_event     (),
      .p1b_override_event(),
      .lk_conflict_event()
  );

  // INPUT RULES
  // The start state is free, so the first cycle stands for any reachable state.
  always @* begin
    assume (rst_n);
  end

  // REPAIR TRACKING
  reg [1:0] age_reg;  // cycles since the repair, with no repair after it
  reg [VA_W-1:0] target_reg;

  initial age_reg = 2'd0;

  always @(posedge clk) begin
    if (rep_valid) begin
      age_reg    <= 2'd1;
      target_reg <= rep_target;
    end else if (age_reg != 2'd0) begin
      age_reg <= (age_reg == 2'd3) ? 2'd0 : age_reg + 2'd1;
    end
  end

  // PROPERTIES
  // The repair's lookup goes to every array in its own cycle.
  always @* begin
    if (rep_valid) assert (tc_lk_valid && tc_lk_prio && tc_lk_pc == rep_target);
  end

  always @* begin
    if (rep_valid) assert (dut.btb_lk_ready && dut.tage_lk_ready && dut.itt_lk_ready);
  end

  // The repaired block is offered to the FTQ two cycles after the repair.
  always @* begin
    if (age_reg == 2'd2)
      assert (ftq_wr_valid && ftq_wr_blk[`LFE_BLK_START_LSB+:VA_W] == target_reg);
  end

endmodule
