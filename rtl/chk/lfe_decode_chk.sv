// Assertions for the eight decoders, bound into lfe_top because decode has no clock.
`include "lfe_defs.vh"

module lfe_decode_chk (
    input logic clk,
    input logic rst_n,

    input logic [           `LFE_LANES-1:0] pd_valid,
    input logic [`LFE_LANES*`LFE_PDI_W-1:0] pd_lane,
    input logic [           `LFE_LANES-1:0] uop_valid,
    input logic [`LFE_LANES*`LFE_UOP_W-1:0] uop_lane
);

  // CHECK ENABLE
  // The checks are off until rst_n has also been high at a falling edge. The edge that ends a
  // reset samples the reset cycle, and a simulator that reads rst_n after that edge finds it high.
  logic live_reg = 1'b0;
  logic live;

  always @(negedge clk) live_reg <= rst_n;

  assign live = rst_n && live_reg;

  a_valid_follows :
  assert property (@(posedge clk) disable iff (!live) uop_valid == pd_valid);

  a_packed :
  assert property (@(posedge clk) disable iff (!live) (uop_valid & (uop_valid + 1'b1)) == '0);

  for (genvar lane = 0; lane < `LFE_LANES; lane++) begin : g_lane
    logic [ `LFE_PDI_W-1:0] pdi;
    logic [ `LFE_UOP_W-1:0] uop;
    logic                   valid;
    logic [ `LFE_EXC_W-1:0] fetch_exc;
    logic [ `LFE_EXC_W-1:0] exc;
    logic [  `LFE_FU_W-1:0] fu;
    logic [`LFE_REGN_W-1:0] rd;
    logic [            3:0] reg_valid;
    logic [            3:0] reg_fp;
    logic [`LFE_XFER_W-1:0] xfer;
    logic [            1:0] instr_low;
    logic                   fetch_fault;
    logic                   decoded_zero;

    assign pdi = pd_lane[lane*`LFE_PDI_W+:`LFE_PDI_W];
    assign uop = uop_lane[lane*`LFE_UOP_W+:`LFE_UOP_W];
    assign valid = uop_valid[lane];
    assign fetch_exc = pdi[`LFE_PDI_EXC_LSB+:`LFE_EXC_W];
    assign exc = uop[`LFE_PDI_EXC_LSB+:`LFE_EXC_W];
    assign fu = uop[`LFE_UOP_FU_LSB+:`LFE_FU_W];
    assign rd = uop[`LFE_UOP_RD_LSB+:`LFE_REGN_W];
    assign reg_valid = uop[`LFE_UOP_RVALID_LSB+:4];
    assign reg_fp = uop[`LFE_UOP_RFP_LSB+:4];
    assign xfer = uop[`LFE_UOP_XFER_LSB+:`LFE_XFER_W];
    assign instr_low = pdi[`LFE_PDI_INSTR_LSB+:2];
    assign fetch_fault = fetch_exc != `LFE_EXC_NONE;
    assign decoded_zero = uop[`LFE_UOP_W-1:`LFE_UOP_RD_LSB] == '0;

    // PASS-THROUGH
    a_fields_kept :
    assert property (@(posedge clk) disable iff (!live)
      valid |-> uop[`LFE_PDI_EXC_LSB-1:0] == pdi[`LFE_PDI_EXC_LSB-1:0] &&
                uop[`LFE_PDI_EXCUP_BIT] == pdi[`LFE_PDI_EXCUP_BIT]);

    a_fault_kept :
    assert property (@(posedge clk) disable iff (!live) valid && fetch_fault |-> exc == fetch_exc);

    // EXCEPTION LANES
    a_none_iff_exc :
    assert property (@(posedge clk) disable iff (!live)
      valid |-> (fu == `LFE_FU_NONE) == (exc != `LFE_EXC_NONE));

    a_exc_zero :
    assert property (@(posedge clk) disable iff (!live)
      valid && exc != `LFE_EXC_NONE |-> decoded_zero);

    a_legal_32bit :
    assert property (@(posedge clk) disable iff (!live)
      valid && exc == `LFE_EXC_NONE |-> instr_low == 2'b11);

    // OPERANDS
    a_no_x0_write :
    assert property (@(posedge clk) disable iff (!live)
      valid && reg_valid[`LFE_REG_RD] && !reg_fp[`LFE_REG_RD] |-> rd != '0);

    a_fp_used :
    assert property (@(posedge clk) disable iff (!live) valid |-> (reg_fp & ~reg_valid) == '0);

    a_transfer_unit :
    assert property (@(posedge clk) disable iff (!live)
      valid && xfer != `LFE_XFER_NONE |-> fu == `LFE_FU_BRANCH || fu == `LFE_FU_JUMP);
  end

endmodule
