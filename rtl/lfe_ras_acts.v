// Return-stack actions of a block in its FTQ form.
`include "lfe_defs.vh"

module lfe_ras_acts (
    input wire                              trace,
    input wire [         `LFE_TC_LEN_W-1:0] len,       // trace block: micro-ops delivered
    input wire [           `LFE_HOFF_W-1:0] end_hoff,  // window block: end in halfwords
    input wire [           `LFE_XFER_W-1:0] kind,
    input wire                              taken,
    /* verilator lint_off UNUSEDSIGNAL */
    // the history bits of the records are not needed
    input wire [`LFE_XRECS*`LFE_XREC_W-1:0] xrec,
    /* verilator lint_on UNUSEDSIGNAL */

    output reg [     `LFE_XRECS-1:0] push_rec,      // embedded calls
    output reg [`LFE_RAS_PCNT_W-1:0] pcnt,
    output reg [  `LFE_RAS_OP_W-1:0] exit_op,
    output reg                       exit_from_rec  // the exit's action comes from a record
);

  localparam integer XRECS = `LFE_XRECS;
  localparam integer XREC_W = `LFE_XREC_W;
  localparam integer XPOS_W = `LFE_XREC_POS_W;
  localparam integer XFER_W = `LFE_XFER_W;
  localparam integer TLEN_W = `LFE_TC_LEN_W;

  function [`LFE_RAS_OP_W-1:0] kind_op;
    input [XFER_W-1:0] xfer;
    begin
      case (xfer)
        `LFE_XFER_CALL, `LFE_XFER_ICALL: kind_op = `LFE_RAS_PUSH;
        `LFE_XFER_RET: kind_op = `LFE_RAS_POP;
        `LFE_XFER_CORET: kind_op = `LFE_RAS_POP_PUSH;
        default: kind_op = `LFE_RAS_NONE;
      endcase
    end
  endfunction

  // RECORDS
  // The last micro-op of a trace block sits at slot len - 1, and the exit of a window block
  // ends at the block end.
  wire [XPOS_W:0] trace_len = {{(XPOS_W + 1 - TLEN_W) {1'b0}}, len};
  wire [XPOS_W:0] window_end = {1'b0, end_hoff};

  reg [XPOS_W:0] pos;
  reg [XPOS_W:0] pos_next;  // slot after the record
  reg [XFER_W-1:0] rec_kind;
  reg [XFER_W-1:0] last_kind;
  reg last_valid;
  integer r;

  always @* begin
    push_rec   = {XRECS{1'b0}};
    pcnt       = {`LFE_RAS_PCNT_W{1'b0}};
    last_kind  = `LFE_XFER_NONE;
    last_valid = 1'b0;
    for (r = 0; r < XRECS; r = r + 1) begin
      pos      = {1'b0, xrec[r*XREC_W+`LFE_XREC_POS_LSB+:XPOS_W]};
      pos_next = pos + 1'b1;
      rec_kind = xrec[r*XREC_W+`LFE_XREC_KIND_LSB+:XFER_W];
      if (xrec[r*XREC_W+`LFE_XREC_VALID_BIT]) begin
        if (trace ? (pos_next == trace_len) : (pos == window_end)) begin
          last_valid = 1'b1;
          last_kind  = rec_kind;
        end else if (trace && (rec_kind == `LFE_XFER_CALL) && (pos_next < trace_len)) begin
          push_rec[r] = 1'b1;
          pcnt = pcnt + 1'b1;
        end
      end
    end
  end

  // EXIT ACTION
  // A repair rewrites an At just behind an embedded call as an exit of kind NONE, so the record
  // at the last micro-op then gives the action.
  always @* begin
    exit_from_rec = 1'b0;
    if (kind != `LFE_XFER_NONE) begin
      exit_op = taken ? kind_op(kind) : `LFE_RAS_NONE;
    end else if (last_valid) begin
      exit_op = kind_op(last_kind);
      exit_from_rec = 1'b1;
    end else begin
      exit_op = `LFE_RAS_NONE;
    end
  end

endmodule
