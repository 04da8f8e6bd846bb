// RV64C expansion to the equivalent 32-bit encoding.
`include "lfe_defs.vh"

module lfe_rvc_expand (
    input  wire [`LFE_INSTR_W/2-1:0] instr,
    output reg  [  `LFE_INSTR_W-1:0] expanded
);

  localparam integer HALF_W = `LFE_INSTR_W / 2;

  // MAJOR OPCODES
  localparam [6:0] OPC_LOAD = 7'b0000011;
  localparam [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam [6:0] OPC_OP_IMM = 7'b0010011;
  localparam [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam [6:0] OPC_STORE = 7'b0100011;
  localparam [6:0] OPC_STORE_FP = 7'b0100111;
  localparam [6:0] OPC_OP = 7'b0110011;
  localparam [6:0] OPC_LUI = 7'b0110111;
  localparam [6:0] OPC_OP_32 = 7'b0111011;
  localparam [6:0] OPC_BRANCH = 7'b1100011;
  localparam [6:0] OPC_JALR = 7'b1100111;
  localparam [6:0] OPC_JAL = 7'b1101111;

  localparam [31:0] EBREAK = 32'h0010_0073;

  localparam [4:0] X0 = 5'd0;
  localparam [4:0] X1 = 5'd1;
  localparam [4:0] SP = 5'd2;

  // ENCODERS
  function [31:0] enc_i;
    input [11:0] imm;
    input [4:0] rs1;
    input [2:0] funct3;
    input [4:0] rd;
    input [6:0] opcode;
    begin
      enc_i = {imm, rs1, funct3, rd, opcode};
    end
  endfunction

  function [31:0] enc_s;
    input [11:0] imm;
    input [4:0] rs2;
    input [4:0] rs1;
    input [2:0] funct3;
    input [6:0] opcode;
    begin
      enc_s = {imm[11:5], rs2, rs1, funct3, imm[4:0], opcode};
    end
  endfunction

  function [31:0] enc_r;
    input [6:0] funct7;
    input [4:0] rs2;
    input [4:0] rs1;
    input [2:0] funct3;
    input [4:0] rd;
    input [6:0] opcode;
    begin
      enc_r = {funct7, rs2, rs1, funct3, rd, opcode};
    end
  endfunction

  function [31:0] enc_b;
    input [12:1] imm;
    input [4:0] rs1;
    input [2:0] funct3;
    begin
      enc_b = {imm[12], imm[10:5], X0, rs1, funct3, imm[4:1], imm[11], OPC_BRANCH};
    end
  endfunction

  function [31:0] enc_j;
    input [20:1] imm;
    input [4:0] rd;
    begin
      enc_j = {imm[20], imm[10:1], imm[11], imm[19:12], rd, OPC_JAL};
    end
  endfunction

  // FIELDS
  wire [1:0] quadrant = instr[1:0];
  wire [2:0] funct3 = instr[15:13];
  wire [4:0] rd = instr[11:7];  // also rs1
  wire [4:0] rs2 = instr[6:2];
  wire [4:0] rd_p = {2'b01, instr[4:2]};  // also rs2'
  wire [4:0] rs1_p = {2'b01, instr[9:7]};  // also rd'
  wire [5:0] shamt = {instr[12], instr[6:2]};

  // IMMEDIATES
  wire [11:0] imm_addi4spn = {2'b00, instr[10:7], instr[12:11], instr[5], instr[6], 2'b00};
  wire [11:0] imm_word = {5'b00000, instr[5], instr[12:10], instr[6], 2'b00};
  wire [11:0] imm_double = {4'b0000, instr[6:5], instr[12:10], 3'b000};
  wire [11:0] imm_six = {{6{instr[12]}}, instr[12], instr[6:2]};
  wire [11:0] imm_addi16sp = {{3{instr[12]}}, instr[4:3], instr[5], instr[2], instr[6], 4'b0000};
  wire [19:0] imm_lui = {{14{instr[12]}}, instr[12], instr[6:2]};
  wire [20:1] imm_jump = {
    {10{instr[12]}}, instr[8], instr[10:9], instr[6], instr[7], instr[2], instr[11], instr[5:3]
  };
  wire [12:1] imm_branch = {{5{instr[12]}}, instr[6:5], instr[2], instr[11:10], instr[4:3]};
  wire [11:0] imm_lwsp = {4'b0000, instr[3:2], instr[12], instr[6:4], 2'b00};
  wire [11:0] imm_ldsp = {3'b000, instr[4:2], instr[12], instr[6:5], 3'b000};
  wire [11:0] imm_swsp = {4'b0000, instr[8:7], instr[12:9], 2'b00};
  wire [11:0] imm_sdsp = {3'b000, instr[9:7], instr[12:10], 3'b000};

  // Shifts with shamt[5] set are legal on RV64, and shamt 0 is a HINT.
  wire [11:0] imm_srli = {6'b000000, shamt};
  wire [11:0] imm_srai = {6'b010000, shamt};

  // EXPANSION
  // A reserved encoding keeps its raw bits zero-extended. Bits 1:0 are then not 2'b11, which no
  // 32-bit decoder accepts, so the decoder tags it illegal without a separate flag.
  reg illegal;

  always @* begin
    expanded = {{(`LFE_INSTR_W - HALF_W) {1'b0}}, instr};
    illegal  = 1'b0;
    case (quadrant)
      2'b00: begin
        case (funct3)
          3'b000: begin
            expanded = enc_i(imm_addi4spn, SP, 3'b000, rd_p, OPC_OP_IMM);
            illegal  = imm_addi4spn == 12'd0;
          end
          3'b001:  expanded = enc_i(imm_double, rs1_p, 3'b011, rd_p, OPC_LOAD_FP);
          3'b010:  expanded = enc_i(imm_word, rs1_p, 3'b010, rd_p, OPC_LOAD);
          3'b011:  expanded = enc_i(imm_double, rs1_p, 3'b011, rd_p, OPC_LOAD);
          3'b101:  expanded = enc_s(imm_double, rd_p, rs1_p, 3'b011, OPC_STORE_FP);
          3'b110:  expanded = enc_s(imm_word, rd_p, rs1_p, 3'b010, OPC_STORE);
          3'b111:  expanded = enc_s(imm_double, rd_p, rs1_p, 3'b011, OPC_STORE);
          default: illegal = 1'b1;
        endcase
      end

      2'b01: begin
        case (funct3)
          3'b000:  expanded = enc_i(imm_six, rd, 3'b000, rd, OPC_OP_IMM);
          3'b001: begin
            expanded = enc_i(imm_six, rd, 3'b000, rd, OPC_OP_IMM_32);
            illegal  = rd == X0;
          end
          3'b010:  expanded = enc_i(imm_six, X0, 3'b000, rd, OPC_OP_IMM);
          3'b011: begin
            if (rd == SP) begin
              expanded = enc_i(imm_addi16sp, SP, 3'b000, SP, OPC_OP_IMM);
              illegal  = imm_addi16sp == 12'd0;
            end else begin
              expanded = {imm_lui, rd, OPC_LUI};
              illegal  = imm_lui == 20'd0;
            end
          end
          3'b100: begin
            case (instr[11:10])
              2'b00: expanded = enc_i(imm_srli, rs1_p, 3'b101, rs1_p, OPC_OP_IMM);
              2'b01: expanded = enc_i(imm_srai, rs1_p, 3'b101, rs1_p, OPC_OP_IMM);
              2'b10: expanded = enc_i(imm_six, rs1_p, 3'b111, rs1_p, OPC_OP_IMM);
              default: begin
                case ({
                  instr[12], instr[6:5]
                })
                  3'b000:  expanded = enc_r(7'b0100000, rd_p, rs1_p, 3'b000, rs1_p, OPC_OP);
                  3'b001:  expanded = enc_r(7'b0000000, rd_p, rs1_p, 3'b100, rs1_p, OPC_OP);
                  3'b010:  expanded = enc_r(7'b0000000, rd_p, rs1_p, 3'b110, rs1_p, OPC_OP);
                  3'b011:  expanded = enc_r(7'b0000000, rd_p, rs1_p, 3'b111, rs1_p, OPC_OP);
                  3'b100:  expanded = enc_r(7'b0100000, rd_p, rs1_p, 3'b000, rs1_p, OPC_OP_32);
                  3'b101:  expanded = enc_r(7'b0000000, rd_p, rs1_p, 3'b000, rs1_p, OPC_OP_32);
                  default: illegal = 1'b1;
                endcase
              end
            endcase
          end
          3'b101:  expanded = enc_j(imm_jump, X0);
          3'b110:  expanded = enc_b(imm_branch, rs1_p, 3'b000);
          default: expanded = enc_b(imm_branch, rs1_p, 3'b001);
        endcase
      end

      2'b10: begin
        case (funct3)
          3'b000:  expanded = enc_i({6'b000000, shamt}, rd, 3'b001, rd, OPC_OP_IMM);
          3'b001:  expanded = enc_i(imm_ldsp, SP, 3'b011, rd, OPC_LOAD_FP);
          3'b010: begin
            expanded = enc_i(imm_lwsp, SP, 3'b010, rd, OPC_LOAD);
            illegal  = rd == X0;
          end
          3'b011: begin
            expanded = enc_i(imm_ldsp, SP, 3'b011, rd, OPC_LOAD);
            illegal  = rd == X0;
          end
          3'b100: begin
            if (!instr[12]) begin
              if (rs2 == X0) begin
                expanded = enc_i(12'd0, rd, 3'b000, X0, OPC_JALR);
                illegal  = rd == X0;
              end else begin
                expanded = enc_r(7'b0000000, rs2, X0, 3'b000, rd, OPC_OP);
              end
            end else begin
              if (rs2 != X0) expanded = enc_r(7'b0000000, rs2, rd, 3'b000, rd, OPC_OP);
              else if (rd == X0) expanded = EBREAK;
              else expanded = enc_i(12'd0, rd, 3'b000, X1, OPC_JALR);
            end
          end
          3'b101:  expanded = enc_s(imm_sdsp, rs2, SP, 3'b011, OPC_STORE_FP);
          3'b110:  expanded = enc_s(imm_swsp, rs2, SP, 3'b010, OPC_STORE);
          default: expanded = enc_s(imm_sdsp, rs2, SP, 3'b011, OPC_STORE);
        endcase
      end

      // 32-bit encodings are not expanded.
      default: illegal = 1'b1;
    endcase

    if (illegal) expanded = {{(`LFE_INSTR_W - HALF_W) {1'b0}}, instr};
  end

endmodule
