// One fill lane: the stored micro-op and the transfer record of a decoded instruction.
`include "lfe_defs.vh"

module lfe_tfill_lane (
    input wire [`LFE_VA_W-2:0] pc,  // VA[63:1]
    input wire [`LFE_INSTR_W-1:0] instr,
    input wire rvc,
    input wire taken,  // predicted direction
    input wire [`LFE_VA_W-2:0] next,  // predicted next PC
    input wire [`LFE_XFER_W-1:0] kind,
    // Branch and jump offsets are even.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`LFE_IMM_W-1:0] imm,
    /* verilator lint_on UNUSEDSIGNAL */

    output reg  [`LFE_TCU_W-1:0] tcu,
    output reg  [`LFE_TXR_W-1:0] txr,   // slot left zero
    output wire [ `LFE_VA_W-2:0] fall,
    output wire                  xfer,
    output wire                  cond,
    output wire                  ends   // jalr kind, the line ends after it
);

  localparam integer PC_W = `LFE_VA_W - 1;
  localparam integer IMM_W = `LFE_IMM_W;
  localparam [PC_W-1:0] HALF_STEP = {{(PC_W - 1) {1'b0}}, 1'b1};  // 16-bit instruction
  localparam [PC_W-1:0] WORD_STEP = {{(PC_W - 2) {1'b0}}, 2'b10};  // 32-bit instruction

  `include "lfe_hist_hash.vh"

  // The target of a jalr kind is the predicted one, every other target is the static one.
  wire indirect = kind[2];  // JALR, ICALL, RET, CORET
  wire [PC_W-1:0] offset = {{(PC_W - IMM_W + 1) {imm[IMM_W-1]}}, imm[IMM_W-1:1]};
  wire [PC_W-1:0] target = indirect ? next : pc + offset;

  assign fall = pc + (rvc ? HALF_STEP : WORD_STEP);
  assign xfer = kind != `LFE_XFER_NONE;
  assign cond = kind == `LFE_XFER_COND;
  assign ends = indirect;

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
