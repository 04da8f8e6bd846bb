`include "lfe_defs.vh"

package lfe_tcache_model_pkg;

  localparam int Lanes = `LFE_LANES;
  localparam int Ways = `LFE_TC_WAYS;
  localparam int Sets = `LFE_TC_SETS;
  localparam int Lines = `LFE_TC_LINES;
  localparam int LineUops = `LFE_TC_UOPS;
  localparam int Records = `LFE_XRECS;
  localparam int Sources = `LFE_TC_SRCS;
  localparam longint Never = -1;
  localparam int FoldWidth = 10;  // bits of the start fold that the writer compares
  localparam int DisagreeMax = 3;  // partial-hit selections in a row that start a miss run
  localparam int MissRun = 3;  // blocks that miss in a run

  typedef logic [`LFE_VA_W-1:0] va_t;
  typedef logic [`LFE_TFL_W-1:0] tfl_t;
  typedef logic [`LFE_UOP_W-1:0] uop_bits_t;
  typedef logic [`LFE_TC_NAME_W-1:0] name_t;
  typedef logic [`LFE_CTX_W-1:0] ctx_t;
  typedef logic [`LFE_TXR_W-1:0] txr_bits_t;
  typedef logic [`LFE_TCU_W-1:0] tcu_bits_t;
  typedef logic [`LFE_TC_SRC_W-1:0] src_bits_t;
  typedef logic [`LFE_XREC_W-1:0] xrec_bits_t;

  // DELIVERED MICRO-OPS
  typedef struct {
    va_t pc;
    int idx;
    int slot;
    logic [31:0] instr;
    bit rvc;
    bit ptaken;
    va_t ptarget;
    logic [1:0] exc;
    bit exc_upper;
    logic [3:0] fu;
    logic [31:0] imm;
    logic [2:0] xfer;
    longint seq;  // position in the delivered stream
  } uop_t;

  class group_c;
    uop_t uops[$];
    bit src_valid;
    int src_set;
    int src_way;
    bit unfit;
    bit gap;
    bit kill_seen;  // a kill of its location in its arrival cycle
    longint cycle;  // fl_valid cycle
  endclass

  function automatic bit is_transfer(logic [2:0] x);
    return x != `LFE_XFER_NONE;
  endfunction

  function automatic bit is_jalr_kind(logic [2:0] x);
    return x == `LFE_XFER_JALR || x == `LFE_XFER_ICALL || x == `LFE_XFER_RET ||
        x == `LFE_XFER_CORET;
  endfunction

  function automatic va_t uop_fall(uop_t u);
    return u.pc + (u.rvc ? 64'd2 : 64'd4);
  endfunction

  function automatic logic [1:0] hist_bits(va_t end_pc, va_t target);
    return end_pc[2:1] ^ end_pc[4:3] ^ target[2:1] ^ target[4:3];
  endfunction

  function automatic uop_bits_t pack_uop(uop_t u);
    uop_bits_t b = '0;
    b[`LFE_PDI_PC_LSB+:`LFE_VA_W] = u.pc;
    b[`LFE_PDI_FTQ_LSB+:`LFE_FTQ_IDX_W] = `LFE_FTQ_IDX_W'(u.idx);
    b[`LFE_PDI_SLOT_LSB+:`LFE_SLOT_W] = `LFE_SLOT_W'(u.slot);
    b[`LFE_PDI_INSTR_LSB+:`LFE_INSTR_W] = u.instr;
    b[`LFE_PDI_RVC_BIT] = u.rvc;
    b[`LFE_PDI_PTAKEN_BIT] = u.ptaken;
    b[`LFE_PDI_PTARGET_LSB+:`LFE_VA_W] = u.ptarget;
    b[`LFE_PDI_EXC_LSB+:`LFE_EXC_W] = u.exc;
    b[`LFE_PDI_EXCUP_BIT] = u.exc_upper;
    b[`LFE_UOP_FU_LSB+:`LFE_FU_W] = u.fu;
    b[`LFE_UOP_RD_LSB+:`LFE_REGN_W] = u.instr[11:7];
    b[`LFE_UOP_RS1_LSB+:`LFE_REGN_W] = u.instr[19:15];
    b[`LFE_UOP_RS2_LSB+:`LFE_REGN_W] = u.instr[24:20];
    b[`LFE_UOP_RS3_LSB+:`LFE_REGN_W] = u.instr[31:27];
    b[`LFE_UOP_IMM_LSB+:`LFE_IMM_W] = u.imm;
    b[`LFE_UOP_XFER_LSB+:`LFE_XFER_W] = u.xfer;
    return b;
  endfunction

  // LINES AS THE SPECIFICATION BUILDS THEM
  typedef struct {
    bit valid;
    int slot;
    logic [2:0] kind;
    bit taken;
    logic [1:0] hbits;
    logic [3:0] end_half;
    va_t target;
    va_t fall;
  } txr_t;

  typedef struct {
    va_t start;
    logic [3:0] path;
    ctx_t ctx;
    int len;
    va_t next;
    txr_t txr[Records];
    int nsrc;
    int src_set[Sources];
    int src_way[Sources];
    uop_t uops[LineUops];
    int nconds;  // embedded conditionals
    bit last_cond;  // the last micro-op is a conditional, both exits stored
  } line_t;

  function automatic name_t line_name(line_t l);
    return {l.path, l.start[63:1]};
  endfunction

  function automatic bit records_src(line_t l, int set, int way);
    for (int i = 0; i < l.nsrc; i++) if (l.src_set[i] == set && l.src_way[i] == way) return 1;
    return 0;
  endfunction

  // Builds the fields of a line from its micro-ops and the I-cache locations of its groups.
  function automatic line_t make_line(uop_t uops[$], int src_set[$], int src_way[$], ctx_t ctx);
    line_t l;
    int r = 0;
    int conds = 0;
    logic [1:0] outcomes = 2'b00;
    l.start = uops[0].pc;
    l.ctx = ctx;
    l.len = uops.size();
    l.next = uop_fall(uops[uops.size()-1]);
    l.next[0] = 1'b0;
    for (int i = 0; i < Records; i++) l.txr[i] = '{0, 0, 3'd0, 0, 2'd0, 4'd0, '0, '0};
    for (int i = 0; i < LineUops; i++) l.uops[i] = '{default: '0};
    for (int i = 0; i < uops.size(); i++) begin
      uop_t u = uops[i];
      l.uops[i] = u;
      if (is_transfer(u.xfer) && r < Records) begin
        txr_t t;
        va_t  fall = uop_fall(u);
        t.valid = 1;
        t.slot = i;
        t.kind = u.xfer;
        t.taken = (u.xfer == `LFE_XFER_COND) ? u.ptaken : 1'b1;
        t.end_half = fall[4:1];
        t.target = is_jalr_kind(u.xfer) ? u.ptarget : u.pc + {{32{u.imm[31]}}, u.imm};
        t.fall = fall;
        t.hbits = hist_bits(fall, t.target);
        l.txr[r++] = t;
        if (u.xfer == `LFE_XFER_COND && i != uops.size() - 1) begin
          if (conds < 2) outcomes[conds] = u.ptaken;
          conds++;
        end
      end
    end
    l.nconds = conds;
    l.last_cond = uops[uops.size()-1].xfer == `LFE_XFER_COND;
    l.path = {2'(conds), outcomes};
    l.nsrc = src_set.size();
    for (int i = 0; i < Sources; i++) begin
      l.src_set[i] = (i < src_set.size()) ? src_set[i] : 0;
      l.src_way[i] = (i < src_way.size()) ? src_way[i] : 0;
    end
    return l;
  endfunction

  function automatic tcu_bits_t pack_tcu(uop_t u);
    return {u.rvc, u.instr, u.pc[63:1]};
  endfunction

  function automatic tfl_t pack_line(line_t l);
    tfl_t b = '0;
    b[`LFE_TFL_NAME_LSB+:`LFE_TC_NAME_W] = line_name(l);
    b[`LFE_TFL_CTX_LSB+:`LFE_CTX_W] = l.ctx;
    b[`LFE_TFL_LEN_LSB+:`LFE_TC_LEN_W] = `LFE_TC_LEN_W'(l.len);
    b[`LFE_TFL_NEXT_LSB+:`LFE_VA_W-1] = l.next[63:1];
    for (int r = 0; r < Records; r++) begin
      txr_bits_t t = '0;
      if (l.txr[r].valid) begin
        t[`LFE_TXR_VALID_BIT] = 1'b1;
        t[`LFE_TXR_SLOT_LSB+:`LFE_TC_SLOT_W] = `LFE_TC_SLOT_W'(l.txr[r].slot);
        t[`LFE_TXR_KIND_LSB+:`LFE_XFER_W] = l.txr[r].kind;
        t[`LFE_TXR_TAKEN_BIT] = l.txr[r].taken;
        t[`LFE_TXR_HBITS_LSB+:`LFE_GHIST_BITS] = l.txr[r].hbits;
        t[`LFE_TXR_END_LSB+:4] = l.txr[r].end_half;
        t[`LFE_TXR_TARGET_LSB+:`LFE_VA_W-1] = l.txr[r].target[63:1];
        t[`LFE_TXR_FALL_LSB+:`LFE_VA_W-1] = l.txr[r].fall[63:1];
      end
      b[`LFE_TFL_XR_LSB+r*`LFE_TXR_W+:`LFE_TXR_W] = t;
    end
    for (int s = 0; s < l.nsrc; s++)
    b[`LFE_TFL_SRC_LSB+s*`LFE_TC_SRC_W+:`LFE_TC_SRC_W] = {
      `LFE_IC_WAY_W'(l.src_way[s]), `LFE_IC_SET_W'(l.src_set[s]), 1'b1
    };
    for (int i = 0; i < l.len; i++)
    b[`LFE_TFL_UOP_LSB+i*`LFE_TCU_W+:`LFE_TCU_W] = pack_tcu(l.uops[i]);
    return b;
  endfunction

  function automatic string line_str(line_t l);
    return $sformatf(
        "line start 0x%016h path %b len %0d ctx 0x%06h uop seq %0d..%0d",
        l.start,
        l.path,
        l.len,
        l.ctx,
        l.uops[0].seq,
        l.uops[l.len-1].seq
    );
  endfunction

  // Names the first field of two TFL lines that differs.
  function automatic string tfl_diff(tfl_t seen, tfl_t want);
    if (seen[`LFE_TFL_NAME_LSB+:`LFE_TC_NAME_W] !== want[`LFE_TFL_NAME_LSB+:`LFE_TC_NAME_W])
      return $sformatf(
          "name %h, expected %h",
          seen[`LFE_TFL_NAME_LSB+:`LFE_TC_NAME_W],
          want[`LFE_TFL_NAME_LSB+:`LFE_TC_NAME_W]
      );
    if (seen[`LFE_TFL_CTX_LSB+:`LFE_CTX_W] !== want[`LFE_TFL_CTX_LSB+:`LFE_CTX_W])
      return $sformatf(
          "ctx %h, expected %h",
          seen[`LFE_TFL_CTX_LSB+:`LFE_CTX_W],
          want[`LFE_TFL_CTX_LSB+:`LFE_CTX_W]
      );
    if (seen[`LFE_TFL_LEN_LSB+:`LFE_TC_LEN_W] !== want[`LFE_TFL_LEN_LSB+:`LFE_TC_LEN_W])
      return $sformatf(
          "len %0d, expected %0d",
          seen[`LFE_TFL_LEN_LSB+:`LFE_TC_LEN_W],
          want[`LFE_TFL_LEN_LSB+:`LFE_TC_LEN_W]
      );
    if (seen[`LFE_TFL_NEXT_LSB+:`LFE_VA_W-1] !== want[`LFE_TFL_NEXT_LSB+:`LFE_VA_W-1])
      return $sformatf(
          "next %h, expected %h",
          {
            seen[`LFE_TFL_NEXT_LSB+:`LFE_VA_W-1], 1'b0
          },
          {
            want[`LFE_TFL_NEXT_LSB+:`LFE_VA_W-1], 1'b0
          }
      );
    for (int r = 0; r < Records; r++)
    if (seen[`LFE_TFL_XR_LSB+r*`LFE_TXR_W+:`LFE_TXR_W] !==
          want[`LFE_TFL_XR_LSB+r*`LFE_TXR_W+:`LFE_TXR_W])
      return $sformatf(
          "record %0d %h, expected %h",
          r,
          seen[`LFE_TFL_XR_LSB+r*`LFE_TXR_W+:`LFE_TXR_W],
          want[`LFE_TFL_XR_LSB+r*`LFE_TXR_W+:`LFE_TXR_W]
      );
    for (int s = 0; s < Sources; s++)
    if (seen[`LFE_TFL_SRC_LSB+s*`LFE_TC_SRC_W+:`LFE_TC_SRC_W] !==
          want[`LFE_TFL_SRC_LSB+s*`LFE_TC_SRC_W+:`LFE_TC_SRC_W])
      return $sformatf(
          "source %0d %h, expected %h",
          s,
          seen[`LFE_TFL_SRC_LSB+s*`LFE_TC_SRC_W+:`LFE_TC_SRC_W],
          want[`LFE_TFL_SRC_LSB+s*`LFE_TC_SRC_W+:`LFE_TC_SRC_W]
      );
    for (int i = 0; i < LineUops; i++)
    if (seen[`LFE_TFL_UOP_LSB+i*`LFE_TCU_W+:`LFE_TCU_W] !==
          want[`LFE_TFL_UOP_LSB+i*`LFE_TCU_W+:`LFE_TCU_W])
      return $sformatf(
          "micro-op %0d %h, expected %h",
          i,
          seen[`LFE_TFL_UOP_LSB+i*`LFE_TCU_W+:`LFE_TCU_W],
          want[`LFE_TFL_UOP_LSB+i*`LFE_TCU_W+:`LFE_TCU_W]
      );
    return "equal";
  endfunction

  // CHECK COUNTS
  class board_c;
    longint cycle;
    int checks;
    int failures;
    int max_reports = 40;
    int count[string];
    longint trace_from = -1;
    longint trace_to = -1;

    function bit tracing();
      return cycle >= trace_from && cycle <= trace_to;
    endfunction

    function void note(string what);
      if (tracing()) $display("  cycle %0d: %s", cycle, what);
    endfunction

    function void fail(string what);
      failures++;
      if (failures <= max_reports) $display("ERROR cycle %0d: %s", cycle, what);
    endfunction

    function void check(bit ok, string what);
      if (ok) checks++;
      else fail(what);
    endfunction

    function void bump(string name);
      if (count.exists(name)) count[name]++;
      else count[name] = 1;
    endfunction

    function int seen(string name);
      return count.exists(name) ? count[name] : 0;
    endfunction
  endclass

  // PROGRAM
  // Code in two clusters of regions, one low and one in the top of the address space, so that
  // every VA bit of a start and a target is used.
  typedef struct {
    va_t pc;
    int len;
    logic [2:0] xfer;
    va_t target;  // direct transfers
    int bias;  // per mille taken, conditional branches
    bit illegal;
    logic [31:0] instr;
    logic [31:0] imm;
    logic [3:0] fu;
  } insn_t;

  class rng_c;
    longint unsigned state;

    function new(longint unsigned seed);
      state = 64'h2545_f491_4f6c_dd1d ^ (seed * 64'h9e37_79b9_7f4a_7c15);
      void'(next());
    endfunction

    function longint unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int below(int n);
      return (n <= 1) ? 0 : int'((next() >> 11) % longint'(n));
    endfunction

    function int between(int lo, int hi);
      return lo + below(hi - lo + 1);
    endfunction

    function bit chance(int per_mille);
      return below(1000) < per_mille;
    endfunction
  endclass

  function automatic logic [31:0] enc_b(logic [2:0] funct3, int rs1, int rs2, logic [12:0] off);
    return {off[12], off[10:5], 5'(rs2), 5'(rs1), funct3, off[4:1], off[11], 7'b1100011};
  endfunction

  function automatic logic [31:0] enc_j(int rd, logic [20:0] off);
    return {off[20], off[10:1], off[11], off[19:12], 5'(rd), 7'b1101111};
  endfunction

  function automatic logic [31:0] enc_i(logic [6:0] opcode, logic [2:0] funct3, int rd, int rs1,
                                        logic [11:0] imm);
    return {imm, 5'(rs1), funct3, 5'(rd), opcode};
  endfunction

  class prog_c;
    insn_t code[va_t];
    va_t starts[$];
    va_t funcs[$];
    va_t region_first[$];
    va_t region_last[$];
    int region_cluster[$];
    rng_c rng;
    int call_pm;  // direct calls per thousand instructions
    int branch_entry_pm;  // functions that start with a conditional branch, per thousand

    function new(rng_c rng);
      this.rng = rng;
      call_pm = 40;
    endfunction

    function int region_of(va_t pc);
      foreach (region_first[r]) if (pc >= region_first[r] && pc <= region_last[r]) return r;
      return -1;
    endfunction

    function va_t any_start_in(int r);
      va_t pc;
      do pc = starts[rng.below(starts.size())]; while (region_of(pc) != r);
      return pc;
    endfunction

    function va_t any_func_in(int cluster);
      va_t pc;
      do begin
        int r = rng.below(region_first.size());
        pc = region_first[r];
        if (region_cluster[r] == cluster) return pc;
      end while (1);
    endfunction

    // Nearby start within reach of a compressed branch, forward or backward.
    function va_t near_start(va_t pc, int reach);
      va_t best = '0;
      for (int tries = 0; tries < 20; tries++) begin
        va_t t = starts[rng.below(starts.size())];
        if (region_of(
                t
            ) == region_of(
                pc
            ) && t != pc && longint'(t - pc) < longint'(reach) &&
                longint'(pc - t) < longint'(reach))
          return t;
      end
      return (code.exists(pc + 2)) ? pc + 2 : pc + 4;
    endfunction

    function void build(int regions, int insns_min, int insns_max);
      va_t bases[2] = '{64'h0000_0000_8000_0000, 64'hffff_ffc0_0000_0000};
      for (int r = 0; r < regions; r++) begin
        int  cluster = r % 2;
        // regions 16 KB apart share I-cache sets, so installs replace valid lines
        int  offset = r / 2 * 'h4000 + rng.between(0, 'h20) * 2;
        va_t pc = bases[cluster] + va_t'(longint'(offset));
        int  n = rng.between(insns_min, insns_max);
        region_first.push_back(pc);
        region_cluster.push_back(cluster);
        funcs.push_back(pc);
        for (int i = 0; i < n; i++) begin
          insn_t s;
          int roll = rng.below(1000);
          s.pc = pc;
          s.len = rng.chance(350) ? 2 : 4;
          s.xfer = `LFE_XFER_NONE;
          s.illegal = 0;
          s.bias = 0;
          s.target = '0;
          if (i == n - 1) s.xfer = rng.chance(500) ? `LFE_XFER_JAL : `LFE_XFER_RET;
          else if (i == 0 && branch_entry_pm > 0 && rng.chance(branch_entry_pm)) s.xfer = `LFE_XFER_COND;
          else if (roll < 160) s.xfer = `LFE_XFER_COND;
          else if (roll < 190) s.xfer = `LFE_XFER_JAL;
          else if (roll < 190 + call_pm) s.xfer = `LFE_XFER_CALL;
          else if (roll < 240) s.xfer = `LFE_XFER_JALR;
          else if (roll < 250) s.xfer = `LFE_XFER_ICALL;
          else if (roll < 265) s.xfer = `LFE_XFER_RET;
          else if (roll < 270) s.xfer = `LFE_XFER_CORET;
          else if (roll < 277 || i == 7) s.illegal = 1;
          if (s.xfer == `LFE_XFER_CALL) s.len = 4;
          code[pc] = s;
          starts.push_back(pc);
          pc += va_t'(s.len);
        end
        region_last.push_back(pc - 2);
      end
      foreach (starts[i]) encode(starts[i]);
    endfunction

    function void encode(va_t pc);
      insn_t s = code[pc];
      int r = region_of(pc);
      logic [12:0] boff;
      logic [20:0] joff;
      int rs = rng.between(8, 15);
      case (s.xfer)
        `LFE_XFER_COND: begin
          int pick = rng.below(10);
          s.bias = pick < 4 ? 950 : (pick < 7 ? 80 : (pick < 9 ? 500 : 1000));
          s.target = (s.len == 2) ? near_start(pc, 250) : any_start_in(r);
          boff = 13'(s.target - pc);
          s.instr = (s.len == 2) ? enc_b(3'(rng.below(2)), rs, 0, boff) :
              enc_b(3'(rng.below(2) * 4 + rng.below(2)), rs, rng.between(1, 31), boff);
          s.imm = {{19{boff[12]}}, boff};
          s.fu = `LFE_FU_BRANCH;
        end
        `LFE_XFER_JAL, `LFE_XFER_CALL: begin
          if (s.xfer == `LFE_XFER_CALL) s.target = any_func_in(region_cluster[r]);
          else if (pc + va_t'(s.len) == region_last[r] + 2) s.target = region_first[r];
          else s.target = (s.len == 2) ? near_start(pc, 1000) : any_start_in(r);
          joff = 21'(s.target - pc);
          s.instr = enc_j(s.xfer == `LFE_XFER_CALL ? (rng.chance(800) ? 1 : 5) : 0, joff);
          s.imm = {{11{joff[20]}}, joff};
          s.fu = `LFE_FU_JUMP;
        end
        `LFE_XFER_JALR, `LFE_XFER_ICALL, `LFE_XFER_RET, `LFE_XFER_CORET: begin
          int rd = (s.xfer == `LFE_XFER_ICALL || s.xfer == `LFE_XFER_CORET) ? 1 : 0;
          int rs1 = (s.xfer == `LFE_XFER_RET) ? 1 : (s.xfer == `LFE_XFER_CORET ? 5 : 6);
          s.instr = enc_i(7'b1100111, 3'b000, rd, rs1, 12'd0);
          s.imm = 32'd0;
          s.fu = `LFE_FU_JUMP;
        end
        default: begin
          if (s.illegal) begin
            logic [63:0] x = rng.next();
            s.instr = (s.len == 2) ? 32'h0000_0000 : {x[31:7], 7'b0001011};
            s.imm = 32'd0;
            s.fu = `LFE_FU_NONE;
          end else begin
            logic [11:0] imm = 12'(rng.next());
            int rd = rng.between(1, 31);
            if (rng.chance(300)) begin
              s.instr = enc_i(7'b0000011, 3'b011, rd, rng.between(1, 31), imm);
              s.fu = `LFE_FU_LOAD;
            end else begin
              s.instr = enc_i(7'b0010011, 3'b000, rd, (s.len == 2) ? rd : rng.between(0, 31), imm);
              s.fu = `LFE_FU_ALU;
            end
            s.imm = {{20{imm[11]}}, imm};
          end
        end
      endcase
      code[pc] = s;
    endfunction
  endclass

  // FILL UNIT MODEL
  // One sample of the fill unit's ports and of the stimulus behind them, taken before an edge.
  typedef struct {
    bit rst_n;
    bit tc_disable;
    bit fence_clear;
    ctx_t ctx;
    bit rep_valid;
    bit rep_none;
    int rep_idx;
    int rep_slot;
    bit rep_back;  // a back-end repair (be_flush was high in the previous cycle)
    longint rep_seq;  // stream position of the named micro-op, from the stimulus
    bit rep_trace;  // the named micro-op came from a trace block
    bit be_flush;
    bit kill_valid;
    int kill_set;
    int kill_way;
    bit wr_valid;
    bit wr_ready;
    tfl_t wr_line;
    bit wr_abort;
    bit drop_event;
  } fill_obs_t;

  typedef struct {
    int id;
    line_t line;
    tfl_t bits;
    bit optional;  // the specification lets the unit drop it
    longint pushed;
    bit late_ok;  // closed before an exception lane, may be queued late
    bit phantom;  // killed, may still hold its place
  } queued_t;

  class fill_model_c;
    int depth;
    board_c board;
    bit strict_decode;  // decode repairs drop the line as the specification says

    // registered group, scanned in the cycle after it arrives
    group_c scan_group;
    // open line
    bit open;
    int open_id;
    uop_t open_uops[$];
    int open_set[$];
    int open_way[$];
    ctx_t open_ctx;
    int open_transfers;
    bit follow;  // the next micro-op follows the last one taken into a line
    // second line of the group scanned last cycle
    bit pend_valid;
    line_t pend_line;
    int pend_id;
    bit pend_optional;
    string pend_why;
    bit pend_deferred;
    bit drop_now;
    bit strict_kill;  // a killed queued line frees its place a cycle after the kill
    bit strict_exception;  // a line closed before an exception lane is queued at c + 2
    // queued lines, oldest first
    queued_t queue[$];
    int next_id;
    bit tc_disable_last;
    bit be_last;
    // drop_event windows
    longint drop_allowed_until;
    longint drop_need_from[$];
    longint drop_need_to[$];
    int offered_wait;
    int killed_now;
    bit in_reset;
    string push_why;
    int lines_seen;
    int lines_optional_missing;
    longint push_cycle;
    longint push_first_seq;
    longint push_last_seq;

    // The specification's rules are the default. Each strict mode can be turned off only to
    // look past one rule while chasing another fault.
    function new(board_c board, int depth);
      this.board = board;
      this.depth = depth;
      strict_decode = 1;
      strict_kill = 1;
      strict_exception = 1;
      next_id = 1;
      reset();
    endfunction

    function void reset();
      scan_group = null;
      open = 0;
      open_uops.delete();
      open_set.delete();
      open_way.delete();
      follow = 0;
      pend_valid = 0;
      queue.delete();
      be_last = 0;
      tc_disable_last = 0;
      drop_need_from.delete();
      drop_need_to.delete();
      drop_allowed_until = Never;
      offered_wait = 0;
    endfunction

    function void allow_drop(bit needed);
      longint now = board.cycle;
      if (now + 2 > drop_allowed_until) drop_allowed_until = now + 2;
      if (needed) begin
        drop_need_from.push_back(now - 1);
        drop_need_to.push_back(now + 2);
      end
    endfunction

    function bit open_records(int set, int way);
      foreach (open_set[i]) if (open_set[i] == set && open_way[i] == way) return 1;
      return 0;
    endfunction

    function void start_line(ctx_t ctx);
      open = 1;
      open_id = next_id++;
      open_uops.delete();
      open_set.delete();
      open_way.delete();
      open_ctx = ctx;
      open_transfers = 0;
      board.bump("lines_started");
    endfunction

    // The open line leaves: queued at this edge, or held for the next cycle.
    function void finish_line(ref line_t out_line, ref int out_id, ref bit out_valid);
      out_line = make_line(open_uops, open_set, open_way, open_ctx);
      out_id = open_id;
      out_valid = 1;
      open = 0;
    endfunction

    function void drop_open(bit needed, string why);
      if (open) begin
        open = 0;
        board.bump({"drop_open_", why});
        allow_drop(needed);
      end
      follow = 0;
    endfunction

    function int live_lines();
      int n = 0;
      foreach (queue[i]) if (!queue[i].phantom) n++;
      return n;
    endfunction

    function int first_live();
      foreach (queue[i]) if (!queue[i].phantom) return i;
      return 0;
    endfunction

    function void push_line(line_t l, int id, bit optional);
      queued_t q;
      q.id = id;
      q.line = l;
      q.bits = pack_line(l);
      q.optional = optional;
      q.pushed = board.cycle;
      // A push into a full queue pushes out the oldest line. A line killed in this cycle
      // still holds its place until the next one, so then the oldest survivor may go.
      q.late_ok = push_why == "pend_exception";
      q.phantom = 0;
      if (live_lines() >= depth) begin
        int oldest = first_live();
        board.note($sformatf("pushes out %s", line_str(queue[oldest].line)));
        queue.delete(oldest);
        allow_drop(1);
        board.bump("queue_full_push");
      end else if (!strict_kill && queue.size() >= depth && drop_now) begin
        // A killed line should leave a cycle after its kill. If it still holds a place, the
        // push goes out on the oldest entry, which the checks count once the case is known.
        if (!queue[0].phantom) begin
          board.bump("live_line_pushed_out_by_killed_slot");
          board.note($sformatf("pushes out %s past a killed line", line_str(queue[0].line)));
          if (strict_kill)
            board.fail($sformatf(
                       "fill: %s pushed out of a queue that holds only %0d live lines",
                       line_str(
                           queue[0].line
                       ),
                       live_lines()
                       ));
        end
        queue.delete(0);
        allow_drop(0);
      end
      queue.push_back(q);
      board.note(
          $sformatf(
          "queued %s%s, %0d in queue", line_str(l), optional ? " (optional)" : "", queue.size()));
      for (int r = 0; r < Records; r++)
      if (l.txr[r].valid && l.txr[r].kind == `LFE_XFER_CALL && l.txr[r].slot != l.len - 1)
        board.bump("line_embeds_call");
      push_cycle = board.cycle;
      push_first_seq = l.uops[0].seq;
      push_last_seq = l.uops[l.len-1].seq;
      board.bump("lines_queued");
    endfunction

    // Scans one registered group against the open line.
    function void scan(group_c g, ctx_t ctx, bit kill_now, int kill_set, int kill_way,
                       ref line_t end_line, ref int end_id, ref bit end_valid,
                       ref bit end_optional);
      bit started = 0;
      bit scan_kill = kill_now && g.src_valid && kill_set == g.src_set && kill_way == g.src_way;
      bit usable = !g.unfit && g.src_valid && !g.kill_seen && !scan_kill;

      // any group under another context drops the open line, fit or not
      if (open && ctx != open_ctx) begin
        drop_open(1, "ctx");
      end

      // a kill of its location while it waits for the scan makes the group unfit
      if (!usable) begin
        if (open) finish_line(end_line, end_id, end_valid);
        follow = 0;
        board.bump(scan_kill ? "group_killed_in_scan" : "group_unfit");
        return;
      end

      if (g.gap) begin
        if (open) finish_line(end_line, end_id, end_valid);
        follow = 0;
        board.bump("group_gap");
      end
      if (open && !open_records(g.src_set, g.src_way) && open_set.size() == Sources) begin
        finish_line(end_line, end_id, end_valid);
        follow = 1;
        board.bump("close_fourth_source");
      end

      foreach (g.uops[k]) begin
        uop_t u = g.uops[k];
        if (u.exc != `LFE_EXC_NONE) begin
          // a line started in this group is queued in the next cycle
          if (open && started) begin
            finish_line(pend_line, pend_id, pend_valid);
            pend_why = "pend_exception";
            pend_optional = 0;
          end else if (open) finish_line(end_line, end_id, end_valid);
          follow = 0;
          board.bump("close_exception");
          break;
        end
        if (open && u.pc != open_uops[$].ptarget) begin
          finish_line(end_line, end_id, end_valid);
          follow = 0;
          board.bump("close_discontinuity");
        end
        if (!open) begin
          if (started || !((k == 0 && u.slot == 0) || follow)) begin
            follow = 0;
            break;
          end
          start_line(ctx);
          started = 1;
        end
        open_uops.push_back(u);
        if (!open_records(g.src_set, g.src_way)) begin
          open_set.push_back(g.src_set);
          open_way.push_back(g.src_way);
        end
        if (is_transfer(u.xfer)) open_transfers++;
        if (open_uops.size() == LineUops || open_transfers == 3 || is_jalr_kind(u.xfer)) begin
          follow = 1;
          if (started) begin
            finish_line(pend_line, pend_id, pend_valid);
            pend_why = $sformatf("pend_end_lane%0d_of%0d", k, g.uops.size());
            pend_optional = 0;
            // only lanes after it in its own group start no line
            follow = k == g.uops.size() - 1;
            board.bump(k == g.uops.size() - 1 ? "line_ends_own_group_last" : "line_ends_own_group");
            break;
          end
          finish_line(end_line, end_id, end_valid);
        end
      end
    endfunction

    // Takes one line off the queue at the handshake and compares it.
    function void handshake(tfl_t bits, bit kill_now, int kill_set, int kill_way, bit clear_now);
      int found = -1;
      lines_seen++;
      foreach (queue[i]) begin
        if (!queue[i].phantom && queue[i].bits === bits) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        string why = (queue.size() > 0) ? tfl_diff(bits, queue[0].bits) : "queue empty";
        board.note($sformatf("written %h", bits));
        board.fail($sformatf(
                   "fill: line written that the model does not hold (%s)%s",
                   why,
                   queue.size() > 0 ? {", oldest expected ", line_str(
                       queue[0].line
                   )} : ""
                   ));
        return;
      end
      for (int i = 0; i < found; i++) begin
        if (queue[0].optional || queue[0].phantom) lines_optional_missing++;
        else
          board.fail($sformatf(
                     "fill: %s was skipped; the next line written is %s",
                     line_str(
                         queue[0].line
                     ),
                     line_str(
                         queue[found-i].line
                     )
                     ));
        void'(queue.pop_front());
      end
      board.check(!(kill_now && records_src(queue[0].line, kill_set, kill_way)), $sformatf(
                  "fill: %s offered and taken in the cycle of a kill of its source %0d/%0d",
                  line_str(
                      queue[0].line
                  ),
                  kill_set,
                  kill_way
                  ));
      board.check(!clear_now, $sformatf("fill: %s taken in a clear cycle", line_str(queue[0].line)
                  ));
      board.bump("lines_written");
      board.note($sformatf("written %s", line_str(queue[0].line)));
      void'(queue.pop_front());
    endfunction

    function void kill_queued(int set, int way);
      for (int i = 0; i < queue.size(); i++) begin
        if (!queue[i].phantom && records_src(queue[i].line, set, way)) begin
          killed_now++;
          board.bump("queued_line_killed");
          allow_drop(1);
          queue[i].phantom = 1;
          queue[i].pushed  = board.cycle;
        end
      end
    endfunction

    // A killed line has left its place by the cycle after the kill, and in the lenient mode
    // at the latest once it reaches the head.
    function void expire_phantoms();
      for (int i = queue.size() - 1; i >= 0; i--) begin
        if (queue[i].phantom && queue[i].pushed < board.cycle && (strict_kill || i == 0))
          queue.delete(i);
      end
    endfunction

    function void step(fill_obs_t s, group_c arriving);
      line_t end_line;
      int end_id;
      bit end_valid = 0;
      bit end_optional = 0;
      bit clear_now;
      int old_id;
      bit old_open;

      // Registered outputs still show the state before reset in its first cycle.
      if (!s.rst_n) begin
        board.check(!in_reset || !s.wr_valid, "fill: wr_valid high in reset");
        board.check(!in_reset || !s.drop_event, "fill: drop_event high in reset");
        reset();
        in_reset = 1;
        return;
      end
      in_reset   = 0;

      clear_now  = s.fence_clear || (s.tc_disable && !tc_disable_last);
      killed_now = 0;
      drop_now   = s.drop_event;
      expire_phantoms();

      // write handshake
      if (s.wr_valid && s.wr_ready)
        handshake(s.wr_line, s.kill_valid, s.kill_set, s.kill_way, clear_now);

      // The line ended inside its own group in the last cycle is queued now. No line is
      // queued in a be_flush cycle or in the repair cycle after it, and the held line then
      // meets the repair like an open one.
      push_why = "scan";
      // The unit was seen to hold a line closed before an exception lane until the scan of the
      // next group, rather than queue it in the next cycle. Only the strict mode requires the
      // next cycle; otherwise the held line meets repairs and kills like any held line.
      if (pend_valid && pend_why == "pend_exception" && scan_group == null && !strict_exception &&
          !(s.be_flush || (s.rep_valid && s.rep_back))) begin
        if (!pend_deferred) board.bump("exception_line_held");
        pend_deferred = 1;
      end else if (pend_valid && !(s.be_flush || (s.rep_valid && s.rep_back))) begin
        push_why = pend_why;
        end_line = pend_line;
        end_id = pend_id;
        end_valid = 1;
        end_optional = pend_optional;
        // A held line then also meets the context rule of an open line, and drop_event tells
        // whether it was dropped.
        if (pend_deferred && s.ctx != pend_line.ctx) begin
          board.bump("exception_line_held_past_ctx_change");
          if (s.drop_event) begin
            end_valid = 0;
            allow_drop(0);
          end
        end
        pend_deferred = 0;
        pend_valid = 0;
      end

      // scan; a clear makes the registered group unfit
      if (scan_group != null && clear_now) scan_group.unfit = 1;
      old_open = open;
      old_id   = open_id;
      if (scan_group != null) begin
        if (s.be_flush || (s.rep_valid && s.rep_back)) begin
          board.bump("group_younger_than_redirect");
        end else if (s.tc_disable || tc_disable_last) begin
          follow = 0;
        end else if (end_valid) begin
          // a held second line means no line is open, so this scan only starts lines
          line_t l2;
          int id2;
          bit v2 = 0;
          bit o2 = 0;
          scan(scan_group, s.ctx, s.kill_valid, s.kill_set, s.kill_way, l2, id2, v2, o2);
          if (v2) board.fail("fill model: two lines queued in one cycle");
        end else begin
          scan(scan_group, s.ctx, s.kill_valid, s.kill_set, s.kill_way, end_line, end_id, end_valid,
               end_optional);
        end
      end

      // kills
      if (s.kill_valid) begin
        if (old_open) begin
          bit hit = 0;
          // the line that was open before the scan is identified by its id
          if (end_valid && end_id == old_id && records_src(end_line, s.kill_set, s.kill_way)) begin
            end_valid = 0;
            hit = 1;
          end else if (open && open_id == old_id && open_records(s.kill_set, s.kill_way)) begin
            open = 0;
            follow = 0;
            hit = 1;
          end
          if (hit) begin
            board.bump("open_line_killed");
            allow_drop(1);
          end
        end
        if (end_valid && records_src(end_line, s.kill_set, s.kill_way)) begin
          end_valid = 0;
          allow_drop(1);
        end
        if (pend_valid && records_src(pend_line, s.kill_set, s.kill_way)) begin
          pend_valid = 0;
          allow_drop(1);
        end
        if (open && open_records(s.kill_set, s.kill_way)) drop_open(1, "kill");
        kill_queued(s.kill_set, s.kill_way);
      end

      // clears
      if (clear_now || s.tc_disable) begin
        if (open || end_valid || pend_valid || queue.size() > 0) begin
          allow_drop(clear_now && (open || end_valid || pend_valid || queue.size() > 0));
          board.bump("clear_dropped_lines");
        end
        open = 0;
        follow = 0;
        end_valid = 0;
        pend_valid = 0;
        queue.delete();
      end

      // where the repairs land
      if (s.rep_valid && !s.rep_none) begin
        string kind = s.rep_back ? "back" : "decode";
        if (open && s.rep_seq >= open_uops[0].seq && s.rep_seq <= open_uops[$].seq) begin
          for (int i = 0; i < open_uops.size(); i++)
          if (open_uops[i].seq == s.rep_seq)
            board.bump($sformatf("cover_%s_repair_open_pos%0d", kind, i));
        end else if (open && s.rep_seq < open_uops[0].seq) begin
          board.bump({"cover_", kind, "_repair_before_open"});
        end
        if ((end_valid || board.cycle <= push_cycle + 2) && s.rep_seq <= (end_valid ?
            end_line.uops[end_line.len-1].seq : push_last_seq) && s.rep_seq >= (end_valid ?
            end_line.uops[0].seq : push_first_seq))
          board.bump({"cover_", kind, "_repair_completing_line"});
      end

      // repairs
      if (s.rep_valid && s.rep_back) begin
        if (pend_valid) begin
          uop_t last = pend_line.uops[pend_line.len-1];
          if (!s.rep_none && ((s.rep_idx == last.idx && s.rep_slot > last.slot) ||
                              (s.rep_trace && s.rep_seq > last.seq))) begin
            board.bump("repair_keeps_held_line");
          end else if (s.rep_none || s.rep_seq > last.seq) begin
            // The port rules leave these free, and the unit drops them.
            board.bump("repair_younger_held_line");
            pend_valid = 0;
            allow_drop(1);
          end else begin
            pend_valid = 0;
            board.bump("drop_held_repair");
            allow_drop(1);
          end
        end
        if (open) begin
          uop_t last = open_uops[$];
          if (!s.rep_none && s.rep_idx == last.idx && s.rep_slot > last.slot) begin
            board.bump("repair_keeps_line");
          end else if (!s.rep_none && s.rep_trace && s.rep_seq > last.seq) begin
            // a trace block delivered after the line lies after its last micro-op
            board.bump("repair_keeps_line_trace");
          end else if (s.rep_none || s.rep_seq > last.seq) begin
            // The port rules leave these free, and the unit drops them.
            board.bump(s.rep_none ? "repair_none_open" : "repair_younger_open");
            drop_open(1, "repair_free");
          end else begin
            drop_open(1, "repair");
          end
        end
        follow = 0;
      end else if (s.rep_valid && strict_decode && open && !s.rep_none &&
                   s.rep_seq <= open_uops[$].seq) begin
        drop_open(1, "decode_repair");
      end

      if (end_valid) push_line(end_line, end_id, end_optional);

      // drop_event
      if (s.drop_event || s.wr_abort) begin
        bit covered = s.wr_abort || board.cycle <= drop_allowed_until;
        for (int i = 0; i < drop_need_from.size(); i++) begin
          if (drop_need_from[i] <= board.cycle && board.cycle <= drop_need_to[i]) begin
            drop_need_from.delete(i);
            drop_need_to.delete(i);
            i--;
            covered = 1;
          end
        end
        board.check(covered, "fill: drop_event with no line dropped");
        board.check(!s.wr_abort || s.drop_event, "fill: wr_abort without drop_event");
      end
      for (int i = 0; i < drop_need_to.size(); i++) begin
        if (drop_need_to[i] < board.cycle) begin
          board.fail($sformatf(
                     "fill: no drop_event for the line dropped in cycle %0d", drop_need_from[i] + 1
                     ));
          drop_need_from.delete(i);
          drop_need_to.delete(i);
          i--;
        end
      end

      // a queued line is offered within a few cycles
      if (!s.wr_valid && queue.size() > 0 && board.cycle > queue[0].pushed + 1 &&
          !queue[0].optional && !queue[0].phantom && !queue[0].late_ok)
        offered_wait++;
      else offered_wait = 0;
      board.check(offered_wait <= 3, $sformatf(
                  "fill: %s queued in cycle %0d is not offered",
                  queue.size() > 0 ? line_str(
                      queue[0].line
                  ) : "",
                  queue.size() > 0 ? queue[0].pushed : 0
                  ));

      if (arriving != null && board.tracing()) begin
        string t = $sformatf(
            "group src %0d %0d/%0d unfit %0d gap %0d:",
            arriving.src_valid,
            arriving.src_set,
            arriving.src_way,
            arriving.unfit,
            arriving.gap
        );
        foreach (arriving.uops[i])
        t = {
          t,
          $sformatf(
              " [%0d %0d.%0d %h x%0d t%0d e%0d]",
              arriving.uops[i].seq,
              arriving.uops[i].idx,
              arriving.uops[i].slot,
              arriving.uops[i].pc,
              arriving.uops[i].xfer,
              arriving.uops[i].ptaken,
              arriving.uops[i].exc
          )
        };
        board.note(t);
      end
      if (board.tracing() && (s.rep_valid || s.be_flush || s.kill_valid || s.fence_clear ||
                              s.drop_event || s.wr_abort))
        board.note($sformatf(
                   "rep %0d back %0d none %0d idx %0d slot %0d seq %0d be %0d kill %0d %0d/%0d fence %0d drop %0d abort %0d open %0d",
                   s.rep_valid,
                   s.rep_back,
                   s.rep_none,
                   s.rep_idx,
                   s.rep_slot,
                   s.rep_seq,
                   s.be_flush,
                   s.kill_valid,
                   s.kill_set,
                   s.kill_way,
                   s.fence_clear,
                   s.drop_event,
                   s.wr_abort,
                   open
                   ));
      scan_group = arriving;
      if (arriving != null && s.kill_valid && arriving.src_valid &&
          arriving.src_set == s.kill_set && arriving.src_way == s.kill_way)
        arriving.kill_seen = 1;
      if (arriving != null && (clear_now || s.tc_disable)) arriving.unfit = 1;
      tc_disable_last = s.tc_disable;
      be_last = s.be_flush;
    endfunction

    // Lines still queued at the end of a run must have been written or dropped.
    function void finish();
      foreach (queue[i])
      if (!queue[i].optional && !queue[i].phantom)
        board.fail($sformatf("fill: %s was never written", line_str(queue[i].line)));
    endfunction
  endclass

  // TRACE-CACHE MODEL
  function automatic int first_one(logic [`LFE_TC_LINES-1:0] v);
    for (int i = 0; i < Lines; i++) if (v[i]) return i;
    return -1;
  endfunction

  // P1 outputs of one lookup
  typedef struct {
    bit hit;
    bit partial;
    int way;
    int set;
    int len;
    logic [3:0] path;
    logic [`LFE_XRECS*`LFE_XREC_W-1:0] xrec;
    logic [`LFE_XRECS*`LFE_VA_W-1:0] xret;
    logic [2:0] exit_kind;
    bit exit_taken;
    va_t exit_next;
    va_t exit_fall;
    logic [3:0] exit_end;
  } p1_res_t;

  typedef struct {
    bit rst_n;
    ctx_t ctx;
    bit tc_disable;
    bit fence_clear;
    bit lk_valid;
    bit lk_prio;
    bit adv;
    va_t lk_pc;
    bit lk_ready;
    logic [2:0] p1_pred;
    bit p1_hit;
    bit p1_partial;
    int p1_way;
    int p1_set;
    int p1_len;
    logic [3:0] p1_path;
    logic [`LFE_XRECS*`LFE_XREC_W-1:0] p1_xrec;
    logic [`LFE_XRECS*`LFE_VA_W-1:0] p1_xret;
    logic [2:0] p1_exit_kind;
    bit p1_exit_taken;
    va_t p1_exit_next;
    va_t p1_exit_fall;
    logic [3:0] p1_exit_end;
    bit lkb_valid;
    bit advb;
    va_t lkb_pc;
    logic [2:0] p1b_pred;
    p1_res_t p1b;
    bit rd_valid;
    int rd_set;
    int rd_way;
    name_t rd_name;
    bit rd_mark;
    bit rd_ok;
    logic [`LFE_TC_UOPS*`LFE_TCU_W-1:0] rd_uops;
    bit rdb_valid;
    int rdb_set;
    int rdb_way;
    name_t rdb_name;
    bit rdb_mark;
    bit rdb_ok;
    logic [`LFE_TC_UOPS*`LFE_TCU_W-1:0] rdb_uops;
    bit rd_conflict_event;
    bit wr_valid;
    bit wr_ready;
    tfl_t wr_line;
    bit wr_abort;
    bit sel_hold;
    bit kill_valid;
    int kill_set;
    int kill_way;
    logic [Lines-1:0] chg_vec;
    bit fill_event;
    bit kill_event;
  } cache_obs_t;

  typedef struct {
    va_t start;
    name_t name;
    ctx_t ctx;
    logic [3:0] path;
    int len;
    va_t next;
    txr_t txr[Records];
    int nsrc;
    int src_set[Sources];
    int src_way[Sources];
    tfl_t bits;
  } cline_t;

  function automatic cline_t unpack_line(tfl_t b);
    cline_t l;
    l.bits  = b;
    l.name  = b[`LFE_TFL_NAME_LSB+:`LFE_TC_NAME_W];
    l.start = {l.name[`LFE_VA_W-2:0], 1'b0};
    l.path  = l.name[`LFE_TC_NAME_W-1-:`LFE_TC_PATH_W];
    l.ctx   = b[`LFE_TFL_CTX_LSB+:`LFE_CTX_W];
    l.len   = int'(b[`LFE_TFL_LEN_LSB+:`LFE_TC_LEN_W]);
    l.next  = {b[`LFE_TFL_NEXT_LSB+:`LFE_VA_W-1], 1'b0};
    for (int r = 0; r < Records; r++) begin
      txr_bits_t t = b[`LFE_TFL_XR_LSB+r*`LFE_TXR_W+:`LFE_TXR_W];
      l.txr[r].valid = t[`LFE_TXR_VALID_BIT];
      l.txr[r].slot = int'(t[`LFE_TXR_SLOT_LSB+:`LFE_TC_SLOT_W]);
      l.txr[r].kind = t[`LFE_TXR_KIND_LSB+:`LFE_XFER_W];
      l.txr[r].taken = t[`LFE_TXR_TAKEN_BIT];
      l.txr[r].hbits = t[`LFE_TXR_HBITS_LSB+:`LFE_GHIST_BITS];
      l.txr[r].end_half = t[`LFE_TXR_END_LSB+:4];
      l.txr[r].target = {t[`LFE_TXR_TARGET_LSB+:`LFE_VA_W-1], 1'b0};
      l.txr[r].fall = {t[`LFE_TXR_FALL_LSB+:`LFE_VA_W-1], 1'b0};
    end
    l.nsrc = 0;
    for (int s = 0; s < Sources; s++) begin
      src_bits_t v = b[`LFE_TFL_SRC_LSB+s*`LFE_TC_SRC_W+:`LFE_TC_SRC_W];
      l.src_set[s] = int'(v[`LFE_IC_SET_W:1]);
      l.src_way[s] = int'(v[`LFE_TC_SRC_W-1-:`LFE_IC_WAY_W]);
      if (v[0]) l.nsrc = s + 1;
    end
    return l;
  endfunction

  function automatic int tc_set_of(va_t pc);
    return int'({26'd0, pc[6:1] ^ pc[12:7]});
  endfunction

  function automatic bit cline_src(cline_t l, int set, int way);
    for (int s = 0; s < l.nsrc; s++) if (l.src_set[s] == set && l.src_way[s] == way) return 1;
    return 0;
  endfunction

  // Expected P1 selection of one block.
  typedef struct {
    bit hit;
    bit partial;
    int way;
    int len;
    logic [3:0] path;
    xrec_bits_t xrec[Records];
    va_t xret[Records];
    logic [2:0] exit_kind;
    bit exit_taken;
    va_t exit_next;
    va_t exit_fall;
    logic [3:0] exit_end;
  } sel_t;

  function automatic sel_t select_line(cline_t l, int way, logic [2:0] pred, output int agree);
    sel_t s;
    int   nb = int'(l.path[3:2]);
    int   k = -1;
    int   exit_r = -1;
    int   branch = 0;
    s.hit  = 1;
    s.way  = way;
    s.path = l.path;
    for (int i = 0; i < nb; i++) begin
      if (l.path[i] != pred[i]) begin
        k = i;
        break;
      end
    end
    agree = (k < 0) ? nb : k;
    for (int r = 0; r < Records; r++) s.xrec[r] = '0;
    if (k < 0) begin
      s.partial = 0;
      s.len = l.len;
      for (int r = 0; r < Records; r++) begin
        if (l.txr[r].valid) begin
          xrec_bits_t x = '0;
          x[`LFE_XREC_VALID_BIT] = 1'b1;
          x[`LFE_XREC_POS_LSB+:`LFE_XREC_POS_W] = `LFE_XREC_POS_W'(l.txr[r].slot);
          x[`LFE_XREC_KIND_LSB+:`LFE_XFER_W] = l.txr[r].kind;
          x[`LFE_XREC_TAKEN_BIT] = l.txr[r].taken;
          x[`LFE_XREC_HBITS_LSB+:`LFE_GHIST_BITS] = l.txr[r].hbits;
          if (l.txr[r].slot == l.len - 1) begin
            exit_r = r;
            if (l.txr[r].kind == `LFE_XFER_COND) x[`LFE_XREC_TAKEN_BIT] = pred[nb];
          end
          s.xrec[r] = x;
        end
      end
      if (exit_r < 0) begin
        s.exit_kind  = `LFE_XFER_NONE;
        s.exit_taken = 0;
        s.exit_next  = l.next;
        s.exit_fall  = l.next;
        s.exit_end   = 4'd0;
      end else begin
        txr_t t = l.txr[exit_r];
        s.exit_kind  = t.kind;
        s.exit_taken = (t.kind == `LFE_XFER_COND) ? pred[nb] : 1'b1;
        s.exit_next  = s.exit_taken ? t.target : t.fall;
        s.exit_fall  = t.fall;
        s.exit_end   = t.end_half;
      end
    end else begin
      s.partial = 1;
      for (int r = 0; r < Records; r++) begin
        if (l.txr[r].valid) begin
          xrec_bits_t x = '0;
          bit is_branch_k = 0;
          x[`LFE_XREC_VALID_BIT] = 1'b1;
          x[`LFE_XREC_POS_LSB+:`LFE_XREC_POS_W] = `LFE_XREC_POS_W'(l.txr[r].slot);
          x[`LFE_XREC_KIND_LSB+:`LFE_XFER_W] = l.txr[r].kind;
          x[`LFE_XREC_TAKEN_BIT] = l.txr[r].taken;
          x[`LFE_XREC_HBITS_LSB+:`LFE_GHIST_BITS] = l.txr[r].hbits;
          if (l.txr[r].kind == `LFE_XFER_COND && l.txr[r].slot != l.len - 1) begin
            if (branch == k) begin
              is_branch_k = 1;
              x[`LFE_XREC_TAKEN_BIT] = pred[k];
              s.len = l.txr[r].slot + 1;
              s.exit_kind = `LFE_XFER_COND;
              s.exit_taken = pred[k];
              s.exit_next = pred[k] ? l.txr[r].target : l.txr[r].fall;
              s.exit_fall = '0;
              s.exit_end = 4'd0;
            end
            branch++;
          end
          s.xrec[r] = x;
          if (is_branch_k) break;
        end
      end
    end
    // a delivered call carries its return address
    for (int r = 0; r < Records; r++)
    s.xret[r] = (s.xrec[r][`LFE_XREC_VALID_BIT] && l.txr[r].kind == `LFE_XFER_CALL) ?
        l.txr[r].fall : '0;
    return s;
  endfunction

  typedef struct {
    bit valid;
    va_t pc;
    ctx_t ctx;
    longint cycle;
    bit computed;
    int id;
    int cand[$];
    int blind_way;  // way written in the lookup cycle, not read for it
    bit prio;
    bit in_run;  // missed for a miss run
  } lookup_t;

  class cache_model_c;
    board_c board;
    // line state
    bit valid[Lines];
    cline_t lines[Lines];
    bit has_data[Lines];
    cline_t data[Lines];  // last word written to the data array
    bit younger[Lines];
    int disagree[Lines];  // first P1 selections as a partial hit in a row
    int skip_clear[$];  // lines whose count started a miss run in this cycle
    int run_left;  // blocks that still miss in the run, the one in P0 included
    logic [6:0] tree[Sets];
    // writer
    int wstate;  // 0 idle, 1 tag write, 2 data
    cline_t wline;
    int wway;
    // lookup pipeline
    lookup_t p0;
    bit p1_valid;
    int p1_set;
    int p1_cand[$];
    cline_t p1_line[2];
    longint p1_first;
    bit p1_stale[2];
    // second lookup pipeline
    lookup_t p0b;
    bit p1b_valid;
    int p1b_set;
    int p1b_cand[$];
    cline_t p1b_line[2];
    longint p1b_first;
    bit p1b_stale[2];
    bit p1b_live;  // stale lines of P1B count until the next first-block advance
    longint use_cycle[$];  // hit uses of the tree, applied at the end of their cycle
    int use_set[$];
    int use_way[$];
    bit use_partial[$];
    int use_cand_0[$];  // lines of both candidates, -1 for none
    int use_cand_1[$];
    bit tc_disable_last;
    bit strict_read;  // the port rule for rd_ok only
    // previous read
    bit rd_last;
    int rd_line;
    name_t rd_name;
    bit rd_mark;
    bit rd_chg;
    bit rd_chg_contract;
    bit rd_valid_before;
    bit rd_has;
    cline_t rd_word;
    // previous second read
    bit rdb_last;
    int rdb_line;
    name_t rdb_name;
    bit rdb_mark;
    bit rdb_chg;
    bit rdb_valid_before;
    bit rdb_has;
    cline_t rdb_word;
    logic [Lines-1:0] chg_last;
    int written;
    bit in_reset;
    // write hold after a lookup with lk_prio
    bit hold;
    longint hold_from;
    longint hold_limit;
    int hold_id;
    bit hold_wait_adv;
    int hold_line;  // line selected in the held block's first P1 cycle, -1 before
    int next_id;
    int p1_id;

    function new(board_c board);
      this.board = board;
      reset();
    endfunction

    function void reset();
      for (int i = 0; i < Lines; i++) begin
        valid[i]    = 0;
        younger[i]  = 0;
        disagree[i] = 0;
      end
      for (int s = 0; s < Sets; s++) tree[s] = '0;
      wstate   = 0;
      p0.valid = 0;
      p1_valid = 0;
      p0b.valid = 0;
      p1b_valid = 0;
      p1b_live  = 0;
      rdb_last = 0;
      use_cycle.delete();
      use_set.delete();
      use_way.delete();
      use_partial.delete();
      use_cand_0.delete();
      use_cand_1.delete();
      rd_last = 0;
      tc_disable_last = 0;
      hold = 0;
      run_left = 0;
    endfunction

    function int any_valid_line(rng_c rng);
      int start = rng.below(Lines);
      for (int i = 0; i < Lines; i++) if (valid[(start+i)%Lines]) return (start + i) % Lines;
      return -1;
    endfunction

    function int tree_victim(int set);
      logic [6:0] b = tree[set];
      int half = int'(b[0]);
      bit low = b[0] ? b[2] : b[1];
      int pair = half * 2 + int'(low);
      return pair * 2 + int'(b[3+pair]);
    endfunction

    function void tree_use(int set, int way);
      int half = way / 4;
      int pair = way / 2;
      tree[set][0] = half == 0;
      tree[set][1+half] = pair % 2 == 0;
      tree[set][3+pair] = way % 2 == 0;
    endfunction

    function bit same_start(int line, cline_t l);
      return valid[line] && lines[line].start == l.start && lines[line].ctx == l.ctx;
    endfunction

    // The writer knows a start only by a fold of its tag and context, so two starts that fold
    // alike count as one when it chooses a way.
    function logic [FoldWidth-1:0] start_fold(cline_t l);
      logic [10*FoldWidth-1:0] bits = '0;
      logic [FoldWidth-1:0] f = '0;
      bits[`LFE_TC_TAG_W+`LFE_CTX_W-1:0] = {l.ctx, l.start[63:7]};
      for (int i = 0; i < 10; i++) f ^= bits[i*FoldWidth+:FoldWidth];
      return f;
    endfunction

    function bit fold_start(int line, cline_t l);
      return valid[line] && start_fold(lines[line]) == start_fold(l);
    endfunction

    function bit holds_name(cline_t l);
      int set = tc_set_of(l.start);
      for (int w = 0; w < Ways; w++)
      if (fold_start(set * Ways + w, l) && lines[set*Ways+w].path == l.path) return 1;
      return 0;
    endfunction

    function int choose_way(cline_t l);
      int set = tc_set_of(l.start);
      int same[$];
      int v;
      for (int w = 0; w < Ways; w++) begin
        int line = set * Ways + w;
        if (fold_start(line, l) && lines[line].path == l.path) return w;
      end
      for (int w = 0; w < Ways; w++) begin
        int line = set * Ways + w;
        if (fold_start(line, l)) same.push_back(w);
      end
      if (same.size() >= 2) begin
        foreach (same[i]) if (!younger[set*Ways+same[i]]) return same[i];
        return same[0];
      end
      for (int w = 0; w < Ways; w++) if (!valid[set*Ways+w]) return w;
      v = tree_victim(set);
      if (same.size() == 1 && same[0] == v) v = v ^ 1;
      return v;
    endfunction

    function int find_line(va_t pc, ctx_t ctx, ref int cand[$]);
      int set = tc_set_of(pc);
      cand.delete();
      for (int w = 0; w < Ways; w++) begin
        int line = set * Ways + w;
        if (valid[line] && lines[line].start == pc && lines[line].ctx == ctx) cand.push_back(line);
      end
      return cand.size();
    endfunction

    function sel_t expected_sel(logic [2:0] pred);
      return expected_sel_of(p1_cand, p1_line, pred);
    endfunction

    function sel_t expected_sel_of(int cand[$], cline_t cl[2], logic [2:0] pred);
      sel_t best;
      int   best_agree = -1;
      best.hit = 0;
      best.partial = 0;
      foreach (cand[i]) begin
        int   agree;
        sel_t s = select_line(cl[i], cand[i] % Ways, pred, agree);
        if (agree > best_agree || (agree == best_agree && s.len > best.len)) begin
          best = s;
          best_agree = agree;
        end
      end
      return best;
    endfunction

    // Where a partial hit's prefix ends against the embedded calls of its line: before the
    // call, at the branch the call leads to, or at a branch further on.
    function void note_partial_call(sel_t e, int cand[$], cline_t cl[2]);
      foreach (cand[i]) begin
        cline_t l = cl[i];
        if (cand[i] % Ways != e.way) continue;
        for (int r = 0; r < Records; r++) begin
          int call_slot = l.txr[r].slot;
          if (!(l.txr[r].valid && l.txr[r].kind == `LFE_XFER_CALL && call_slot != l.len - 1))
            continue;
          if (e.len - 1 < call_slot) board.bump("cover_partial_before_call");
          else if (e.len - 1 == call_slot + 1) board.bump("cover_partial_at_call");
          else board.bump("cover_partial_after_call");
        end
      end
    endfunction

    function void check_p1(cache_obs_t o);
      p1_res_t r;
      r.hit = o.p1_hit;
      r.partial = o.p1_partial;
      r.way = o.p1_way;
      r.set = o.p1_set;
      r.len = o.p1_len;
      r.path = o.p1_path;
      r.xrec = o.p1_xrec;
      r.xret = o.p1_xret;
      r.exit_kind = o.p1_exit_kind;
      r.exit_taken = o.p1_exit_taken;
      r.exit_next = o.p1_exit_next;
      r.exit_fall = o.p1_exit_fall;
      r.exit_end = o.p1_exit_end;
      check_sel(r, o.p1_pred, "P1", p1_set, p1_cand, p1_line, p1_first);
    endfunction

    function void check_sel(p1_res_t o, logic [2:0] pred, string stage, int set, int cand[$],
                            cline_t cl[2], longint first);
      sel_t e = expected_sel_of(cand, cl, pred);
      string where = $sformatf(
          "%s block 0x%016h (set %0d, candidates %0d, pred %b)",
          stage,
          cl[0].start,
          set,
          cand.size(),
          pred
      );
      board.check(o.hit == e.hit, $sformatf(
                  "tcache: hit %0d, expected %0d for %s", o.hit, e.hit, where));
      if (!(o.hit && e.hit)) begin
        board.check(!o.partial || o.hit, {"tcache: partial without hit in ", stage});
        return;
      end
      board.check(
          o.partial == e.partial && o.set == set && o.way == e.way &&
                  o.len == e.len && o.path == e.path,
          $sformatf(
          "tcache: %s selected partial %0d set %0d way %0d len %0d path %b, expected partial %0d set %0d way %0d len %0d path %b",
          where,
          o.partial,
          o.set,
          o.way,
          o.len,
          o.path,
          e.partial,
          set,
          e.way,
          e.len,
          e.path
          ));
      for (int r = 0; r < Records; r++) begin
        xrec_bits_t x = o.xrec[r*`LFE_XREC_W+:`LFE_XREC_W];
        if (e.xrec[r][`LFE_XREC_VALID_BIT])
          board.check(x === e.xrec[r], $sformatf(
                      "tcache: %s record %0d %h, expected %h", where, r, x, e.xrec[r]));
        else
          board.check(x[`LFE_XREC_VALID_BIT] == 1'b0, $sformatf(
                      "tcache: %s record %0d valid, expected none", where, r));
      end
      for (int r = 0; r < Records; r++) begin
        va_t ret = o.xret[r*`LFE_VA_W+:`LFE_VA_W];
        board.check(ret === e.xret[r], $sformatf(
                    "tcache: %s return address %0d %h, expected %h", where, r, ret, e.xret[r]));
        if (e.xret[r] != '0)
          board.bump(int'(e.xrec[r][`LFE_XREC_POS_LSB+:`LFE_XREC_POS_W]) + 1 == e.len ?
                     "p1_exit_call_return" : "p1_embedded_call_return");
      end
      board.check(o.exit_kind == e.exit_kind && o.exit_taken == e.exit_taken && (is_jalr_kind(
                  e.exit_kind
                  ) && e.exit_taken || o.exit_next == e.exit_next) &&
                      o.exit_fall == e.exit_fall && o.exit_end == e.exit_end,
                  $sformatf(
                  "tcache: %s exit kind %0d taken %0d next %h fall %h end %h, expected kind %0d taken %0d next %h fall %h end %h",
                  where,
                  o.exit_kind,
                  o.exit_taken,
                  o.exit_next,
                  o.exit_fall,
                  o.exit_end,
                  e.exit_kind,
                  e.exit_taken,
                  e.exit_next,
                  e.exit_fall,
                  e.exit_end
                  ));
      if (e.partial) begin
        board.bump(stage == "P1" ? "p1_partial_hits" : "p1b_partial_hits");
        if (board.cycle == first) note_partial_call(e, cand, cl);
      end else board.bump(stage == "P1" ? "p1_full_hits" : "p1b_full_hits");
    endfunction

    // One sampled cycle, with the changes applied at its edge.
    function void step(cache_obs_t o);
      logic [Lines-1:0] cleared = '0;
      logic [Lines-1:0] chg = '0;
      int tag_line = -1;
      bit cancel;
      bit rise = o.tc_disable && !tc_disable_last;
      bit fill_now = 0;
      bit abort_now = 0;
      bit take;
      bit busy = wstate != 0;
      int step_now;
      bit holding;
      bit hold_ends = 0;
      sel_t first_sel;

      if (!o.rst_n) begin
        board.check(!o.lk_ready && !o.wr_ready, "tcache: lk_ready or wr_ready high in reset");
        board.check(
            !in_reset || !(o.wr_abort || o.fill_event || o.kill_event),
            "tcache: an event in reset");
        board.check(!in_reset || !o.sel_hold, "tcache: sel_hold high in reset");
        reset();
        in_reset = 1;
        return;
      end
      in_reset = 0;

      // port rules: lookups are never refused
      holding  = hold && board.cycle >= hold_from;
      board.check(o.lk_ready, "tcache: lk_ready low outside reset");
      board.check(o.sel_hold == holding, $sformatf(
                  "tcache: sel_hold %0d, expected %0d (prioritised lookup in cycle %0d)",
                  o.sel_hold,
                  holding,
                  hold_from - 1
                  ));
      if (holding) board.bump("sel_hold_cycles");
      step_now = wstate;

      // P0 candidates are read from the valid bits of the first P0 cycle
      if (p0.valid && !p0.computed) begin
        int n = 0;
        if (!o.tc_disable) n = find_line(p0.pc, p0.ctx, p0.cand);
        else p0.cand.delete();
        board.check(n <= 2, $sformatf("tcache: %0d valid lines start at 0x%016h", n, p0.pc));
        p0.computed = 1;
        for (int i = 0; i < p0.cand.size(); i++) begin
          if (p0.cand[i] % Ways == p0.blind_way) begin
            p0.cand.delete(i);
            i--;
            board.bump("lookups_blind_way");
          end
        end
        // a line that kept disagreeing starts a run of MissRun blocks that miss, whatever
        // their start, counted as they advance to P1; the first lookup after a repair never
        // misses for it and ends the run
        skip_clear.delete();
        p0.in_run = 0;
        if (p0.prio) begin
          if (run_left > 0) board.bump("miss_run_ended_by_prio");
          run_left = 0;
        end else begin
          foreach (p0.cand[i]) begin
            if (disagree[p0.cand[i]] == DisagreeMax) skip_clear.push_back(p0.cand[i]);
          end
          if (skip_clear.size() > 0) begin
            run_left = MissRun;
            board.bump("lookups_second_path");
          end else if (run_left > 0 && p0.cand.size() > 0) begin
            board.bump("miss_run_later_hit_left_out");
          end
          if (run_left > 0) begin
            p0.cand.delete();
            p0.in_run = 1;
          end
        end
      end

      // The second lookup misses on a line whose count is full, without a run and without
      // clearing the count.
      if (p0b.valid && !p0b.computed) begin
        int n = 0;
        bit full = 0;
        if (!o.tc_disable) n = find_line(p0b.pc, p0b.ctx, p0b.cand);
        else p0b.cand.delete();
        p0b.computed = 1;
        for (int i = 0; i < p0b.cand.size(); i++) begin
          if (p0b.cand[i] % Ways == p0b.blind_way) begin
            p0b.cand.delete(i);
            i--;
            board.bump("lookupsb_blind_way");
          end
        end
        foreach (p0b.cand[i]) if (disagree[p0b.cand[i]] == DisagreeMax) full = 1;
        if (full) begin
          p0b.cand.delete();
          board.bump("lookupsb_full_count_missed");
        end
      end

      // P1B outputs, whose touches go before those of P1 because its block is older
      board.check(!o.rd_conflict_event, "tcache: rd_conflict_event, but no read waits");
      if (p1b_valid) begin
        p1_res_t r = o.p1b;
        check_sel(r, o.p1b_pred, "P1B", p1b_set, p1b_cand, p1b_line, p1b_first);
        if (board.cycle == p1b_first) begin
          sel_t sb = expected_sel_of(p1b_cand, p1b_line, o.p1b_pred);
          if (sb.hit) begin
            use_cycle.push_back(board.cycle + 1);
            use_set.push_back(p1b_set);
            use_way.push_back(sb.way);
            use_partial.push_back(sb.partial);
            use_cand_0.push_back(p1b_cand.size() > 0 ? p1b_cand[0] : -1);
            use_cand_1.push_back(p1b_cand.size() > 1 ? p1b_cand[1] : -1);
          end
        end
      end else begin
        board.check(!o.p1b.hit, "tcache: p1b_hit with no block in P1B");
      end

      // P1 outputs and events
      if (p1_valid) begin
        check_p1(o);
        if (board.cycle == p1_first) begin
          first_sel = expected_sel(o.p1_pred);
          if (hold && p1_id == hold_id) begin
            if (!first_sel.hit) begin
              hold_ends = 1;
              board.bump("sel_hold_ends_at_miss");
            end else hold_line = p1_set * Ways + first_sel.way;
          end
          if (first_sel.hit) begin
            use_cycle.push_back(board.cycle + 1);
            use_set.push_back(p1_set);
            use_way.push_back(first_sel.way);
            use_partial.push_back(first_sel.partial);
            use_cand_0.push_back(p1_cand.size() > 0 ? p1_cand[0] : -1);
            use_cand_1.push_back(p1_cand.size() > 1 ? p1_cand[1] : -1);
          end
        end
      end else begin
        board.check(!o.p1_hit, "tcache: p1_hit with no block in P1");
      end

      if (holding && !hold_ends) begin
        if ((hold_line >= 0 && o.rd_valid && o.rd_set * Ways + o.rd_way == hold_line) ||
            (hold_line >= 0 && o.rdb_valid && o.rdb_set * Ways + o.rdb_way == hold_line)) begin
          hold_ends = 1;
          board.bump("sel_hold_ends_at_read");
        end else if (board.cycle >= hold_limit) begin
          hold_ends = 1;
          board.bump("sel_hold_ends_at_limit");
        end
      end

      // stale candidates of the block in P1
      if (p1_valid)
        for (int i = 0; i < p1_cand.size(); i++) if (p1_stale[i]) chg[p1_cand[i]] = 1'b1;
      if (p1b_valid && p1b_live)
        for (int i = 0; i < p1b_cand.size(); i++) if (p1b_stale[i]) chg[p1b_cand[i]] = 1'b1;

      // writer
      cancel = o.fence_clear || rise;
      take   = o.wr_valid && o.wr_ready;
      if (wstate != 0) begin
        bit src_kill = o.kill_valid && cline_src(wline, o.kill_set, o.kill_way);
        bit port_free = !(o.lk_valid && o.lk_prio) && !holding;
        case (wstate)
          1: begin
            if (!port_free) begin
              if (cancel || src_kill) abort_now = 1;
            end else if (holds_name(wline)) begin
              // the set already holds this name, and the line is not written again
              if (cancel || src_kill) abort_now = 1;
              else begin
                wstate = 0;
                board.bump("lines_already_held");
              end
            end else begin
              wway = choose_way(wline);
              tag_line = tc_set_of(wline.start) * Ways + wway;
              if (o.lk_valid) board.bump("tag_write_beside_lookup");
              if (o.lk_valid && o.lkb_valid) board.bump("tag_write_beside_two_lookups");
              // the tag write makes its line the younger of the lines with its start
              for (int w = 0; w < Ways; w++) begin
                int other = tc_set_of(wline.start) * Ways + w;
                if (w != wway && fold_start(other, wline)) younger[other] = 0;
              end
              younger[tag_line] = 1;
              if (board.tracing()) begin
                string v = "";
                for (int w = 0; w < Ways; w++)
                v = {
                  v,
                  $sformatf(
                      " %0d:%0d%s%s",
                      w,
                      valid[tag_line/Ways*Ways+w],
                      same_start(
                          tag_line / Ways * Ways + w, wline
                      ) ? "s" : "",
                      younger[tag_line/Ways*Ways+w] ? "y" : ""
                  )
                };
                board.note($sformatf(
                           "tag write set %0d way %0d start %h path %b tree %b ways%s",
                           tag_line / Ways,
                           wway,
                           wline.start,
                           wline.path,
                           tree[tag_line/Ways],
                           v
                           ));
              end
              if (cancel || src_kill) abort_now = 1;
              else wstate = 2;
            end
          end
          default: begin
            if (cancel || src_kill) abort_now = 1;
            else if (!o.rd_valid && !o.rdb_valid) begin
              int line = tc_set_of(wline.start) * Ways + wway;
              data[line] = wline;
              has_data[line] = 1;
              if (!o.kill_valid) fill_now = 1;
            end
          end
        endcase
        if (abort_now) begin
          wstate = 0;
          board.bump("writes_aborted");
        end
      end
      // in a cancel cycle the writer may already take the next line
      board.check(o.wr_ready == (!busy || o.tc_disable) || abort_now, $sformatf(
                  "tcache: wr_ready %0d with the writer in step %0d and tc_disable %0d",
                  o.wr_ready,
                  step_now,
                  o.tc_disable
                  ));
      board.check(o.wr_abort == abort_now, $sformatf(
                  "tcache: wr_abort %0d, expected %0d", o.wr_abort, abort_now));
      board.check(o.fill_event == fill_now, $sformatf(
                  "tcache: fill_event %0d, expected %0d", o.fill_event, fill_now));
      if (take) begin
        cline_t l = unpack_line(o.wr_line);
        if (o.tc_disable || o.fence_clear || rise || (o.kill_valid && cline_src(
                l, o.kill_set, o.kill_way
            ))) begin
          board.bump("lines_refused");
        end else if (wstate != 0) begin
          board.fail("tcache: a line was taken while a write was in progress");
        end else begin
          wline  = l;
          wstate = 1;
          board.bump("lines_taken");
        end
      end

      // clears and kills at the edge
      for (int i = 0; i < Lines; i++) begin
        if (valid[i] && (cancel || (o.kill_valid && cline_src(lines[i], o.kill_set, o.kill_way))))
          cleared[i] = 1'b1;
        if (valid[i] && o.kill_valid && cline_src(lines[i], o.kill_set, o.kill_way))
          for (int r = 0; r < Records; r++)
          if (lines[i].txr[r].valid && lines[i].txr[r].kind == `LFE_XFER_CALL &&
              lines[i].txr[r].slot != lines[i].len - 1)
            board.bump("cover_kill_line_with_call");
      end
      if (tag_line >= 0) chg[tag_line] = 1'b1;
      chg |= cleared;
      begin
        bit killed_any = 0;
        for (int i = 0; i < Lines; i++)
        if (valid[i] && o.kill_valid && cline_src(lines[i], o.kill_set, o.kill_way)) killed_any = 1;
        // with a clear in the same cycle the lines may count as cleared rather than killed
        board.check(o.kill_event == killed_any || (cancel && killed_any), $sformatf(
                    "tcache: kill_event %0d, expected %0d", o.kill_event, killed_any));
      end
      board.check(o.chg_vec === chg, $sformatf(
                  "tcache: chg_vec differs from the model in %0d lines (first seen %0d, first expected %0d)",
                  $countones(
                      o.chg_vec ^ chg
                  ),
                  first_one(
                      o.chg_vec
                  ),
                  first_one(
                      chg
                  )
                  ));

      // fetch read of the previous cycle
      if (rd_last) begin
        bit want = valid[rd_line] && rd_has && rd_word.name == rd_name && !rd_mark && !rd_chg;
        bit contract = rd_valid_before && rd_has && rd_word.name == rd_name && !rd_mark;
        // ok in R+1 follows the valid bit after R's edge; the port rule names the bit in R
        board.check(o.rd_ok == want || (!strict_read && o.rd_ok == contract), $sformatf(
                    "tcache: rd_ok %0d for line %0d/%0d, expected %0d",
                    o.rd_ok,
                    rd_line / Ways,
                    rd_line % Ways,
                    want
                    ));
        if (o.rd_ok && rd_has) begin
          logic [`LFE_TC_UOPS*`LFE_TCU_W-1:0] w = rd_word.bits[`LFE_TFL_UOP_LSB+:
              `LFE_TC_UOPS*`LFE_TCU_W];
          board.check(o.rd_uops === w, $sformatf(
                      "tcache: rd_uops of line %0d/%0d differ from the line written there",
                      rd_line / Ways,
                      rd_line % Ways
                      ));
          board.bump("reads_ok");
        end else board.bump("reads_refused");
      end
      rd_last = 0;

      // second read of the previous cycle, on the second data copy
      if (rdb_last) begin
        bit want = valid[rdb_line] && rdb_has && rdb_word.name == rdb_name && !rdb_mark &&
            !rdb_chg;
        bit contract = rdb_valid_before && rdb_has && rdb_word.name == rdb_name && !rdb_mark;
        board.check(o.rdb_ok == want || (!strict_read && o.rdb_ok == contract), $sformatf(
                    "tcache: rdb_ok %0d for line %0d/%0d, expected %0d",
                    o.rdb_ok,
                    rdb_line / Ways,
                    rdb_line % Ways,
                    want
                    ));
        if (o.rdb_ok && rdb_has) begin
          logic [`LFE_TC_UOPS*`LFE_TCU_W-1:0] w = rdb_word.bits[`LFE_TFL_UOP_LSB+:
              `LFE_TC_UOPS*`LFE_TCU_W];
          board.check(o.rdb_uops === w, $sformatf(
                      "tcache: rdb_uops of line %0d/%0d differ from the line written there",
                      rdb_line / Ways,
                      rdb_line % Ways
                      ));
          board.bump("readsb_ok");
        end else board.bump("readsb_refused");
      end
      rdb_last = 0;

      // state at the edge
      if (fill_now) begin
        int line = tc_set_of(wline.start) * Ways + wway;
        valid[line] = 1;
        lines[line] = wline;
        wstate = 0;
        written++;
        board.bump("lines_filled");
      end
      while (use_cycle.size() > 0 && use_cycle[0] <= board.cycle) begin
        if (board.tracing())
          board.note($sformatf("hit use set %0d way %0d", use_set[0], use_way[0]));
        tree_use(use_set[0], use_way[0]);
        begin
          // a full hit clears the counts of both candidates, a partial hit raises its own
          int line = use_set[0] * Ways + use_way[0];
          if (use_partial[0]) begin
            if (disagree[line] < DisagreeMax) disagree[line]++;
          end else begin
            if (use_cand_0[0] >= 0) disagree[use_cand_0[0]] = 0;
            if (use_cand_1[0] >= 0) disagree[use_cand_1[0]] = 0;
            // and makes its line the younger of the two, after any tag write of the cycle
            if (use_cand_0[0] >= 0 && use_cand_1[0] >= 0) begin
              younger[use_cand_0[0]] = use_cand_0[0] == line;
              younger[use_cand_1[0]] = use_cand_1[0] == line;
            end
          end
        end
        void'(use_cand_0.pop_front());
        void'(use_cand_1.pop_front());
        void'(use_cycle.pop_front());
        void'(use_set.pop_front());
        void'(use_way.pop_front());
        void'(use_partial.pop_front());
      end
      foreach (skip_clear[i]) disagree[skip_clear[i]] = 0;
      skip_clear.delete();
      if (tag_line >= 0) begin
        valid[tag_line] = 0;
        disagree[tag_line] = 0;
        tree_use(tag_line / Ways, tag_line % Ways);
      end
      for (int i = 0; i < Lines; i++) if (cleared[i]) valid[i] = 0;

      // reads: the line's state in R
      if (o.rd_valid) begin
        rd_last = 1;
        rd_line = o.rd_set * Ways + o.rd_way;
        rd_name = o.rd_name;
        rd_mark = o.rd_mark;
        rd_chg = chg[rd_line];
        rd_has = has_data[rd_line];
        rd_word = data[rd_line];
        rd_valid_before = valid[rd_line] || cleared[rd_line] || tag_line == rd_line;
      end
      if (o.rdb_valid) begin
        rdb_last = 1;
        rdb_line = o.rdb_set * Ways + o.rdb_way;
        rdb_name = o.rdb_name;
        rdb_mark = o.rdb_mark;
        rdb_chg = chg[rdb_line];
        rdb_has = has_data[rdb_line];
        rdb_word = data[rdb_line];
        rdb_valid_before = valid[rdb_line] || cleared[rdb_line] || tag_line == rdb_line;
      end

      // candidates changed from P0 to the adv cycle are dropped; in P1 they turn stale
      if (p0.valid && p0.computed) begin
        for (int i = 0; i < p0.cand.size(); i++) begin
          if (chg[p0.cand[i]] && (cleared[p0.cand[i]] || tag_line == p0.cand[i])) begin
            p0.cand.delete(i);
            i--;
          end
        end
      end
      if (p1_valid) begin
        for (int i = 0; i < p1_cand.size(); i++)
        if (cleared[p1_cand[i]] || tag_line == p1_cand[i]) p1_stale[i] = 1;
      end
      if (p0b.valid && p0b.computed) begin
        for (int i = 0; i < p0b.cand.size(); i++) begin
          if (chg[p0b.cand[i]] && (cleared[p0b.cand[i]] || tag_line == p0b.cand[i])) begin
            p0b.cand.delete(i);
            i--;
          end
        end
      end
      if (p1b_valid) begin
        for (int i = 0; i < p1b_cand.size(); i++)
        if (cleared[p1b_cand[i]] || tag_line == p1b_cand[i]) p1b_stale[i] = 1;
      end
      if (o.advb) p1b_live = 1;
      else if (o.adv) p1b_live = 0;
      if (o.advb && p0b.valid) begin
        p1b_valid = 1;
        p1b_set   = tc_set_of(p0b.pc);
        p1b_cand  = p0b.cand;
        foreach (p1b_cand[i]) begin
          p1b_line[i]  = lines[p1b_cand[i]];
          p1b_stale[i] = 0;
        end
        if (p1b_cand.size() == 0) p1b_line[0].start = p0b.pc;
        p1b_first = board.cycle + 1;
        p0b.valid = 0;
        board.bump(p1b_cand.size() > 0 ? "lookupsb_with_candidates" : "lookupsb_missed");
      end
      if (o.lkb_valid && o.lk_ready) begin
        p0b.valid = 1;
        p0b.pc = o.lkb_pc;
        p0b.ctx = o.ctx;
        p0b.cycle = board.cycle;
        p0b.computed = 0;
        p0b.blind_way = tag_line >= 0 ? tag_line % Ways : -1;
        p0b.prio = 0;
        board.bump("lookupsb");
      end
      if (o.adv && p0.valid) begin
        if (p0.in_run && run_left > 0) run_left--;
        p1_valid = 1;
        p1_set   = tc_set_of(p0.pc);
        p1_cand  = p0.cand;
        foreach (p1_cand[i]) begin
          p1_line[i]  = lines[p1_cand[i]];
          p1_stale[i] = 0;
        end
        if (p1_cand.size() == 0) p1_line[0].start = p0.pc;
        p1_first = board.cycle + 1;
        p1_id = p0.id;
        // The unit cannot see a squash of P0, so the held block is the next one to advance.
        if (hold && hold_wait_adv) begin
          hold_id = p0.id;
          hold_wait_adv = 0;
        end
        p0.valid = 0;
        board.bump(p1_cand.size() > 0 ? "lookups_with_candidates" : "lookups_missed");
      end
      if (o.lk_valid && o.lk_ready) begin
        p0.valid = 1;
        p0.pc = o.lk_pc;
        p0.ctx = o.ctx;
        p0.cycle = board.cycle;
        p0.computed = 0;
        p0.blind_way = tag_line >= 0 ? tag_line % Ways : -1;
        p0.prio = o.lk_prio;
        p0.id = ++next_id;
        board.bump("lookups");
        if (o.lk_prio) begin
          board.bump("lookups_prio");
          hold = 1;
          hold_from = board.cycle + 1;
          hold_limit = board.cycle + 8;
          hold_id = p0.id;
          hold_wait_adv = 1;
          hold_line = -1;
          hold_ends = 0;
        end
      end
      if (o.lk_valid && !o.lk_ready) board.fail("tcache: lk_valid with lk_ready low");
      if (board.tracing())
        board.note($sformatf(
                   "lk %0d prio %0d ready %0d adv %0d p0 %0d p1 %0d id %0d/%0d hold %0d ends %0d line %0d rd %0d %0d/%0d p1_hit %0d writer %0d",
                   o.lk_valid,
                   o.lk_prio,
                   o.lk_ready,
                   o.adv,
                   p0.valid,
                   p1_valid,
                   p1_id,
                   hold_id,
                   holding,
                   hold_ends,
                   hold_line,
                   o.rd_valid,
                   o.rd_set,
                   o.rd_way,
                   o.p1_hit,
                   wstate
                   ));
      if (hold_ends && !(o.lk_valid && o.lk_ready && o.lk_prio)) hold = 0;
      chg_last = chg;
      tc_disable_last = o.tc_disable;
    endfunction
  endclass

endpackage
