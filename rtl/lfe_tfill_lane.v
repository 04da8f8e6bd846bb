// One fill lane: the stored micro-op and the transfer record of a decoded instruction.
`include "lfe_defs.vh"

module lfe_tfill_lane (
    input wire [`LFE_VA_W-2:0] pc,  // VA[63:1]
    input wire [`LFE_INSTR_W-1:0] instr,
    input wire rvc,
    input wire taken,  // predicted direction
    input wire [`LFE_XFER_W-1:0] kind,
    input wire [`LFE_VA_W-2:0] target,  // static target, or the predicted one of a jalr kind
    input wire [`LFE_VA_W-2:0] fall,

    output reg  [`LFE_TCU_W-1:0] tcu,
    output reg  [`LFE_TXR_W-1:0] txr,   // slot left zero
    output wire                  xfer,
    output wire                  cond
);

  localparam integer PC_W = `LFE_VA_W - 1;

  `include "lfe_hist_hash.vh"

  assign xfer = kind != `LFE_XFER_NONE;
  assign cond = kind == `LFE_XFER_COND;

  always @* begin
    tcu = {`LFE_TCU_W{1'b0}};
    tcu[`LFE_TCU_PC_LSB+:PC_W] = pc;
    tcu[`LFE_TCU_INSTR_LSB+:`LFE_INSTR_W] = instr;
    tcu[`LFE_TCU_RVC_BIT] = rvc;

    // Unconditional kinds are stored taken.
    txr = {`LFE_TXR_W{1'b0}};
    txr[`LFE_TXR_VALID_BIT] = 1'b1;
    txr[`LFE_TXR_KIND_LSB+:`LFE_XFER_W] = kind;
    txr[`LFE_TXR_TAKEN_BIT] = !cond || taken;
    txr[`LFE_TXR_HBITS_LSB+:`LFE_GHIST_BITS] = hist_hash(fall[3:0], target[3:0]);
    txr[`LFE_TXR_END_LSB+:4] = fall[3:0];
    txr[`LFE_TXR_TARGET_LSB+:PC_W] = target;
    txr[`LFE_TXR_FALL_LSB+:PC_W] = fall;
  end

endmodule
