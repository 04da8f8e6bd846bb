// One RV64GC decoder: functional unit, operands, immediate and transfer kind of a lane.
`include "lfe_defs.vh"

module lfe_decode_lane (
    input  wire [`LFE_PDI_W-1:0] pdi,
    output wire [`LFE_UOP_W-1:0] uop
);

  // MAJOR OPCODES
  localparam [6:0] OPC_LOAD = 7'b0000011;
  localparam [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam [6:0] OPC_OP_IMM = 7'b0010011;
  localparam [6:0] OPC_AUIPC = 7'b0010111;
  localparam [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam [6:0] OPC_STORE = 7'b0100011;
  localparam [6:0] OPC_STORE_FP = 7'b0100111;
  localparam [6:0] OPC_AMO = 7'b0101111;
  localparam [6:0] OPC_OP = 7'b0110011;
  localparam [6:0] OPC_LUI = 7'b0110111;
  localparam [6:0] OPC_OP_32 = 7'b0111011;
  localparam [6:0] OPC_MADD = 7'b1000011;
  localparam [6:0] OPC_MSUB = 7'b1000111;
  localparam [6:0] OPC_NMSUB = 7'b1001011;
  localparam [6:0] OPC_NMADD = 7'b1001111;
  localparam [6:0] OPC_OP_FP = 7'b1010011;
  localparam [6:0] OPC_BRANCH = 7'b1100011;
  localparam [6:0] OPC_JALR = 7'b1100111;
  localparam [6:0] OPC_JAL = 7'b1101111;
  localparam [6:0] OPC_SYSTEM = 7'b1110011;

  // SYSTEM ENCODINGS
  localparam [31:0] ECALL = 32'h0000_0073;
  localparam [31:0] EBREAK = 32'h0010_0073;
  localparam [31:0] SRET = 32'h1020_0073;
  localparam [31:0] MRET = 32'h3020_0073;
  localparam [31:0] WFI = 32'h1050_0073;
  localparam [6:0] FUNCT7_SFENCE_VMA = 7'b0001001;

  // OP-FP FUNCT7 WITHOUT THE FORMAT BIT
  localparam [5:0] FP_ADD = 6'b000000;
  localparam [5:0] FP_SUB = 6'b000010;
  localparam [5:0] FP_MUL = 6'b000100;
  localparam [5:0] FP_DIV = 6'b000110;
  localparam [5:0] FP_SQRT = 6'b010110;
  localparam [5:0] FP_SGNJ = 6'b001000;
  localparam [5:0] FP_MINMAX = 6'b001010;
  localparam [5:0] FP_CVT_FP = 6'b010000;
  localparam [5:0] FP_CMP = 6'b101000;
  localparam [5:0] FP_MV_X = 6'b111000;
  localparam [5:0] FP_CVT_X = 6'b110000;
  localparam [5:0] FP_MV_F = 6'b111100;
  localparam [5:0] FP_CVT_F = 6'b110100;

  localparam [4:0] X0 = 5'd0;
  localparam [4:0] X1 = 5'd1;
  localparam [4:0] X5 = 5'd5;

  // LANE FIELDS
  wire [`LFE_INSTR_W-1:0] instr = pdi[`LFE_PDI_INSTR_LSB+:`LFE_INSTR_W];
  wire [`LFE_EXC_W-1:0] fetch_exc = pdi[`LFE_PDI_EXC_LSB+:`LFE_EXC_W];

  wire [6:0] opcode = instr[6:0];
  wire [2:0] funct3 = instr[14:12];
  wire [6:0] funct7 = instr[31:25];
  wire [4:0] funct5 = instr[31:27];
  wire fmt_wide = instr[26];  // half or quad precision
  wire [`LFE_REGN_W-1:0] rd = instr[11:7];
  wire [`LFE_REGN_W-1:0] rs1 = instr[19:15];
  wire [`LFE_REGN_W-1:0] rs2 = instr[24:20];
  wire [`LFE_REGN_W-1:0] rs3 = instr[31:27];

  wire rd_link = (rd == X1) || (rd == X5);
  wire rs1_link = (rs1 == X1) || (rs1 == X5);

  // IMMEDIATES
  wire [`LFE_IMM_W-1:0] imm_i = {{20{instr[31]}}, instr[31:20]};
  wire [`LFE_IMM_W-1:0] imm_s = {{20{instr[31]}}, instr[31:25], instr[11:7]};
  wire [`LFE_IMM_W-1:0] imm_b = {
    {19{instr[31]}}, instr[31], instr[7], instr[30:25], instr[11:8], 1'b0
  };
  wire [`LFE_IMM_W-1:0] imm_u = {instr[31:12], 12'd0};
  wire [`LFE_IMM_W-1:0] imm_j = {
    {11{instr[31]}}, instr[31], instr[19:12], instr[20], instr[30:21], 1'b0
  };
  wire [`LFE_IMM_W-1:0] imm_csr = {15'd0, instr[19:15], instr[31:20]};

  // DECODE TABLE
  reg legal;
  reg [`LFE_FU_W-1:0] fu;
  reg [`LFE_IMM_W-1:0] imm;
  reg [`LFE_XFER_W-1:0] xfer;
  reg rd_write;
  reg rd_fp;
  reg rs1_read;
  reg rs1_fp;
  reg rs2_read;
  reg rs2_fp;
  reg rs3_read;

  always @* begin
    legal    = 1'b0;
    fu       = `LFE_FU_NONE;
    imm      = {`LFE_IMM_W{1'b0}};
    xfer     = `LFE_XFER_NONE;
    rd_write = 1'b0;
    rd_fp    = 1'b0;
    rs1_read = 1'b0;
    rs1_fp   = 1'b0;
    rs2_read = 1'b0;
    rs2_fp   = 1'b0;
    rs3_read = 1'b0;

    case (opcode)
      OPC_LUI, OPC_AUIPC: begin
        legal    = 1'b1;
        fu       = `LFE_FU_ALU;
        rd_write = 1'b1;
        imm      = imm_u;
      end

      OPC_JAL: begin
        legal    = 1'b1;
        fu       = `LFE_FU_JUMP;
        rd_write = 1'b1;
        imm      = imm_j;
        xfer     = rd_link ? `LFE_XFER_CALL : `LFE_XFER_JAL;
      end

      OPC_JALR: begin
        legal    = funct3 == 3'b000;
        fu       = `LFE_FU_JUMP;
        rd_write = 1'b1;
        rs1_read = 1'b1;
        imm      = imm_i;
        if (rd_link && rs1_link) xfer = (rd == rs1) ? `LFE_XFER_ICALL : `LFE_XFER_CORET;
        else if (rd_link) xfer = `LFE_XFER_ICALL;
        else if (rs1_link) xfer = `LFE_XFER_RET;
        else xfer = `LFE_XFER_JALR;
      end

      OPC_BRANCH: begin
        legal    = funct3[2:1] != 2'b01;
        fu       = `LFE_FU_BRANCH;
        rs1_read = 1'b1;
        rs2_read = 1'b1;
        imm      = imm_b;
        xfer     = `LFE_XFER_COND;
      end

      OPC_LOAD: begin
        legal    = funct3 != 3'b111;
        fu       = `LFE_FU_LOAD;
        rd_write = 1'b1;
        rs1_read = 1'b1;
        imm      = imm_i;
      end

      OPC_STORE: begin
        legal    = !funct3[2];
        fu       = `LFE_FU_STORE;
        rs1_read = 1'b1;
        rs2_read = 1'b1;
        imm      = imm_s;
      end

      OPC_OP_IMM: begin
        case (funct3)
          3'b001:  legal = funct7[6:1] == 6'b000000;
          3'b101:  legal = (funct7[6:1] == 6'b000000) || (funct7[6:1] == 6'b010000);
          default: legal = 1'b1;
        endcase
        fu       = `LFE_FU_ALU;
        rd_write = 1'b1;
        rs1_read = 1'b1;
        imm      = imm_i;
      end

      OPC_OP_IMM_32: begin
        case (funct3)
          3'b000:  legal = 1'b1;
          3'b001:  legal = funct7 == 7'b0000000;
          3'b101:  legal = (funct7 == 7'b0000000) || (funct7 == 7'b0100000);
          default: legal = 1'b0;
        endcase
        fu       = `LFE_FU_ALU;
        rd_write = 1'b1;
        rs1_read = 1'b1;
        imm      = imm_i;
      end

      OPC_OP: begin
        case (funct7)
          7'b0000000: legal = 1'b1;
          7'b0100000: legal = (funct3 == 3'b000) || (funct3 == 3'b101);
          7'b0000001: legal = 1'b1;
          default:    legal = 1'b0;
        endcase
        if (funct7 == 7'b0000001) fu = funct3[2] ? `LFE_FU_DIV : `LFE_FU_MUL;
        else fu = `LFE_FU_ALU;
        rd_write = 1'b1;
        rs1_read = 1'b1;
        rs2_read = 1'b1;
      end

      OPC_OP_32: begin
        case (funct7)
          7'b0000000: legal = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b101);
          7'b0100000: legal = (funct3 == 3'b000) || (funct3 == 3'b101);
          7'b0000001: legal = (funct3 == 3'b000) || funct3[2];
          default:    legal = 1'b0;
        endcase
        if (funct7 == 7'b0000001) fu = funct3[2] ? `LFE_FU_DIV : `LFE_FU_MUL;
        else fu = `LFE_FU_ALU;
        rd_write = 1'b1;
        rs1_read = 1'b1;
        rs2_read = 1'b1;
      end

      OPC_MISC_MEM: begin
        legal = funct3[2:1] == 2'b00;
        fu    = `LFE_FU_FENCE;
        imm   = imm_i;
      end

      OPC_AMO: begin
        case (funct5)
          5'b00010: legal = rs2 == X0;
          5'b00011, 5'b00001, 5'b00000, 5'b00100, 5'b01100, 5'b01000, 5'b10000, 5'b10100, 5'b11000,
              5'b11100:
          legal = 1'b1;
          default: legal = 1'b0;
        endcase
        if (funct3[2:1] != 2'b01) legal = 1'b0;
        fu       = `LFE_FU_AMO;
        rd_write = 1'b1;
        rs1_read = 1'b1;
        rs2_read = funct5 != 5'b00010;
      end

      OPC_SYSTEM: begin
        case (funct3)
          3'b000: begin
            fu = `LFE_FU_SYSTEM;
            if (funct7 == FUNCT7_SFENCE_VMA) begin
              legal    = rd == X0;
              rs1_read = 1'b1;
              rs2_read = 1'b1;
            end else begin
              legal = (instr == ECALL) || (instr == EBREAK) || (instr == SRET) || (instr == MRET) ||
                  (instr == WFI);
            end
          end
          3'b100: legal = 1'b0;
          default: begin
            legal    = 1'b1;
            fu       = `LFE_FU_CSR;
            rd_write = 1'b1;
            rs1_read = !funct3[2];
            imm      = imm_csr;
          end
        endcase
      end

      OPC_LOAD_FP: begin
        legal    = funct3[2:1] == 2'b01;
        fu       = `LFE_FU_FLOAD;
        rd_write = 1'b1;
        rd_fp    = 1'b1;
        rs1_read = 1'b1;
        imm      = imm_i;
      end

      OPC_STORE_FP: begin
        legal    = funct3[2:1] == 2'b01;
        fu       = `LFE_FU_FSTORE;
        rs1_read = 1'b1;
        rs2_read = 1'b1;
        rs2_fp   = 1'b1;
        imm      = imm_s;
      end

      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: begin
        legal    = !fmt_wide;
        fu       = `LFE_FU_FPU;
        rd_write = 1'b1;
        rd_fp    = 1'b1;
        rs1_read = 1'b1;
        rs1_fp   = 1'b1;
        rs2_read = 1'b1;
        rs2_fp   = 1'b1;
        rs3_read = 1'b1;
      end

      OPC_OP_FP: begin
        fu       = `LFE_FU_FPU;
        rd_write = 1'b1;
        rs1_read = 1'b1;
        case (funct7[6:1])
          FP_ADD, FP_SUB, FP_MUL: begin
            legal    = 1'b1;
            rd_fp    = 1'b1;
            rs1_fp   = 1'b1;
            rs2_read = 1'b1;
            rs2_fp   = 1'b1;
          end
          FP_DIV: begin
            legal    = 1'b1;
            fu       = `LFE_FU_FDIV;
            rd_fp    = 1'b1;
            rs1_fp   = 1'b1;
            rs2_read = 1'b1;
            rs2_fp   = 1'b1;
          end
          FP_SQRT: begin
            legal  = rs2 == X0;
            fu     = `LFE_FU_FDIV;
            rd_fp  = 1'b1;
            rs1_fp = 1'b1;
          end
          FP_SGNJ: begin
            legal    = funct3 <= 3'b010;
            rd_fp    = 1'b1;
            rs1_fp   = 1'b1;
            rs2_read = 1'b1;
            rs2_fp   = 1'b1;
          end
          FP_MINMAX: begin
            legal    = funct3 <= 3'b001;
            rd_fp    = 1'b1;
            rs1_fp   = 1'b1;
            rs2_read = 1'b1;
            rs2_fp   = 1'b1;
          end
          FP_CVT_FP: begin
            // fcvt.s.d reads a double, fcvt.d.s a single
            legal  = rs2 == {4'b0000, !funct7[0]};
            rd_fp  = 1'b1;
            rs1_fp = 1'b1;
          end
          FP_CMP: begin
            legal    = funct3 <= 3'b010;
            rs1_fp   = 1'b1;
            rs2_read = 1'b1;
            rs2_fp   = 1'b1;
          end
          FP_MV_X: begin
            legal  = (rs2 == X0) && (funct3 <= 3'b001);
            rs1_fp = 1'b1;
          end
          FP_CVT_X: begin
            legal  = rs2[4:2] == 3'b000;
            rs1_fp = 1'b1;
          end
          FP_MV_F: begin
            legal = (rs2 == X0) && (funct3 == 3'b000);
            rd_fp = 1'b1;
          end
          FP_CVT_F: begin
            legal = rs2[4:2] == 3'b000;
            rd_fp = 1'b1;
          end
          default: legal = 1'b0;
        endcase
      end

      default: legal = 1'b0;
    endcase
  end

  // EXCEPTION TAGGING
  wire                  fetch_fault = fetch_exc != `LFE_EXC_NONE;
  wire                  decoded = legal && !fetch_fault;
  wire [`LFE_EXC_W-1:0] exc = fetch_fault ? fetch_exc : legal ? `LFE_EXC_NONE : `LFE_EXC_ILLEGAL;

  wire                  rd_valid = rd_write && (rd_fp || (rd != X0));
  wire [           3:0] reg_valid = decoded ? {rs3_read, rs2_read, rs1_read, rd_valid} : 4'd0;
  wire [           3:0] reg_fp = decoded ? {rs3_read, rs2_fp, rs1_fp, rd_fp} : 4'd0;

  // MICRO-OP
  assign uop[`LFE_PDI_EXC_LSB-1:0] = pdi[`LFE_PDI_EXC_LSB-1:0];
  assign uop[`LFE_PDI_EXC_LSB+:`LFE_EXC_W] = exc;
  assign uop[`LFE_PDI_EXCUP_BIT] = pdi[`LFE_PDI_EXCUP_BIT];
  assign uop[`LFE_UOP_FU_LSB+:`LFE_FU_W] = decoded ? fu : `LFE_FU_NONE;
  assign uop[`LFE_UOP_RD_LSB+:`LFE_REGN_W] = decoded ? rd : X0;
  assign uop[`LFE_UOP_RS1_LSB+:`LFE_REGN_W] = decoded ? rs1 : X0;
  assign uop[`LFE_UOP_RS2_LSB+:`LFE_REGN_W] = decoded ? rs2 : X0;
  assign uop[`LFE_UOP_RS3_LSB+:`LFE_REGN_W] = decoded ? rs3 : X0;
  assign uop[`LFE_UOP_RVALID_LSB+:4] = reg_valid;
  assign uop[`LFE_UOP_RFP_LSB+:4] = reg_fp;
  assign uop[`LFE_UOP_IMM_LSB+:`LFE_IMM_W] = decoded ? imm : {`LFE_IMM_W{1'b0}};
  assign uop[`LFE_UOP_XFER_LSB+:`LFE_XFER_W] = decoded ? xfer : `LFE_XFER_NONE;

endmodule
