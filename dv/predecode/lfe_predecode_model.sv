`include "lfe_defs.vh"

package lfe_predecode_model_pkg;

  localparam logic [6:0] OpLoad = 7'b0000011;
  localparam logic [6:0] OpLoadFp = 7'b0000111;
  localparam logic [6:0] OpImm = 7'b0010011;
  localparam logic [6:0] OpImm32 = 7'b0011011;
  localparam logic [6:0] OpStore = 7'b0100011;
  localparam logic [6:0] OpStoreFp = 7'b0100111;
  localparam logic [6:0] OpReg = 7'b0110011;
  localparam logic [6:0] OpLui = 7'b0110111;
  localparam logic [6:0] OpReg32 = 7'b0111011;
  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [6:0] OpJalr = 7'b1100111;
  localparam logic [6:0] OpJal = 7'b1101111;

  // INSTRUCTION FORMATS
  function automatic logic [31:0] i_type(logic [11:0] imm, logic [4:0] rs1, logic [2:0] funct3,
                                         logic [4:0] rd, logic [6:0] opcode);
    return {imm, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] s_type(logic [11:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                         logic [2:0] funct3, logic [6:0] opcode);
    return {imm[11:5], rs2, rs1, funct3, imm[4:0], opcode};
  endfunction

  function automatic logic [31:0] r_type(logic [6:0] funct7, logic [4:0] rs2, logic [4:0] rs1,
                                         logic [2:0] funct3, logic [4:0] rd, logic [6:0] opcode);
    return {funct7, rs2, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] b_type(logic [12:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                         logic [2:0] funct3);
    return {imm[12], imm[10:5], rs2, rs1, funct3, imm[4:1], imm[11], OpBranch};
  endfunction

  function automatic logic [31:0] j_type(logic [20:0] imm, logic [4:0] rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, OpJal};
  endfunction

  // RVC EXPANSION
  // The "C" Standard Extension of The RISC-V Instruction Set Manual, Volume I, for RV64 with
  // F and D. Returns 0 for a reserved encoding, and then the raw halfword zero-extended.
  function automatic bit rvc_expand(logic [15:0] c, output logic [31:0] x);
    logic [4:0] rd = c[11:7];
    logic [4:0] rs2 = c[6:2];
    logic [4:0] rd_p = {2'b01, c[4:2]};  // rd' and rs2'
    logic [4:0] rs1_p = {2'b01, c[9:7]};  // rs1' and rd'
    logic [5:0] imm6 = {c[12], c[6:2]};
    logic [11:0] simm = {{7{c[12]}}, c[6:2]};
    logic [7:0] lw_off = {1'b0, c[5], c[12:10], c[6], 2'b00};
    logic [7:0] ld_off = {c[6:5], c[12:10], 3'b000};
    bit legal = 1;
    x = {16'b0, c};
    case (c[1:0])
      2'b00: begin
        case (c[15:13])
          3'b000: begin  // c.addi4spn
            logic [9:0] nzuimm = {c[10:7], c[12:11], c[5], c[6], 2'b00};
            if (nzuimm == 0) legal = 0;
            else x = i_type({2'b0, nzuimm}, 5'd2, 3'b000, rd_p, OpImm);
          end
          3'b001:  x = i_type({4'b0, ld_off}, rs1_p, 3'b011, rd_p, OpLoadFp);  // c.fld
          3'b010:  x = i_type({4'b0, lw_off}, rs1_p, 3'b010, rd_p, OpLoad);  // c.lw
          3'b011:  x = i_type({4'b0, ld_off}, rs1_p, 3'b011, rd_p, OpLoad);  // c.ld
          3'b100:  legal = 0;
          3'b101:  x = s_type({4'b0, ld_off}, rd_p, rs1_p, 3'b011, OpStoreFp);  // c.fsd
          3'b110:  x = s_type({4'b0, lw_off}, rd_p, rs1_p, 3'b010, OpStore);  // c.sw
          default: x = s_type({4'b0, ld_off}, rd_p, rs1_p, 3'b011, OpStore);  // c.sd
        endcase
      end
      2'b01: begin
        case (c[15:13])
          3'b000: x = i_type(simm, rd, 3'b000, rd, OpImm);  // c.addi, c.nop
          3'b001: begin  // c.addiw
            if (rd == 0) legal = 0;
            else x = i_type(simm, rd, 3'b000, rd, OpImm32);
          end
          3'b010: x = i_type(simm, 5'd0, 3'b000, rd, OpImm);  // c.li
          3'b011: begin
            if (rd == 5'd2) begin  // c.addi16sp
              logic [9:0] nzimm = {c[12], c[4:3], c[5], c[2], c[6], 4'b0000};
              if (nzimm == 0) legal = 0;
              else x = i_type({{2{nzimm[9]}}, nzimm}, 5'd2, 3'b000, 5'd2, OpImm);
            end else begin  // c.lui
              if (imm6 == 0) legal = 0;
              else x = {{14{imm6[5]}}, imm6, rd, OpLui};
            end
          end
          3'b100: begin
            case (c[11:10])
              2'b00: x = {6'b000000, imm6, rs1_p, 3'b101, rs1_p, OpImm};  // c.srli
              2'b01: x = {6'b010000, imm6, rs1_p, 3'b101, rs1_p, OpImm};  // c.srai
              2'b10: x = i_type(simm, rs1_p, 3'b111, rs1_p, OpImm);  // c.andi
              default: begin
                case ({
                  c[12], c[6:5]
                })
                  3'b000:  x = r_type(7'b0100000, rd_p, rs1_p, 3'b000, rs1_p, OpReg);  // c.sub
                  3'b001:  x = r_type(7'b0000000, rd_p, rs1_p, 3'b100, rs1_p, OpReg);  // c.xor
                  3'b010:  x = r_type(7'b0000000, rd_p, rs1_p, 3'b110, rs1_p, OpReg);  // c.or
                  3'b011:  x = r_type(7'b0000000, rd_p, rs1_p, 3'b111, rs1_p, OpReg);  // c.and
                  3'b100:  x = r_type(7'b0100000, rd_p, rs1_p, 3'b000, rs1_p, OpReg32);  // c.subw
                  3'b101:  x = r_type(7'b0000000, rd_p, rs1_p, 3'b000, rs1_p, OpReg32);  // c.addw
                  default: legal = 0;
                endcase
              end
            endcase
          end
          3'b101: begin  // c.j
            logic [11:0] off = {c[12], c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0};
            x = j_type({{9{off[11]}}, off}, 5'd0);
          end
          default: begin  // c.beqz, c.bnez
            logic [8:0] off = {c[12], c[6:5], c[2], c[11:10], c[4:3], 1'b0};
            x = b_type({{4{off[8]}}, off}, 5'd0, rs1_p, {2'b00, c[13]});
          end
        endcase
      end
      2'b10: begin
        case (c[15:13])
          3'b000:  x = {6'b000000, imm6, rd, 3'b001, rd, OpImm};  // c.slli
          3'b001:  x = i_type({3'b0, c[4:2], c[12], c[6:5], 3'b000}, 5'd2, 3'b011, rd, OpLoadFp);
          3'b010: begin  // c.lwsp
            if (rd == 0) legal = 0;
            else x = i_type({4'b0, c[3:2], c[12], c[6:4], 2'b00}, 5'd2, 3'b010, rd, OpLoad);
          end
          3'b011: begin  // c.ldsp
            if (rd == 0) legal = 0;
            else x = i_type({3'b0, c[4:2], c[12], c[6:5], 3'b000}, 5'd2, 3'b011, rd, OpLoad);
          end
          3'b100: begin
            if (!c[12]) begin
              if (rs2 == 0) begin  // c.jr
                if (rd == 0) legal = 0;
                else x = i_type(12'd0, rd, 3'b000, 5'd0, OpJalr);
              end else x = r_type(7'b0000000, rs2, 5'd0, 3'b000, rd, OpReg);  // c.mv
            end else begin
              if (rs2 == 0 && rd == 0) x = 32'h0010_0073;  // c.ebreak
              else if (rs2 == 0) x = i_type(12'd0, rd, 3'b000, 5'd1, OpJalr);  // c.jalr
              else x = r_type(7'b0000000, rs2, rd, 3'b000, rd, OpReg);  // c.add
            end
          end
          3'b101:  x = s_type({3'b0, c[9:7], c[12:10], 3'b000}, rs2, 5'd2, 3'b011, OpStoreFp);
          3'b110:  x = s_type({4'b0, c[8:7], c[12:9], 2'b00}, rs2, 5'd2, 3'b010, OpStore);
          default: x = s_type({3'b0, c[9:7], c[12:10], 3'b000}, rs2, 5'd2, 3'b011, OpStore);
        endcase
      end
      default: legal = 0;
    endcase
    if (!legal) x = {16'b0, c};
    return legal;
  endfunction

  // TRANSFER KINDS
  function automatic bit is_link(logic [4:0] r);
    return r == 5'd1 || r == 5'd5;
  endfunction

  function automatic logic [2:0] xfer_kind(logic [31:0] x, bit legal);
    if (!legal) return `LFE_XFER_NONE;
    case (x[6:0])
      OpJal: return is_link(x[11:7]) ? `LFE_XFER_CALL : `LFE_XFER_JAL;
      OpJalr: begin
        bit rd_link = is_link(x[11:7]);
        bit rs1_link = is_link(x[19:15]);
        if (x[14:12] != 3'b000) return `LFE_XFER_NONE;
        if (rd_link && rs1_link) return (x[11:7] == x[19:15]) ? `LFE_XFER_ICALL : `LFE_XFER_CORET;
        if (rd_link) return `LFE_XFER_ICALL;
        if (rs1_link) return `LFE_XFER_RET;
        return `LFE_XFER_JALR;
      end
      OpBranch: return (x[14:13] == 2'b01) ? `LFE_XFER_NONE : `LFE_XFER_COND;
      default: return `LFE_XFER_NONE;
    endcase
  endfunction

  function automatic logic [63:0] direct_offset(logic [31:0] x);
    if (x[6:0] == OpJal) return {{44{x[31]}}, x[19:12], x[20], x[30:21], 1'b0};
    return {{52{x[31]}}, x[7], x[30:25], x[11:8], 1'b0};
  endfunction

  function automatic bit is_jalr_kind(logic [2:0] kind);
    return kind == `LFE_XFER_JALR || kind == `LFE_XFER_ICALL || kind == `LFE_XFER_RET ||
        kind == `LFE_XFER_CORET;
  endfunction

  function automatic bit is_jal_kind(logic [2:0] kind);
    return kind == `LFE_XFER_JAL || kind == `LFE_XFER_CALL;
  endfunction

  function automatic string kind_name(logic [2:0] kind);
    case (kind)
      `LFE_XFER_NONE: return "NONE";
      `LFE_XFER_COND: return "COND";
      `LFE_XFER_JAL: return "JAL";
      `LFE_XFER_CALL: return "CALL";
      `LFE_XFER_JALR: return "JALR";
      `LFE_XFER_ICALL: return "ICALL";
      `LFE_XFER_RET: return "RET";
      default: return "CORET";
    endcase
  endfunction

  // EXPECTED RESULTS
  typedef struct packed {
    logic [63:0] pc;
    logic [5:0]  ftq_idx;
    logic [3:0]  slot;
    logic [31:0] instr;
    logic        rvc;
    logic        pred_taken;
    logic [63:0] pred_target;
    logic [1:0]  exc;
    logic        exc_upper;
  } lane_t;

  typedef struct packed {
    logic [5:0]  idx;
    logic [3:0]  slot;
    logic        at;
    logic [63:0] pc;
    logic [63:0] target;
    logic [4:0]  end_hoff;
    logic        taken;
    logic [2:0]  kind;
  } redirect_t;

  function automatic lane_t unpack_lane(logic [`LFE_PDI_W-1:0] bits);
    lane_t lane;
    lane.pc = bits[`LFE_PDI_PC_LSB+:64];
    lane.ftq_idx = bits[`LFE_PDI_FTQ_LSB+:6];
    lane.slot = bits[`LFE_PDI_SLOT_LSB+:4];
    lane.instr = bits[`LFE_PDI_INSTR_LSB+:32];
    lane.rvc = bits[`LFE_PDI_RVC_BIT];
    lane.pred_taken = bits[`LFE_PDI_PTAKEN_BIT];
    lane.pred_target = bits[`LFE_PDI_PTARGET_LSB+:64];
    lane.exc = bits[`LFE_PDI_EXC_LSB+:2];
    lane.exc_upper = bits[`LFE_PDI_EXCUP_BIT];
    return lane;
  endfunction

  function automatic string lane_text(lane_t lane);
    return $sformatf(
        "pc %h ftq %0d slot %0d instr %h rvc %b taken %b target %h exc %0d upper %b",
        lane.pc,
        lane.ftq_idx,
        lane.slot,
        lane.instr,
        lane.rvc,
        lane.pred_taken,
        lane.pred_target,
        lane.exc,
        lane.exc_upper
    );
  endfunction

  function automatic string redirect_text(redirect_t r);
    return $sformatf(
        "idx %0d slot %0d at %b pc %h target %h end_hoff %0d taken %b kind %s",
        r.idx,
        r.slot,
        r.at,
        r.pc,
        r.target,
        r.end_hoff,
        r.taken,
        kind_name(
            r.kind
        )
    );
  endfunction

  typedef class block_c;

  // One fetch-buffer entry as presented on the fb_* ports.
  class bundle_c;
    block_c       block;
    bit           cont;
    bit           src_valid;
    logic   [7:0] src_set;
    logic   [1:0] src_way;
    bit           unfit;
    longint       unfit_from;  // first cycle in which fb_unfit is presented high
    longint       pop_cycle;
    bit           unfit_at_pop;

    function new(block_c block, bit cont);
      this.block = block;
      this.cont  = cont;
      unfit_from = -1;
      pop_cycle  = -1;
    endfunction
  endclass

  // One fetch block with its bytes, its prediction and what predecode must make of it.
  class block_c;
    int uid;
    logic [5:0] idx;
    logic [63:0] start_pc;
    logic [4:0] end_hoff;
    logic taken;
    logic [2:0] kind;
    logic [63:0] next_pc;
    logic [255:0] window;
    logic [255:0] cont;
    logic [1:0] exc;  // fault on the first window
    logic [1:0] cont_exc;  // fault on the continuation
    bit dropped;  // younger than an unrepaired decode redirect
    string scenario;

    // expected
    lane_t lanes[$];
    bit mixed[$];  // lane bytes come from both bundles
    bit has_redirect;
    redirect_t redirect;
    bit needs_cont;  // the continuation completes an emitted or checked instruction

    // progress at the ports
    bundle_c window_bundle;
    bundle_c cont_bundle;
    int emitted;
    bit redirect_seen;
    longint ready_cycle;  // everything needed was popped and emitted

    function logic [63:0] window_base();
      return {start_pc[63:5], 5'b0};
    endfunction

    function bit has_cont();
      return end_hoff == `LFE_HOFF_STRADDLE && exc == `LFE_EXC_NONE;
    endfunction

    function logic [15:0] half_at(int offset);
      return window[8*offset+:16];
    endfunction

    // Walk the block as the predecode check describes it.
    function void evaluate();
      logic [63:0] base = window_base();
      int          offset = int'(start_pc[4:0]);
      int          slot = 0;
      lanes.delete();
      mixed.delete();
      has_redirect = 0;
      needs_cont   = 0;

      if (exc != `LFE_EXC_NONE) begin
        lane_t fault = '0;
        fault.pc = start_pc;
        fault.ftq_idx = idx;
        fault.exc = exc;
        fault.pred_target = start_pc;
        lanes.push_back(fault);
        mixed.push_back(0);
        return;
      end

      forever begin
        lane_t        lane = '0;
        logic  [15:0] low = half_at(offset);
        bit           wide = low[1:0] == 2'b11;
        int           length = wide ? 4 : 2;
        int           finish = offset + length;
        logic  [63:0] pc = base + 64'(offset);
        bit           legal = 1;
        logic  [ 2:0] real_kind;
        bit           last = 0;
        bit           real_taken = 0;
        logic  [63:0] real_target = pc + 64'(length);
        logic  [ 2:0] exit_kind = `LFE_XFER_NONE;
        bit           straddle = wide && offset == 30;

        lane.pc = pc;
        lane.ftq_idx = idx;
        lane.slot = 4'(slot);
        lane.rvc = !wide;

        if (straddle && !has_cont()) begin
          // no continuation was fetched, so the block is cut before this instruction
          has_redirect = 1;
          redirect.idx = idx;
          redirect.slot = 4'(slot);
          redirect.at = 1;
          redirect.pc = pc;
          redirect.target = pc;
          redirect.end_hoff = `LFE_HOFF_STRADDLE;
          redirect.taken = 0;
          redirect.kind = `LFE_XFER_NONE;
          return;
        end
        if (straddle) begin
          needs_cont = 1;
          if (cont_exc != `LFE_EXC_NONE) begin
            lane.rvc = 0;
            lane.exc = cont_exc;
            lane.exc_upper = 1;
            lane.pred_target = pc + 64'd4;
            lanes.push_back(lane);
            mixed.push_back(1);
            return;
          end
          lane.instr = {cont[15:0], low};
        end else if (wide) begin
          lane.instr = window[8*offset+:32];
        end else begin
          legal = rvc_expand(low, lane.instr);
        end

        real_kind = xfer_kind(lane.instr, legal);
        if (is_jal_kind(real_kind)) begin
          last = 1;
          real_taken = 1;
          real_target = pc + direct_offset(lane.instr);
          exit_kind = real_kind;
        end else if (real_kind != `LFE_XFER_NONE && finish / 2 == int'(end_hoff) &&
                     real_kind == kind) begin
          last = 1;
          exit_kind = real_kind;
          if (real_kind == `LFE_XFER_COND) begin
            real_taken = taken;
            if (taken) real_target = pc + direct_offset(lane.instr);
          end else begin
            real_taken  = 1;
            real_target = next_pc;
          end
        end else if (finish >= 32) begin
          last = 1;
        end

        if (last) begin
          lane.pred_taken  = real_taken;
          lane.pred_target = real_target;
          lanes.push_back(lane);
          mixed.push_back(straddle);
          if (5'(finish / 2) != end_hoff || real_taken != taken || exit_kind != kind ||
              (real_taken && real_target != next_pc)) begin
            has_redirect = 1;
            redirect.idx = idx;
            redirect.slot = 4'(slot);
            redirect.at = 0;
            redirect.pc = pc;
            redirect.target = real_target;
            redirect.end_hoff = 5'(finish / 2);
            redirect.taken = real_taken;
            redirect.kind = exit_kind;
          end
          return;
        end

        lane.pred_taken  = 0;
        lane.pred_target = real_target;
        lanes.push_back(lane);
        mixed.push_back(0);
        offset = finish;
        slot++;
      end
    endfunction

    function string text();
      string s = $sformatf(
          "block %0d (%s): idx %0d start %h end_hoff %0d taken %b kind %s next %h exc %0d cont_exc %0d",
          uid,
          scenario,
          idx,
          start_pc,
          end_hoff,
          taken,
          kind_name(
              kind
          ),
          next_pc,
          exc,
          cont_exc
      );
      s = {s, $sformatf("\n      window %h", window)};
      if (has_cont()) s = {s, $sformatf("\n      cont   %h", cont)};
      return s;
    endfunction
  endclass

endpackage
