// Cover points and clear checks of the trace cache, taken from its ports.
`include "lfe_defs.vh"

module lfe_obs_tcache (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     tc_disable,
    input wire                     fence_clear,
    input wire                     lk_valid,
    input wire                     lk_prio,
    input wire                     rd_valid,
    input wire [`LFE_TC_SET_W-1:0] rd_set,
    input wire [`LFE_TC_WAY_W-1:0] rd_way,
    input wire                     rd_ok,
    input wire                     wr_valid,
    input wire                     wr_ready,
    input wire [`LFE_TC_LINES-1:0] chg_vec,
    input wire                     fill_event
);

  // CHECK ENABLE
  // The checks are off until rst_n has also been high at a falling edge. The edge that ends a
  // reset samples the reset cycle, and a simulator that reads rst_n after that edge finds it high.
  logic live_reg = 1'b0;
  logic live;

  always @(negedge clk) live_reg <= rst_n;

  assign live = rst_n && live_reg;

  logic                      clean_reg;  // no line taken since the last clear
  logic [ `LFE_TC_LINES-1:0] written_reg;  // tag written since the last clear
  logic                      read_reg;
  logic [`LFE_TC_LINE_W-1:0] read_line_reg;
  logic                      clearing;

  assign clearing = fence_clear || tc_disable;

  // LINES TAKEN AND TAGS WRITTEN SINCE THE LAST CLEAR
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clean_reg     <= 1'b1;
      written_reg   <= '0;
      read_reg      <= 1'b0;
      read_line_reg <= '0;
    end else begin
      if (clearing) clean_reg <= 1'b1;
      else if (wr_valid && wr_ready) clean_reg <= 1'b0;
      if (clearing) written_reg <= '0;
      else written_reg <= written_reg | chg_vec;
      read_reg      <= rd_valid;
      read_line_reg <= {rd_set, rd_way};
    end
  end

  // CLEAR CHECKS
  // A line queued or being written when fence.i, sfence.vma or TC_DISABLE clears the trace
  // cache never becomes valid, and no line read after a clear was left from before it.
  a_no_fill_from_before_clear :
  assert property (@(posedge clk) disable iff (!live) fill_event |-> !clean_reg);

  a_no_fill_while_disabled :
  assert property (@(posedge clk) disable iff (!live) tc_disable && $past(
      rst_n && tc_disable
  ) |-> !fill_event);

  a_no_read_while_disabled :
  assert property (@(posedge clk) disable iff (!live) rd_valid && tc_disable |=> !rd_ok);

  a_read_written_since_clear :
  assert property (@(posedge clk) disable iff (!live)
      read_reg && rd_ok |-> written_reg[read_line_reg]);

  // DESIGN REVIEW ROWS
  cov_prio_lookup_during_write :
  cover property (@(posedge clk) disable iff (!live)
      lk_valid && lk_prio && !wr_ready && !tc_disable);

endmodule
