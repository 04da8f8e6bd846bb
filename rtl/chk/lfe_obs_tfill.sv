// Cover points of the fill unit, taken from its ports.
`include "lfe_defs.vh"

module lfe_obs_tfill (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             tc_disable,
    input wire                             fence_clear,
    input wire [           `LFE_LANES-1:0] fl_valid,
    input wire [`LFE_LANES*`LFE_UOP_W-1:0] fl_uop,
    input wire                             fl_src_valid,
    input wire [        `LFE_IC_SET_W-1:0] fl_src_set,
    input wire [        `LFE_IC_WAY_W-1:0] fl_src_way,
    input wire                             fl_unfit,
    input wire                             be_flush,
    input wire                             kill_valid,
    input wire [        `LFE_IC_SET_W-1:0] kill_set,
    input wire [        `LFE_IC_WAY_W-1:0] kill_way,
    input wire                             wr_valid,
    input wire                             wr_ready
);

  // CHECK ENABLE
  // The checks are off until rst_n has also been high at a falling edge. The edge that ends a
  // reset samples the reset cycle, and a simulator that reads rst_n after that edge finds it high.
  logic live_reg = 1'b0;
  logic live;

  always @(negedge clk) live_reg <= rst_n;

  assign live = rst_n && live_reg;

  logic group_ends_line;
  logic fit_group;
  logic scan_ends_line_reg;
  logic line_waits_reg;

  // GROUP HOLDING A JALR KIND
  // Any jalr kind ends a trace line, so a fit group holding one completes the open line
  // when it is scanned in the next cycle.
  always_comb begin
    group_ends_line = 1'b0;
    for (int lane = 0; lane < `LFE_LANES; lane++) begin
      if (fl_valid[lane] &&
          fl_uop[lane*`LFE_UOP_W+`LFE_UOP_XFER_LSB+:`LFE_XFER_W] >= `LFE_XFER_JALR)
        group_ends_line = 1'b1;
    end
  end

  assign fit_group = |fl_valid && fl_src_valid && !fl_unfit;

  // A line is never offered in the cycle that clears it, so a line that waits in the queue
  // at a fence shows as one offered and not taken in the cycle before.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_ends_line_reg <= 1'b0;
      line_waits_reg     <= 1'b0;
    end else begin
      scan_ends_line_reg <= fit_group && group_ends_line && !tc_disable && !fence_clear;
      line_waits_reg     <= wr_valid && !wr_ready;
    end
  end

  // EVENT COUNTS FOR THE RUNS
  always @(posedge clk) begin
    if (rst_n && fence_clear && line_waits_reg) lfe_obs_pkg::fence_queued_lines++;
    if (rst_n && be_flush && scan_ends_line_reg) lfe_obs_pkg::flush_meets_scan++;
  end

  // CORNER CASES
  cov_redirect_fill_complete :
  cover property (@(posedge clk) disable iff (!live) be_flush && scan_ends_line_reg);

  // DESIGN REVIEW ROWS
  cov_kill_meets_group :
  cover property (@(posedge clk) disable iff (!live)
      kill_valid && |fl_valid && fl_src_valid && fl_src_set == kill_set && fl_src_way == kill_way);

  cov_fence_with_queued_line :
  cover property (@(posedge clk) disable iff (!live) fence_clear && line_waits_reg);

  // NO LINE OFFERED WHILE THE CHICKEN BIT HOLDS
  a_no_line_while_disabled :
  assert property (@(posedge clk) disable iff (!live) tc_disable && $past(
      rst_n && tc_disable
  ) && $past(
      rst_n && tc_disable, 2
  ) |-> !wr_valid);

endmodule
