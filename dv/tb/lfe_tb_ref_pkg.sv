`include "lfe_defs.vh"

package lfe_tb_ref_pkg;
  import lfe_tb_pkg::*;

  // TYPES
  typedef struct {
    bit [63:0] pc;
    bit [31:0] raw;          // 16 bits zero-extended for a compressed instruction
    int        len;          // 0 for a fetch fault
    bit [1:0]  priv;
    bit [63:0] satp;
    bit        trap;         // raised an exception, never committed
    bit [1:0]  exc;          // fetch fault
    bit        exc_upper;
    bit [63:0] rs1_value;
    bit [63:0] rs2_value;
    int        store_first;
    int        store_count;
  } golden_t;

  typedef struct {
    bit [63:0] addr;
    bit [63:0] data;
    int        bytes;
  } store_t;

  typedef struct {
    bit [63:0]               pc;
    bit [`LFE_FTQ_IDX_W-1:0] ftq_idx;
    bit [`LFE_SLOT_W-1:0]    slot;
    bit [31:0]               instr;
    bit                      rvc;
    bit                      pred_taken;
    bit [63:0]               pred_target;
    bit [`LFE_EXC_W-1:0]     exc;
    bit                      exc_upper;
    bit [`LFE_FU_W-1:0]      fu;
    bit [4:0]                rd;
    bit [4:0]                rs1;
    bit [4:0]                rs2;
    bit [4:0]                rs3;
    bit [3:0]                reg_valid;
    bit [3:0]                reg_fp;
    bit [31:0]               imm;
    bit [`LFE_XFER_W-1:0]    xfer;
  } uop_t;

  typedef struct {
    bit        ok;
    bit [63:0] pa;
    int        level;      // -1 without translation
    bit        is_global;
  } xlate_t;

  localparam bit [31:0] InstrMret = 32'h3020_0073;
  localparam bit [31:0] InstrSret = 32'h1020_0073;
  localparam bit [11:0] CsrSatp = 12'h180;

  // SIGN EXTENSION HELPERS
  function automatic bit [31:0] sext12(bit [11:0] value);
    return {{20{value[11]}}, value};
  endfunction

  function automatic bit [11:0] sext6to12(bit [5:0] value);
    return {{6{value[5]}}, value};
  endfunction

  // RVC EXPANSION
  // Returns 0 for a reserved encoding. HINTs expand like the instructions they alias.
  function automatic bit expand_rvc(input bit [15:0] c, output bit [31:0] e);
    bit [ 4:0] rd = c[11:7];
    bit [ 4:0] rs2 = c[6:2];
    bit [ 4:0] rdp = {2'b01, c[4:2]};
    bit [ 4:0] rs1p = {2'b01, c[9:7]};
    bit [ 5:0] imm6 = {c[12], c[6:2]};
    bit [ 9:0] imm10;
    bit [ 8:0] off9;
    bit [ 7:0] off8;
    bit [ 6:0] off7;
    bit [11:0] s_imm;
    bit [20:0] j_imm;
    bit [12:0] b_imm;

    e = 32'h0;
    case (c[1:0])
      2'b00: begin
        case (c[15:13])
          3'd0: begin
            imm10 = {c[10:7], c[12:11], c[5], c[6], 2'b00};
            if (imm10 == 0) return 0;
            e = {2'b00, imm10, 5'd2, 3'b000, rdp, 7'b0010011};
          end
          3'd1: e = {4'b0, c[6:5], c[12:10], 3'b000, rs1p, 3'b011, rdp, 7'b0000111};
          3'd2: e = {5'b0, c[5], c[12:10], c[6], 2'b00, rs1p, 3'b010, rdp, 7'b0000011};
          3'd3: e = {4'b0, c[6:5], c[12:10], 3'b000, rs1p, 3'b011, rdp, 7'b0000011};
          3'd5: begin
            s_imm = {4'b0, c[6:5], c[12:10], 3'b000};
            e = {s_imm[11:5], rdp, rs1p, 3'b011, s_imm[4:0], 7'b0100111};
          end
          3'd6: begin
            s_imm = {5'b0, c[5], c[12:10], c[6], 2'b00};
            e = {s_imm[11:5], rdp, rs1p, 3'b010, s_imm[4:0], 7'b0100011};
          end
          3'd7: begin
            s_imm = {4'b0, c[6:5], c[12:10], 3'b000};
            e = {s_imm[11:5], rdp, rs1p, 3'b011, s_imm[4:0], 7'b0100011};
          end
          default: return 0;
        endcase
      end

      2'b01: begin
        case (c[15:13])
          3'd0: e = {sext6to12(imm6), rd, 3'b000, rd, 7'b0010011};
          3'd1: begin
            if (rd == 0) return 0;
            e = {sext6to12(imm6), rd, 3'b000, rd, 7'b0011011};
          end
          3'd2: e = {sext6to12(imm6), 5'd0, 3'b000, rd, 7'b0010011};
          3'd3: begin
            if (rd == 2) begin
              imm10 = {c[12], c[4:3], c[5], c[2], c[6], 4'b0000};
              if (imm10 == 0) return 0;
              e = {{2{imm10[9]}}, imm10, 5'd2, 3'b000, 5'd2, 7'b0010011};
            end else begin
              if (imm6 == 0) return 0;
              e = {{14{c[12]}}, imm6, rd, 7'b0110111};
            end
          end
          3'd4: begin
            case (c[11:10])
              2'd0: e = {6'b000000, imm6, rs1p, 3'b101, rs1p, 7'b0010011};
              2'd1: e = {6'b010000, imm6, rs1p, 3'b101, rs1p, 7'b0010011};
              2'd2: e = {sext6to12(imm6), rs1p, 3'b111, rs1p, 7'b0010011};
              default: begin
                case ({
                  c[12], c[6:5]
                })
                  3'd0: e = {7'b0100000, rdp, rs1p, 3'b000, rs1p, 7'b0110011};
                  3'd1: e = {7'b0000000, rdp, rs1p, 3'b100, rs1p, 7'b0110011};
                  3'd2: e = {7'b0000000, rdp, rs1p, 3'b110, rs1p, 7'b0110011};
                  3'd3: e = {7'b0000000, rdp, rs1p, 3'b111, rs1p, 7'b0110011};
                  3'd4: e = {7'b0100000, rdp, rs1p, 3'b000, rs1p, 7'b0111011};
                  3'd5: e = {7'b0000000, rdp, rs1p, 3'b000, rs1p, 7'b0111011};
                  default: return 0;
                endcase
              end
            endcase
          end
          3'd5: begin
            j_imm = {{10{c[12]}}, c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0};
            e = {j_imm[20], j_imm[10:1], j_imm[11], j_imm[19:12], 5'd0, 7'b1101111};
          end
          default: begin
            b_imm = {{5{c[12]}}, c[6:5], c[2], c[11:10], c[4:3], 1'b0};
            e = {
              b_imm[12], b_imm[10:5], 5'd0, rs1p, 2'b00, c[13], b_imm[4:1], b_imm[11], 7'b1100011
            };
          end
        endcase
      end

      2'b10: begin
        case (c[15:13])
          3'd0: e = {6'b000000, imm6, rd, 3'b001, rd, 7'b0010011};
          3'd1: begin
            off9 = {c[4:2], c[12], c[6:5], 3'b000};
            e = {3'b0, off9, 5'd2, 3'b011, rd, 7'b0000111};
          end
          3'd2: begin
            if (rd == 0) return 0;
            off8 = {c[3:2], c[12], c[6:4], 2'b00};
            e = {4'b0, off8, 5'd2, 3'b010, rd, 7'b0000011};
          end
          3'd3: begin
            if (rd == 0) return 0;
            off9 = {c[4:2], c[12], c[6:5], 3'b000};
            e = {3'b0, off9, 5'd2, 3'b011, rd, 7'b0000011};
          end
          3'd4: begin
            if (!c[12]) begin
              if (rs2 == 0) begin
                if (rd == 0) return 0;
                e = {12'b0, rd, 3'b000, 5'd0, 7'b1100111};
              end else begin
                e = {7'b0, rs2, 5'd0, 3'b000, rd, 7'b0110011};
              end
            end else begin
              if (rs2 == 0 && rd == 0) e = 32'h0010_0073;
              else if (rs2 == 0) e = {12'b0, rd, 3'b000, 5'd1, 7'b1100111};
              else e = {7'b0, rs2, rd, 3'b000, rd, 7'b0110011};
            end
          end
          3'd5: begin
            s_imm = {3'b0, c[9:7], c[12:10], 3'b000};
            e = {s_imm[11:5], rs2, 5'd2, 3'b011, s_imm[4:0], 7'b0100111};
          end
          3'd6: begin
            s_imm = {4'b0, c[8:7], c[12:9], 2'b00};
            e = {s_imm[11:5], rs2, 5'd2, 3'b010, s_imm[4:0], 7'b0100011};
          end
          default: begin
            s_imm = {3'b0, c[9:7], c[12:10], 3'b000};
            e = {s_imm[11:5], rs2, 5'd2, 3'b011, s_imm[4:0], 7'b0100011};
          end
        endcase
      end

      default: return 0;
    endcase
    return 1;
  endfunction

  // DECODE
  function automatic bit is_link(bit [4:0] r);
    return r == 5'd1 || r == 5'd5;
  endfunction

  function automatic bit [`LFE_XFER_W-1:0] jalr_kind(bit [4:0] rd, bit [4:0] rs1);
    if (is_link(rd) && is_link(rs1)) return rd == rs1 ? `LFE_XFER_ICALL : `LFE_XFER_CORET;
    if (is_link(rd)) return `LFE_XFER_ICALL;
    if (is_link(rs1)) return `LFE_XFER_RET;
    return `LFE_XFER_JALR;
  endfunction

  // Fills the decoded fields of a legal 32-bit encoding. Returns 0 when the table does not
  // list it.
  function automatic bit decode32(input bit [31:0] i, inout uop_t u);
    bit [ 6:0] opcode = i[6:0];
    bit [ 2:0] f3 = i[14:12];
    bit [ 6:0] f7 = i[31:25];
    bit [ 4:0] rd = i[11:7];
    bit [ 4:0] rs1 = i[19:15];
    bit [ 4:0] rs2 = i[24:20];
    bit [31:0] imm_i = sext12(i[31:20]);
    bit [31:0] imm_s = sext12({i[31:25], i[11:7]});
    bit [31:0] imm_b = {{19{i[31]}}, i[31], i[7], i[30:25], i[11:8], 1'b0};
    bit [31:0] imm_u = {i[31:12], 12'b0};
    bit [31:0] imm_j = {{11{i[31]}}, i[31], i[19:12], i[20], i[30:21], 1'b0};
    bit wr_int = 0, wr_fp = 0, rd1 = 0, rd1_fp = 0, rd2 = 0, rd2_fp = 0, rd3 = 0;
    bit legal = 0;

    u.fu   = `LFE_FU_NONE;
    u.imm  = 0;
    u.xfer = `LFE_XFER_NONE;

    case (opcode)
      7'b0110111, 7'b0010111: begin
        legal  = 1;
        u.fu   = `LFE_FU_ALU;
        wr_int = 1;
        u.imm  = imm_u;
      end
      7'b1101111: begin
        legal  = 1;
        u.fu   = `LFE_FU_JUMP;
        wr_int = 1;
        u.imm  = imm_j;
        u.xfer = is_link(rd) ? `LFE_XFER_CALL : `LFE_XFER_JAL;
      end
      7'b1100111:
      if (f3 == 0) begin
        legal = 1;
        u.fu = `LFE_FU_JUMP;
        wr_int = 1;
        rd1 = 1;
        u.imm = imm_i;
        u.xfer = jalr_kind(rd, rs1);
      end
      7'b1100011:
      if (f3 != 2 && f3 != 3) begin
        legal = 1;
        u.fu = `LFE_FU_BRANCH;
        rd1 = 1;
        rd2 = 1;
        u.imm = imm_b;
        u.xfer = `LFE_XFER_COND;
      end
      7'b0000011:
      if (f3 != 7) begin
        legal = 1;
        u.fu = `LFE_FU_LOAD;
        wr_int = 1;
        rd1 = 1;
        u.imm = imm_i;
      end
      7'b0100011:
      if (f3 <= 3) begin
        legal = 1;
        u.fu  = `LFE_FU_STORE;
        rd1   = 1;
        rd2   = 1;
        u.imm = imm_s;
      end
      7'b0010011: begin
        if (f3 == 1) legal = i[31:26] == 6'b000000;
        else if (f3 == 5) legal = i[31:26] == 6'b000000 || i[31:26] == 6'b010000;
        else legal = 1;
        u.fu = `LFE_FU_ALU;
        wr_int = 1;
        rd1 = 1;
        u.imm = imm_i;
      end
      7'b0011011: begin
        if (f3 == 0) legal = 1;
        else if (f3 == 1) legal = f7 == 7'b0000000;
        else if (f3 == 5) legal = f7 == 7'b0000000 || f7 == 7'b0100000;
        u.fu = `LFE_FU_ALU;
        wr_int = 1;
        rd1 = 1;
        u.imm = imm_i;
      end
      7'b0110011: begin
        wr_int = 1;
        rd1 = 1;
        rd2 = 1;
        if (f7 == 7'b0000000) begin
          legal = 1;
          u.fu  = `LFE_FU_ALU;
        end else if (f7 == 7'b0100000) begin
          legal = f3 == 0 || f3 == 5;
          u.fu  = `LFE_FU_ALU;
        end else if (f7 == 7'b0000001) begin
          legal = 1;
          u.fu  = f3[2] ? `LFE_FU_DIV : `LFE_FU_MUL;
        end
      end
      7'b0111011: begin
        wr_int = 1;
        rd1 = 1;
        rd2 = 1;
        if (f7 == 7'b0000000) begin
          legal = f3 == 0 || f3 == 1 || f3 == 5;
          u.fu  = `LFE_FU_ALU;
        end else if (f7 == 7'b0100000) begin
          legal = f3 == 0 || f3 == 5;
          u.fu  = `LFE_FU_ALU;
        end else if (f7 == 7'b0000001) begin
          legal = f3 == 0 || f3[2];
          u.fu  = f3[2] ? `LFE_FU_DIV : `LFE_FU_MUL;
        end
      end
      7'b0001111:
      if (f3 <= 1) begin
        legal = 1;
        u.fu  = `LFE_FU_FENCE;
        u.imm = imm_i;
      end
      7'b0101111:
      if (f3 == 2 || f3 == 3) begin
        u.fu = `LFE_FU_AMO;
        wr_int = 1;
        rd1 = 1;
        case (i[31:27])
          5'b00010: legal = rs2 == 0;
          5'b00011, 5'b00001, 5'b00000, 5'b00100, 5'b01100, 5'b01000, 5'b10000, 5'b10100,
          5'b11000, 5'b11100: begin
            legal = 1;
            rd2   = 1;
          end
          default:  legal = 0;
        endcase
      end
      7'b1110011: begin
        if (f3 == 0) begin
          u.fu = `LFE_FU_SYSTEM;
          if (i == 32'h0000_0073 || i == 32'h0010_0073 || i == InstrMret || i == InstrSret ||
              i == 32'h1050_0073) begin
            legal = 1;
          end else if (f7 == 7'b0001001 && rd == 0) begin
            legal = 1;
            rd1   = 1;
            rd2   = 1;
          end
        end else if (f3 != 4) begin
          legal = 1;
          u.fu = `LFE_FU_CSR;
          wr_int = 1;
          rd1 = !f3[2];
          u.imm = {15'b0, i[19:15], i[31:20]};
        end
      end
      7'b0000111:
      if (f3 == 2 || f3 == 3) begin
        legal = 1;
        u.fu  = `LFE_FU_FLOAD;
        wr_fp = 1;
        rd1   = 1;
        u.imm = imm_i;
      end
      7'b0100111:
      if (f3 == 2 || f3 == 3) begin
        legal = 1;
        u.fu = `LFE_FU_FSTORE;
        rd1 = 1;
        rd2 = 1;
        rd2_fp = 1;
        u.imm = imm_s;
      end
      7'b1000011, 7'b1000111, 7'b1001011, 7'b1001111:
      if (!i[26]) begin
        legal = 1;
        u.fu = `LFE_FU_FPU;
        wr_fp = 1;
        rd1 = 1;
        rd1_fp = 1;
        rd2 = 1;
        rd2_fp = 1;
        rd3 = 1;
      end
      7'b1010011: begin
        u.fu = `LFE_FU_FPU;
        case (f7)
          7'b0000000, 7'b0000001, 7'b0000100, 7'b0000101, 7'b0001000, 7'b0001001: begin
            legal = 1;
            wr_fp = 1;
            rd1 = 1;
            rd1_fp = 1;
            rd2 = 1;
            rd2_fp = 1;
          end
          7'b0001100, 7'b0001101: begin
            legal = 1;
            u.fu = `LFE_FU_FDIV;
            wr_fp = 1;
            rd1 = 1;
            rd1_fp = 1;
            rd2 = 1;
            rd2_fp = 1;
          end
          7'b0101100, 7'b0101101: begin
            legal = rs2 == 0;
            u.fu = `LFE_FU_FDIV;
            wr_fp = 1;
            rd1 = 1;
            rd1_fp = 1;
          end
          7'b0010000, 7'b0010001: begin
            legal = f3 <= 2;
            wr_fp = 1;
            rd1 = 1;
            rd1_fp = 1;
            rd2 = 1;
            rd2_fp = 1;
          end
          7'b0010100, 7'b0010101: begin
            legal = f3 <= 1;
            wr_fp = 1;
            rd1 = 1;
            rd1_fp = 1;
            rd2 = 1;
            rd2_fp = 1;
          end
          7'b0100000: begin
            legal = rs2 == 1;
            wr_fp = 1;
            rd1 = 1;
            rd1_fp = 1;
          end
          7'b0100001: begin
            legal = rs2 == 0;
            wr_fp = 1;
            rd1 = 1;
            rd1_fp = 1;
          end
          7'b1010000, 7'b1010001: begin
            legal = f3 <= 2;
            wr_int = 1;
            rd1 = 1;
            rd1_fp = 1;
            rd2 = 1;
            rd2_fp = 1;
          end
          7'b1100000, 7'b1100001: begin
            legal = rs2 <= 3;
            wr_int = 1;
            rd1 = 1;
            rd1_fp = 1;
          end
          7'b1101000, 7'b1101001: begin
            legal = rs2 <= 3;
            wr_fp = 1;
            rd1   = 1;
          end
          7'b1110000, 7'b1110001: begin
            legal = rs2 == 0 && f3 <= 1;
            wr_int = 1;
            rd1 = 1;
            rd1_fp = 1;
          end
          7'b1111000, 7'b1111001: begin
            legal = rs2 == 0 && f3 == 0;
            wr_fp = 1;
            rd1   = 1;
          end
          default: legal = 0;
        endcase
      end
      default: legal = 0;
    endcase

    if (!legal) return 0;
    u.rd                      = rd;
    u.rs1                     = rs1;
    u.rs2                     = rs2;
    u.rs3                     = i[31:27];
    u.reg_valid               = 0;
    u.reg_fp                  = 0;
    u.reg_valid[`LFE_REG_RD]  = wr_fp || (wr_int && rd != 0);
    u.reg_fp[`LFE_REG_RD]     = wr_fp;
    u.reg_valid[`LFE_REG_RS1] = rd1;
    u.reg_fp[`LFE_REG_RS1]    = rd1_fp;
    u.reg_valid[`LFE_REG_RS2] = rd2;
    u.reg_fp[`LFE_REG_RS2]    = rd2_fp;
    u.reg_valid[`LFE_REG_RS3] = rd3;
    u.reg_fp[`LFE_REG_RS3]    = rd3;
    return 1;
  endfunction

  // Expected micro-op fields for a raw encoding (everything but pc, ftq_idx, slot and the
  // prediction).
  function automatic uop_t expect_decode(bit [31:0] raw, int len);
    uop_t u;
    bit [31:0] full;
    bit legal;

    u = '{default: 0};
    u.rvc = len == 2;
    if (u.rvc) legal = expand_rvc(raw[15:0], full);
    else begin
      full  = raw;
      legal = 1;
    end
    if (legal) legal = decode32(full, u);
    if (!legal) begin
      u = '{default: 0};
      u.rvc   = len == 2;
      u.instr = u.rvc ? {16'b0, raw[15:0]} : raw;
      u.exc   = `LFE_EXC_ILLEGAL;
      u.fu    = `LFE_FU_NONE;
      return u;
    end
    u.instr = full;
    return u;
  endfunction

  // HISTORY HASH
  // Two bits per taken transfer from its end address and target. h[0] enters first, so after
  // the shift it sits above h[1].
  function automatic bit [63:0] history_push(bit [63:0] history, bit [63:0] end_pc,
                                             bit [63:0] target);
    bit [1:0] h = end_pc[2:1] ^ end_pc[4:3] ^ target[2:1] ^ target[4:3];
    return {history[61:0], h[0], h[1]};
  endfunction

  // TRANSLATION
  // Walks the tables in mem as Spike did. Permission checks are not repeated, because Spike
  // has already made them for every committed instruction.
  function automatic xlate_t translate(lfe_tb_mem mem, bit [63:0] va, bit [63:0] satp,
                                       bit [1:0] priv);
    xlate_t result;
    bit [3:0] mode = satp[63:60];
    bit [63:0] table_addr = {8'b0, satp[43:0], 12'b0};
    bit [63:0] pte;
    bit [63:0] offset_mask;
    int levels;

    result = '{ok: 0, pa: va, level: -1, is_global: 0};
    if (priv == 2'd3 || mode == `LFE_SATP_BARE) begin
      result.ok = 1;
      return result;
    end
    levels = mode == `LFE_SATP_SV48 ? 4 : 3;
    for (int level = levels - 1; level >= 0; level--) begin
      pte = mem.read64(table_addr + 64'(((va >> (12 + 9 * level)) & 64'h1ff) * 8));
      if (!pte[`LFE_PTE_V]) return result;
      result.is_global |= pte[`LFE_PTE_G];
      if (pte[`LFE_PTE_R] || pte[`LFE_PTE_X]) begin
        offset_mask = (64'd1 << (12 + 9 * level)) - 1;
        result.pa = ({8'b0, pte[53:10], 12'b0} & ~offset_mask) | (va & offset_mask);
        result.level = level;
        result.ok = 1;
        return result;
      end
      table_addr = {8'b0, pte[53:10], 12'b0};
    end
    return result;
  endfunction

  // GOLDEN STREAM
  class lfe_tb_golden;
    golden_t records[$];
    store_t  stores [$];

    function void load(string file);
      int fd;
      int line_number;
      int fields;
      string text;
      string kind;
      golden_t r;
      store_t s;
      int trap;
      int exc;
      int upper;
      int priv;

      fd = $fopen(file, "r");
      if (fd == 0) $fatal(1, "golden: cannot open %s", file);
      line_number = 0;
      while ($fgets(
          text, fd
      ) != 0) begin
        line_number++;
        if (text.len() < 2) continue;
        kind = text.substr(0, 0);
        if (kind == "I") begin
          r = '{default: 0};
          fields = $sscanf(
              text,
              "I %h %h %d %d %h %d %d %d %h %h",
              r.pc,
              r.raw,
              r.len,
              priv,
              r.satp,
              trap,
              exc,
              upper,
              r.rs1_value,
              r.rs2_value
          );
          if (fields != 10) $fatal(1, "golden: %s:%0d: cannot parse: %s", file, line_number, text);
          r.priv        = 2'(priv);
          r.trap        = trap != 0;
          r.exc         = 2'(exc);
          r.exc_upper   = upper != 0;
          r.store_first = stores.size();
          records.push_back(r);
        end else if (kind == "S") begin
          fields = $sscanf(text, "S %h %h %d", s.addr, s.data, s.bytes);
          if (fields != 3 || records.size() == 0) begin
            $fatal(1, "golden: %s:%0d: cannot parse: %s", file, line_number, text);
          end
          stores.push_back(s);
          records[$].store_count++;
        end else begin
          $fatal(1, "golden: %s:%0d: cannot parse: %s", file, line_number, text);
        end
      end
      $fclose(fd);
      if (records.size() == 0) $fatal(1, "golden: %s holds no instruction", file);
    endfunction

    function int size();
      return records.size();
    endfunction

    // decoded transfer kind of record g
    function bit [`LFE_XFER_W-1:0] xfer(int g);
      uop_t u = expect_decode(records[g].raw, records[g].len);
      return records[g].len == 0 ? `LFE_XFER_NONE : u.xfer;
    endfunction

    // A taken transfer appends to the history. A trapping instruction transfers nothing.
    function bit taken(int g);
      bit [`LFE_XFER_W-1:0] kind;
      if (records[g].trap || records[g].len == 0 || g + 1 >= records.size()) return 0;
      kind = xfer(g);
      if (kind == `LFE_XFER_NONE) return 0;
      if (kind != `LFE_XFER_COND) return 1;
      return records[g+1].pc != records[g].pc + 64'(records[g].len);
    endfunction

    function bit is_fencei(int g);
      return records[g].len == 4 && records[g].raw[14:0] == 15'h100f && !records[g].trap;
    endfunction

    function bit is_sfence(int g);
      return records[g].len == 4 && records[g].raw[31:25] == 7'b0001001 &&
          records[g].raw[14:0] == 15'h0073 && !records[g].trap;
    endfunction

    function bit is_xret(int g);
      return records[g].len == 4 && (records[g].raw == InstrMret || records[g].raw == InstrSret)
          && !records[g].trap;
    endfunction

    // a write to satp by a CSR instruction
    function bit writes_satp(int g);
      bit [31:0] i = records[g].raw;
      return records[g].len == 4 && i[6:0] == 7'b1110011 && i[14:12] != 0 &&
          i[31:20] == CsrSatp && !records[g].trap;
    endfunction
  endclass

  // RETURN STACK OF THE CORRECT PATH
  // A circular stack of 32 return addresses under a depth count that saturates at 0 and 63.
  // Once the depth passes 32, the slots wrap and the oldest addresses are overwritten.
  class lfe_tb_ras;
    localparam int Slots = 32;
    localparam int MaxDepth = 63;

    bit [63:0] slots[Slots];
    int        depth         = 0;

    function void clear();
      foreach (slots[i]) slots[i] = '0;
      depth = 0;
    endfunction

    function void push(bit [63:0] return_pc);
      slots[depth%Slots] = return_pc;
      if (depth < MaxDepth) depth++;
    endfunction

    function void pop();
      if (depth > 0) depth--;
    endfunction

    function bit [63:0] top();
      return depth > 0 ? slots[(depth-1)%Slots] : 64'd0;
    endfunction

    // the link-register hints of one retired transfer; the pop of CORET comes first
    function void apply(bit [`LFE_XFER_W-1:0] kind, bit [63:0] end_pc);
      if (kind == `LFE_XFER_RET || kind == `LFE_XFER_CORET) pop();
      if (kind == `LFE_XFER_CALL || kind == `LFE_XFER_ICALL || kind == `LFE_XFER_CORET) begin
        push(end_pc);
      end
    endfunction
  endclass

  // SCOREBOARD
  // State shared by the back-end model, the port checks and the measurement.
  typedef struct {
    longint unsigned at;
    bit [63:0]       value;
    int              g;
    bit              after;      // the named instruction's own transfer is in the history
    bit              ras_after;  // and in the return stack (Branch and After)
  } hist_expect_t;

  typedef struct {
    longint    at;
    bit        addr_valid;
    bit [63:0] addr;
    bit        asid_valid;
    bit [15:0] asid;
  } sfence_t;

  typedef struct {
    longint    at;
    bit [35:0] vpn;
    bit [3:0]  mode;
    bit [15:0] asid;
  } walk_t;

  class lfe_tb_board;
    lfe_tb_golden           gold;
    lfe_tb_mem              mem;
    string                  name                                             = "test";
    int                     errors                                           = 0;
    int                     error_limit                                      = 10;
    longint unsigned        cycle                                            = 0;

    // correct-path history before each golden record, from the last origin
    bit              [63:0] history_before        [];
    int                     history_origin                                   = 0;
    hist_expect_t           hist_expect           [$             ];

    // correct-path return-stack top and depth before each golden record
    bit              [63:0] ras_top_before        [];
    int                     ras_depth_before      [];
    int                     ras_checked                                      = 0;

    // port events, by edge
    longint                 ar_edge[bit                             [63:0]];
    longint                 inval_edge[bit                          [63:0]];
    longint                 fencei_edge                                      = -1;
    longint                 trace_clear_edge                                 = -1;
    // redirect whose first block got a TC_DISABLE pulse, and the write that ended the pulse
    longint                 tc_pulse_redirect                                = -1;
    longint                 tc_pulse_clear_edge                              = -1;
    longint                 redirect_edges        [$             ];
    bit                     errored_line[bit                        [63:0]];
    sfence_t                sfences               [$             ];
    walk_t                  walks                 [$             ];

    // what the back end put on the redirect port
    int                     redirect_target_g                                = -1;
    int                     redirect_older_entries                           = 0;

    // results
    longint unsigned        uops_checked                                     = 0;
    longint unsigned        uops_committed                                   = 0;
    longint unsigned        first_redirect_edge                              = 0;
    longint unsigned        last_commit_edge                                 = 0;
    int                     redirect_count        [4             ];
    int                     hit_latency           [$             ];
    int                     trace_latency         [$             ];
    int                     bound_checked                                    = 0;
    int                     trace_bound_checked                              = 0;
    int                     hist_checked                                     = 0;
    int                     fresh_checked                                    = 0;
    int                     tlb_checked                                      = 0;
    int                     fencei_during_fill                               = 0;
    int                     sfence_during_walk                               = 0;
    int                     replays                                          = 0;

    // situations a run is meant to reach, counted from the ports and printed at the end
    int                     covers[string];
    walk_t                  stale_walks           [$             ];

    // physical lines on the correct path: AR reads not yet delivered from, deliveries
    bit                     ar_unused[bit                           [63:0]];
    longint                 delivered_edge[bit                      [63:0]];
    int                     delivered_count[bit                     [63:0]];
    int                     hot_lines_since_fencei                           = 0;

    // source of the micro-ops of each FTQ index, as last written into the micro-op queue
    bit                     entry_trace           [`LFE_FTQ_DEPTH];
    bit                     entry_partial         [`LFE_FTQ_DEPTH];
    // 1 for the older and 2 for the younger of two trace blocks written in one cycle
    int                     entry_pair            [`LFE_FTQ_DEPTH];

    // since the last redirect: the FTQ was full, and an entry held three taken transfers
    bit                     ftq_full_seen                                    = 0;
    bit                     taken3_seen                                      = 0;

    // code patches handed to the L2 model, and those whose invalidation was accepted
    int                     patches_handed                                   = 0;
    int                     patches_done                                     = 0;

    function new(lfe_tb_golden gold, lfe_tb_mem mem);
      this.gold = gold;
      this.mem = mem;
      history_before = new[gold.size() + 1];
      ras_top_before = new[gold.size() + 1];
      ras_depth_before = new[gold.size() + 1];
      set_history_origin(0);
    endfunction

    function void reach(string what, int count = 1);
      if (!covers.exists(what)) covers[what] = 0;
      covers[what] += count;
    endfunction

    function int reached(string what);
      return covers.exists(what) ? covers[what] : 0;
    endfunction

    // A correct-path micro-op was delivered from these physical lines.
    function void note_delivery(ref bit [63:0] lines[$], input longint now);
      foreach (lines[i]) begin
        if (ar_unused.exists(lines[i])) begin
          ar_unused.delete(lines[i]);
          reach("ar_read_later_delivered");
        end
        if (!delivered_count.exists(lines[i])) delivered_count[lines[i]] = 0;
        delivered_count[lines[i]]++;
        if (delivered_count[lines[i]] == 2) hot_lines_since_fencei++;
        delivered_edge[lines[i]] = now;
      end
    endfunction

    function void fail(string message);
      errors++;
      $display("ERROR %0d @%0d: %s", errors, cycle, message);
      if (errors >= error_limit) $fatal(1, "%s: stopped after %0d errors", name, errors);
    endfunction

    // HISTORY
    // Reset empties the history and the return stack, so both restart at the origin.
    function void set_history_origin(int origin);
      lfe_tb_ras ras = new();
      bit [63:0] end_pc;

      history_origin = origin;
      history_before[origin] = 0;
      for (int g = origin; g < gold.size(); g++) begin
        ras_top_before[g]   = ras.top();
        ras_depth_before[g] = ras.depth;
        history_before[g+1] = history_before[g];
        if (!gold.taken(g)) continue;
        end_pc = gold.records[g].pc + 64'(gold.records[g].len);
        history_before[g+1] = history_push(history_before[g], end_pc, gold.records[g+1].pc);
        ras.apply(gold.xfer(g), end_pc);
      end
      ras_top_before[gold.size()]   = ras.top();
      ras_depth_before[gold.size()] = ras.depth;
    endfunction

    // MICRO-OP COMPARE
    function void check_uop(int g, uop_t got);
      golden_t r = gold.records[g];
      uop_t want;
      string where;

      uops_checked++;
      where =
          $sformatf("uop pc %h ftq %0d slot %0d (golden %0d)", got.pc, got.ftq_idx, got.slot, g);
      if (got.pc != r.pc) begin
        fail($sformatf("%s: pc expected %h", where, r.pc));
        return;
      end
      if (r.len == 0) begin
        want = '{default: 0};
        want.exc = r.exc;
        want.exc_upper = r.exc_upper;
        want.fu = `LFE_FU_NONE;
      end else begin
        want = expect_decode(r.raw, r.len);
      end
      if (got.instr != want.instr)
        fail($sformatf("%s: instr %h, expected %h", where, got.instr, want.instr));
      if (got.rvc != want.rvc)
        fail($sformatf("%s: rvc %0d, expected %0d", where, got.rvc, want.rvc));
      if (got.exc != want.exc)
        fail($sformatf("%s: exc %0d, expected %0d", where, got.exc, want.exc));
      if (got.exc_upper != want.exc_upper) begin
        fail($sformatf("%s: exc_upper %0d, expected %0d", where, got.exc_upper, want.exc_upper));
      end
      if (got.fu != want.fu) fail($sformatf("%s: fu %0d, expected %0d", where, got.fu, want.fu));
      if ({got.rd, got.rs1, got.rs2, got.rs3} != {want.rd, want.rs1, want.rs2, want.rs3}) begin
        fail($sformatf(
             "%s: rd/rs1/rs2/rs3 %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
             where,
             got.rd,
             got.rs1,
             got.rs2,
             got.rs3,
             want.rd,
             want.rs1,
             want.rs2,
             want.rs3
             ));
      end
      if (got.reg_valid != want.reg_valid || got.reg_fp != want.reg_fp) begin
        fail($sformatf(
             "%s: reg_valid/reg_fp %b/%b, expected %b/%b",
             where,
             got.reg_valid,
             got.reg_fp,
             want.reg_valid,
             want.reg_fp
             ));
      end
      if (got.imm != want.imm) fail($sformatf("%s: imm %h, expected %h", where, got.imm, want.imm));
      if (got.xfer != want.xfer)
        fail($sformatf("%s: xfer %0d, expected %0d", where, got.xfer, want.xfer));
      if (r.len == 0 && got.pred_taken) fail($sformatf("%s: pred_taken on a fetch fault", where));
      if (r.len != 0 && !got.pred_taken && got.pred_target != r.pc + 64'(r.len)) begin
        fail($sformatf("%s: not taken but pred_target %h", where, got.pred_target));
      end
    endfunction

    // PHYSICAL LINES OF AN INSTRUCTION
    function void lines_of(int g, ref bit [63:0] lines[$]);
      golden_t r = gold.records[g];
      xlate_t  first;
      xlate_t  last;
      lines.delete();
      first = translate(mem, r.pc, r.satp, r.priv);
      if (!first.ok) return;
      lines.push_back({first.pa[63:6], 6'b0});
      if (r.len == 4 && r.pc[5:0] == 6'd62) begin
        last = translate(mem, r.pc + 2, r.satp, r.priv);
        if (last.ok) lines.push_back({last.pa[63:6], 6'b0});
      end
    endfunction

    // NO STALE BYTES
    // The bytes delivered for a retiring instruction must be the memory's bytes now.
    function void check_retire(int g);
      golden_t r = gold.records[g];
      xlate_t low;
      xlate_t high;
      bit [31:0] bytes;
      if (r.len == 0) return;
      low = translate(mem, r.pc, r.satp, r.priv);
      if (!low.ok) begin
        fail($sformatf("retire pc %h: no translation in the testbench's memory", r.pc));
        return;
      end
      bytes[15:0]  = 16'(mem.read_bytes(low.pa, 2));
      bytes[31:16] = 0;
      if (r.len == 4) begin
        high = translate(mem, r.pc + 2, r.satp, r.priv);
        if (!high.ok) begin
          fail($sformatf("retire pc %h: no translation of its upper half", r.pc));
          return;
        end
        bytes[31:16] = 16'(mem.read_bytes(high.pa, 2));
      end
      if (bytes != r.raw) begin
        fail($sformatf("retire pc %h: expected bytes %h, memory now holds %h", r.pc, r.raw, bytes));
      end
    endfunction

    // A line fetched on the correct path after an invalidation or fence.i and a later redirect
    // must come from a fill whose AR was accepted after the invalidation.
    function void check_fresh(int g, longint now);
      bit [63:0] lines[$];
      longint gone;
      longint refetch;
      lines_of(g, lines);
      foreach (lines[i]) begin
        gone = fencei_edge;
        if (inval_edge.exists(lines[i]) && inval_edge[lines[i]] > gone) gone = inval_edge[lines[i]];
        if (gone < 0 || !redirect_after(gone, now)) continue;
        fresh_checked++;
        refetch = ar_edge.exists(lines[i]) ? ar_edge[lines[i]] : -1;
        if (refetch <= gone) begin
          fail($sformatf(
               "pc %h: line %h served without a new fill after its invalidation at %0d",
               gold.records[g].pc,
               lines[i],
               gone
               ));
        end
      end
    endfunction

    // A translation that an accepted sfence.vma covers must come from a new walk once a
    // redirect has followed the sfence.vma. A global leaf may have been walked under another
    // ASID.
    function void check_tlb_fresh(int g, longint now);
      golden_t r = gold.records[g];
      bit [63:0] pages[$];
      xlate_t x;
      bit [15:0] asid = r.satp[`LFE_SATP_ASID_LSB+:`LFE_ASID_W];
      bit [3:0] mode = r.satp[63:60];
      bit [63:0] region;
      int shift;
      int found;
      bit walked;

      if (r.len == 0 || r.priv == 2'd3 || mode == `LFE_SATP_BARE) return;
      pages.push_back(r.pc);
      if (r.len == 4 && r.pc[11:0] == 12'hffe) pages.push_back(r.pc + 2);
      foreach (pages[p]) begin
        x = translate(mem, pages[p], r.satp, r.priv);
        if (!x.ok) continue;
        shift  = 12 + 9 * x.level;
        region = {16'b0, pages[p][47:0]} >> shift;
        found  = -1;
        for (int i = sfences.size() - 1; i >= 0; i--) begin
          if (sfences[i].addr_valid && ({16'b0, sfences[i].addr[47:0]} >> shift) != region)
            continue;
          if (sfences[i].asid_valid && (sfences[i].asid != asid || x.is_global)) continue;
          found = i;
          break;
        end
        if (found < 0 || !redirect_after(sfences[found].at, now)) continue;
        tlb_checked++;
        walked = 0;
        for (int i = walks.size() - 1; i >= 0 && walks[i].at > sfences[found].at; i--) begin
          if (walks[i].mode == mode && (walks[i].asid == asid || x.is_global) &&
              ({16'b0, walks[i].vpn, 12'b0} >> shift) == region) begin
            walked = 1;
            break;
          end
        end
        if (!walked) begin
          fail($sformatf(
               "pc %h: translation used without a walk after the sfence.vma at %0d",
               pages[p],
               sfences[found].at
               ));
        end
      end
    endfunction

    function bit redirect_after(longint at, longint now);
      for (int i = redirect_edges.size() - 1; i >= 0; i--) begin
        if (redirect_edges[i] > at && redirect_edges[i] < now) return 1;
        if (redirect_edges[i] <= at) return 0;
      end
      return 0;
    endfunction
  endclass

endpackage
