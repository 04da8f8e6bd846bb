// Assertions for the register port, the control register and the cycle counter.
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
    input wire [    UOP_COUNT_W-1:0] uop_count,

    // internal state
    input wire [`LFE_XLEN-1:0] cycles_reg
);

  wire reg_accept = s_reg_valid && s_reg_ready;
  wire ctrl_write = reg_accept && s_reg_write && (s_reg_addr == `LFE_REG_CTRL);

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_reg_ready && !m_reg_rvalid);

  // REQUEST HANDSHAKE
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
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
  assert property (@(posedge clk) disable iff (!rst_n) reg_accept |=> m_reg_rvalid);

  a_no_extra_response :
  assert property (@(posedge clk) disable iff (!rst_n) !reg_accept |=> !m_reg_rvalid);

  a_write_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_accept && s_reg_write |=> m_reg_rdata == '0);

  // CONTROL REGISTER
  a_ctrl_write :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_write |=> tc_disable == $past(
      s_reg_wdata[`LFE_CTRL_TC_DISABLE]
  ));

  a_ctrl_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !ctrl_write |=> $stable(tc_disable));

  // EVENTS
  a_uop_count :
  assert property (@(posedge clk) disable iff (!rst_n) uop_count <= `LFE_LANES);

  a_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> cycles_reg == $past(
      cycles_reg
  ) + 1);

endmodule
