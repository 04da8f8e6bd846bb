// Assertions for the register port, the control register and the counters.
`include "lfe_defs.vh"

module lfe_regs_chk #(
    parameter UOP_COUNT_W = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                       s_reg_valid,
    input wire                       s_reg_ready,
    input wire                       s_reg_write,
    input wire [`LFE_REG_ADDR_W-1:0] s_reg_addr,
    input wire [      `LFE_XLEN-1:0] s_reg_wdata,
    input wire                       m_reg_rvalid,
    input wire [      `LFE_XLEN-1:0] m_reg_rdata,
    input wire                       tc_disable,
    input wire                       pair_disable,
    input wire [    UOP_COUNT_W-1:0] uop_count,
    input wire                       block_event,
    input wire                       block2_event,
    input wire                       redirect_event,
    input wire                       dredirect_event,
    input wire                       ic_miss_event,
    input wire                       itlb_miss_event,
    input wire                       tc_hit_event,
    input wire                       tc_hit2_event,
    input wire                       override_event,
    input wire                       ic_access_event,
    input wire                       pf_issue_event,
    input wire                       pf_useful_event,
    input wire                       itlb_lk_miss_event,
    input wire                       tc_partial_event,
    input wire                       tc_partial2_event,
    input wire                       tc_fill_event,
    input wire                       tc_drop_event,
    input wire                       tc_kill_event,
    input wire                       uopq_empty_event,
    input wire                       rename_stall_event,
    input wire                       pair_event,
    input wire                       p1b_override_event,
    input wire                       lk_conflict_event,
    input wire                       rd_conflict_event,

    // internal state
    input wire [23*64-1:0] count_value
);

  // CHECK ENABLE
  // The checks are off until rst_n has also been high at a falling edge. The edge that ends a
  // reset samples the reset cycle, and a simulator that reads rst_n after that edge finds it high.
  logic live_reg = 1'b0;
  logic live;

  always @(negedge clk) live_reg <= rst_n;

  assign live = rst_n && live_reg;

  localparam int Counters = 23;

  wire reg_accept = s_reg_valid && s_reg_ready;
  wire ctrl_write = reg_accept && s_reg_write && (s_reg_addr == `LFE_REG_CTRL);

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_reg_ready && !m_reg_rvalid);

  // REQUEST HANDSHAKE
  a_req_stable :
  assert property (@(posedge clk) disable iff (!live)
      s_reg_valid && !s_reg_ready |=> s_reg_valid
      && $stable(
      s_reg_write
  ) && $stable(
      s_reg_addr
  ) && $stable(
      s_reg_wdata
  ));

  // ONE RESPONSE PER REQUEST, ONE CYCLE LATER
  a_response :
  assert property (@(posedge clk) disable iff (!live) reg_accept |=> m_reg_rvalid);

  a_no_extra_response :
  assert property (@(posedge clk) disable iff (!live) !reg_accept |=> !m_reg_rvalid);

  a_write_data_zero :
  assert property (@(posedge clk) disable iff (!live)
      reg_accept && s_reg_write |=> m_reg_rdata == '0);

  // CONTROL REGISTER
  a_ctrl_write :
  assert property (@(posedge clk) disable iff (!live) ctrl_write |=> tc_disable == $past(
      s_reg_wdata[`LFE_CTRL_TC_DISABLE]
  ));

  a_ctrl_hold :
  assert property (@(posedge clk) disable iff (!live) !ctrl_write |=> $stable(tc_disable));

  a_pair_write :
  assert property (@(posedge clk) disable iff (!live) ctrl_write |=> pair_disable == $past(
      s_reg_wdata[`LFE_CTRL_PAIR_DISABLE]
  ));

  a_pair_hold :
  assert property (@(posedge clk) disable iff (!live) !ctrl_write |=> $stable(pair_disable));

  // EVENTS
  a_uop_count :
  assert property (@(posedge clk) disable iff (!live) uop_count <= `LFE_LANES);

  // COUNTER MODEL
  // Plain 64-bit sums of the events, in offset order from CYCLES. The value a read would
  // return must equal the events of every earlier cycle since reset.
  logic [63:0] events  [Counters];
  logic [63:0] expected[Counters];

  always_comb begin
    events[0]  = 64'd1;
    events[1]  = 64'(uop_count);
    events[2]  = 64'(block_event) + 64'(block2_event);
    events[3]  = 64'(redirect_event);
    events[4]  = 64'(dredirect_event);
    events[5]  = 64'(ic_miss_event);
    events[6]  = 64'(itlb_miss_event);
    events[7]  = 64'(tc_hit_event) + 64'(tc_hit2_event);
    events[8]  = 64'(override_event);
    events[9]  = 64'(ic_access_event);
    events[10] = 64'(pf_issue_event);
    events[11] = 64'(pf_useful_event);
    events[12] = 64'(itlb_lk_miss_event);
    events[13] = 64'(tc_partial_event) + 64'(tc_partial2_event);
    events[14] = 64'(tc_fill_event);
    events[15] = 64'(tc_drop_event);
    events[16] = 64'(tc_kill_event);
    events[17] = 64'(uopq_empty_event);
    events[18] = 64'(rename_stall_event);
    events[19] = 64'(pair_event);
    events[20] = 64'(p1b_override_event);
    events[21] = 64'(lk_conflict_event);
    events[22] = 64'(rd_conflict_event);
  end

  always_ff @(posedge clk) begin
    for (int counter = 0; counter < Counters; counter++) begin
      expected[counter] <= rst_n ? expected[counter] + events[counter] : 64'd0;
    end
  end

  for (genvar counter = 0; counter < Counters; counter++) begin : g_counter
    a_count :
    assert property (@(posedge clk) disable iff (!live)
        count_value[counter*64+:64] == expected[counter]);
  end

  a_cycles :
  assert property (@(posedge clk) disable iff (!live) rst_n |=> count_value[63:0] == $past(
      count_value[63:0]
  ) + 1);

endmodule
