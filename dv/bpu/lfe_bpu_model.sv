`include "lfe_defs.vh"

package lfe_bpu_model_pkg;

  localparam int HistW = 320;  // newest bits kept by the models, bit 0 the newest
  localparam int FoldHistW = 256;  // history seen by the longest table
  localparam int RasSlots = 32;
  localparam int RasDepthMax = 63;
  localparam int StackMax = 256;

  typedef logic [`LFE_VA_W-1:0] va_t;
  typedef logic [`LFE_BLK_W-1:0] blk_t;
  typedef logic [`LFE_XFER_W-1:0] kind_t;
  typedef logic [`LFE_HOFF_W-1:0] hoff_t;
  typedef logic [HistW-1:0] hist_t;

  // return-stack actions
  localparam logic [1:0] RasNone = 2'd0;
  localparam logic [1:0] RasPush = 2'd1;
  localparam logic [1:0] RasPop = 2'd2;
  localparam logic [1:0] RasPopPush = 2'd3;

  // SMALL FUNCTIONS
  function automatic va_t window_of(va_t pc);
    return {pc[`LFE_VA_W-1:`LFE_WIN_OFF_W], {`LFE_WIN_OFF_W{1'b0}}};
  endfunction

  function automatic logic [1:0] pair_of(va_t end_addr, va_t target);
    return end_addr[2:1] ^ end_addr[4:3] ^ target[2:1] ^ target[4:3];
  endfunction

  // h[0] is appended first, so the newest bit is h[1]
  function automatic hist_t append(hist_t hist, logic [1:0] pair);
    return {hist[HistW-3:0], pair[0], pair[1]};
  endfunction

  function automatic logic [1:0] ras_action(kind_t kind);
    case (kind)
      `LFE_XFER_CALL, `LFE_XFER_ICALL: return RasPush;
      `LFE_XFER_RET: return RasPop;
      `LFE_XFER_CORET: return RasPopPush;
      default: return RasNone;
    endcase
  endfunction

  function automatic bit is_jalr_kind(kind_t kind);
    return kind == `LFE_XFER_JALR || kind == `LFE_XFER_ICALL || kind == `LFE_XFER_RET ||
        kind == `LFE_XFER_CORET;
  endfunction

  function automatic bit is_transfer(kind_t kind);
    return kind != `LFE_XFER_NONE;
  endfunction

  function automatic string kind_name(kind_t kind);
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

  // BLOCK FIELDS
  function automatic va_t blk_start(blk_t blk);
    return blk[`LFE_BLK_START_LSB+:`LFE_VA_W];
  endfunction

  function automatic va_t blk_next(blk_t blk);
    return blk[`LFE_BLK_NEXT_LSB+:`LFE_VA_W];
  endfunction

  function automatic hoff_t blk_end(blk_t blk);
    return blk[`LFE_BLK_END_LSB+:`LFE_HOFF_W];
  endfunction

  function automatic logic blk_taken(blk_t blk);
    return blk[`LFE_BLK_TAKEN_BIT];
  endfunction

  function automatic kind_t blk_kind(blk_t blk);
    return blk[`LFE_BLK_KIND_LSB+:`LFE_XFER_W];
  endfunction

  function automatic logic [`LFE_GHIST_PTR_W-1:0] blk_hptr(blk_t blk);
    return blk[`LFE_BLK_HPTR_LSB+:`LFE_GHIST_PTR_W];
  endfunction

  function automatic int blk_hcnt(blk_t blk);
    return int'(blk[`LFE_BLK_HCNT_LSB+:`LFE_BLK_HCNT_W]);
  endfunction

  function automatic logic [`LFE_BLK_HBITS_W-1:0] blk_hbits(blk_t blk);
    return blk[`LFE_BLK_HBITS_LSB+:`LFE_BLK_HBITS_W];
  endfunction

  function automatic logic [`LFE_FOLD_W-1:0] blk_fold(blk_t blk);
    return blk[`LFE_BLK_FOLD_LSB+:`LFE_FOLD_W];
  endfunction

  function automatic logic [`LFE_XREC_W-1:0] blk_xrec(blk_t blk, int r);
    return blk[`LFE_BLK_XREC_LSB+r*`LFE_XREC_W+:`LFE_XREC_W];
  endfunction

  function automatic va_t blk_end_addr(blk_t blk);
    return window_of(blk_start(blk)) + va_t'({blk_end(blk), 1'b0});
  endfunction

  function automatic string describe(blk_t blk);
    string text = $sformatf(
        "start %h end %0d taken %0d kind %s next %h hptr %0d hcnt %0d hbits %b",
        blk_start(
            blk
        ),
        blk_end(
            blk
        ),
        blk_taken(
            blk
        ),
        kind_name(
            blk_kind(blk)
        ),
        blk_next(
            blk
        ),
        blk_hptr(
            blk
        ),
        blk_hcnt(
            blk
        ),
        blk_hbits(
            blk
        )
    );
    if (blk[`LFE_BLK_TRACE_BIT]) begin
      text = {
        text,
        $sformatf(
            " trace len %0d path %b partial %0d",
            blk[`LFE_BLK_TLEN_LSB+:`LFE_TC_LEN_W],
            blk[`LFE_BLK_TPATH_LSB+:`LFE_TC_PATH_W],
            blk[`LFE_BLK_TPARTIAL_BIT]
        )
      };
    end
    for (int r = 0; r < `LFE_XRECS; r++) begin
      logic [`LFE_XREC_W-1:0] rec = blk_xrec(blk, r);
      if (rec[`LFE_XREC_VALID_BIT]) begin
        text = {
          text,
          $sformatf(
              " xrec%0d{pos %0d %s t%0d h%b}",
              r,
              rec[`LFE_XREC_POS_LSB+:`LFE_XREC_POS_W],
              kind_name(
                  rec[`LFE_XREC_KIND_LSB+:`LFE_XFER_W]
              ),
              rec[`LFE_XREC_TAKEN_BIT],
              rec[`LFE_XREC_HBITS_LSB+:2]
          )
        };
      end
    end
    return text;
  endfunction

  // ARCHITECTURAL AND SPECULATIVE STATE
  // The history, the 32-entry circular return stack with its depth count, and (for the
  // correct path only) the program's own call stack and next PC.
  class lfe_bpu_state;
    hist_t hist;
    va_t ras[RasSlots];
    int depth;
    va_t stack[$];
    va_t next_pc;
    int pushes;  // pushes since reset, for the buffer-wrap cover
    int written_at[RasSlots];  // depth at which each slot was last pushed, for covers

    function new();
      clear();
    endfunction

    function void clear();
      hist = '0;
      foreach (ras[i]) ras[i] = '0;
      depth = 0;
      stack.delete();
      next_pc = '0;
      pushes  = 0;
      foreach (written_at[i]) written_at[i] = -1;
    endfunction

    function lfe_bpu_state copy();
      lfe_bpu_state c = new();
      c.hist = hist;
      c.ras = ras;
      c.depth = depth;
      c.stack = stack;
      c.next_pc = next_pc;
      c.pushes = pushes;
      c.written_at = written_at;
      return c;
    endfunction

    function void push(va_t addr);
      ras[depth%RasSlots] = {addr[`LFE_VA_W-1:1], 1'b0};
      written_at[depth%RasSlots] = depth;
      if (depth < RasDepthMax) depth++;
      pushes++;
    endfunction

    function void pop();
      if (depth > 0) depth--;
    endfunction

    // The top slot was last written by a push at another depth, so a chain deeper than 32
    // overwrote it.
    function bit top_overwritten();
      return depth > 0 && written_at[(depth-1)%RasSlots] != depth - 1;
    endfunction

    function va_t top();
      return depth > 0 ? ras[(depth-1)%RasSlots] : '0;
    endfunction

    function void act(logic [1:0] op, va_t addr);
      if (op == RasPop || op == RasPopPush) pop();
      if (op == RasPush || op == RasPopPush) push(addr);
    endfunction

    function void taken_transfer(va_t end_addr, va_t target);
      hist = append(hist, pair_of(end_addr, target));
    endfunction

    function logic [`LFE_GHIST_OBS_W-1:0] newest();
      return hist[`LFE_GHIST_OBS_W-1:0];
    endfunction
  endclass

  // SYNTHETIC PROGRAM
  typedef enum int {
    BehBiased,   // taken with per_mille
    BehLoop,     // taken trip-1 times, then not taken once
    BehPattern,  // periodic pattern
    BehGuard     // recursion guard: taken at the drawn depth
  } beh_e;

  typedef struct {
    beh_e kind;
    int per_mille;
    int trip;
    int count;
    logic [15:0] pattern;
    int period;
    int phase;
    int limit;
    bit last;  // latest outcome, for targets that follow it
  } cond_beh_t;

  typedef struct {
    va_t targets[4];
    int count;
    int mode;  // 0 random, 1 round robin, 2 mostly the first, 3 by branch outcomes
    int phase;
    int deps[2];  // mode 3: target index bit d is the latest outcome of branch deps[d]
  } ind_beh_t;

  typedef struct {
    int unsigned len;
    kind_t kind;
    va_t target;
    int beh;
  } instr_t;

  // one instruction before layout; target_kind 1 names a local index, 2 a function
  typedef struct {
    int func;
    int unsigned len;
    kind_t kind;
    int target_kind;
    int target_val;
    int alt[4];
    int alt_count;
    int beh;
  } proto_t;

  typedef enum int {
    ShapeRandom,
    ShapePeriod,    // one loop branch of fixed period
    ShapeIndirect,  // indirect jumps whose target follows the branches before them
    ShapePatterns,  // patterned branches whose patterns change with the phase
    ShapeSlots,     // a call, return or co-routine at every slot of a window
    ShapeLoops,     // counted loops whose lines end at their own start
    ShapeSites      // one long leaf called from two sites in turn
  } prog_shape_e;

  typedef struct {
    int funcs;
    int body_min;
    int body_max;
    int rvc_pct;
    int w_fill;
    int w_cond_fwd;
    int w_cond_back;
    int w_jal;
    int w_call;
    int w_icall;
    int w_jalr;
    int w_coret;
    int w_ret_mid;  // early return inside a body
    int biased_pct;  // share of conditionals that are strongly biased
    int bias_per_mille;
    int random_per_mille;
    bit recursion;
    int rec_calls;  // call sites of the recursive function in main
    int rec_min;
    int rec_max;
    int rec_list[$];
    int pad_max;
    va_t base;
    prog_shape_e shape;
    int sections;  // directed programs: repeated sections in main
    int line_pct;  // share of code starts that hold a trace line, 0 for none
    int first_cond_pct;  // share of functions that start with a forward branch
  } prog_cfg_t;

  // TRACE LINES
  typedef struct {
    va_t start;
    int len;
    va_t pc[`LFE_TC_UOPS];
    kind_t kind[`LFE_TC_UOPS];
    va_t next;  // after the last micro-op
    int records;
    int rec_slot[`LFE_XRECS];
    kind_t rec_kind[`LFE_XRECS];
    bit rec_taken[`LFE_XRECS];
    logic [1:0] rec_hbits[`LFE_XRECS];
    va_t rec_target[`LFE_XRECS];
    va_t rec_fall[`LFE_XRECS];
    int exit_rec;  // -1 when the last micro-op is no transfer
    int branch_rec[2];  // record of embedded branch k
    logic [`LFE_TC_PATH_W-1:0] path;
    logic [`LFE_TC_SET_W-1:0] set;
    logic [`LFE_TC_WAY_W-1:0] way;
  } tline_t;

  // selection for the block in P1, as the trace cache presents it
  typedef struct {
    bit hit;
    bit partial;
    va_t start;
    int len;
    int records;
    bit rec_taken[`LFE_XRECS];
    logic [`LFE_XRECS*`LFE_XREC_W-1:0] xrec;
    logic [`LFE_XRECS*`LFE_VA_W-1:0] xret;
    kind_t exit_kind;
    bit exit_taken;
    va_t exit_next;
    va_t exit_fall;
    logic [3:0] exit_end;
  } tsel_t;

  function automatic logic [`LFE_XREC_W-1:0] pack_xrec(int slot, kind_t kind, bit taken,
                                                        logic [1:0] hbits);
    logic [`LFE_XREC_W-1:0] rec = '0;
    rec[`LFE_XREC_VALID_BIT] = 1'b1;
    rec[`LFE_XREC_POS_LSB+:`LFE_XREC_POS_W] = `LFE_XREC_POS_W'(slot);
    rec[`LFE_XREC_KIND_LSB+:`LFE_XFER_W] = kind;
    rec[`LFE_XREC_TAKEN_BIT] = taken;
    rec[`LFE_XREC_HBITS_LSB+:2] = hbits;
    return rec;
  endfunction

  // Lines follow the end rules of a trace line with embedded calls. Full hits take the
  // conditional exit's direction from the prediction, and a partial hit ends at the first
  // embedded branch whose stored direction the prediction does not follow.
  function automatic tsel_t select_line(tline_t line, logic [`LFE_TAGE_SLOTS-1:0] pred);
    tsel_t sel;
    int branches = int'(line.path[3:2]);
    int diverge = -1;
    int last;
    sel = '{default: 0};
    sel.hit = 1'b1;
    sel.start = line.start;
    for (int k = 0; k < branches; k++) begin
      if (line.path[k] != pred[k]) begin
        diverge = k;
        break;
      end
    end
    for (int r = 0; r < line.records; r++) sel.rec_taken[r] = line.rec_taken[r];
    if (diverge >= 0) begin
      last = line.branch_rec[diverge];
      sel.partial = 1'b1;
      sel.len = line.rec_slot[last] + 1;
      sel.records = last + 1;
      sel.rec_taken[last] = pred[diverge];
      sel.exit_kind = `LFE_XFER_COND;
      sel.exit_taken = pred[diverge];
      sel.exit_next = pred[diverge] ? line.rec_target[last] : line.rec_fall[last];
    end else begin
      sel.len = line.len;
      sel.records = line.records;
      if (line.exit_rec < 0) begin
        sel.exit_kind = `LFE_XFER_NONE;
        sel.exit_next = line.next;
        sel.exit_fall = line.next;
      end else begin
        last = line.exit_rec;
        sel.exit_kind = line.rec_kind[last];
        if (sel.exit_kind == `LFE_XFER_COND) sel.rec_taken[last] = pred[branches];
        sel.exit_taken = sel.rec_taken[last];
        sel.exit_next = sel.exit_taken ? line.rec_target[last] : line.rec_fall[last];
        sel.exit_fall = line.rec_fall[last];
        sel.exit_end = line.rec_fall[last][4:1];
      end
    end
    for (int r = 0; r < sel.records; r++) begin
      sel.xrec[r*`LFE_XREC_W+:`LFE_XREC_W] = pack_xrec(
          line.rec_slot[r], line.rec_kind[r], sel.rec_taken[r], line.rec_hbits[r]);
      if (line.rec_kind[r] == `LFE_XFER_CALL) sel.xret[r*`LFE_VA_W+:`LFE_VA_W] = line.rec_fall[r];
    end
    return sel;
  endfunction

  class lfe_bpu_prog;
    instr_t code[va_t];
    tline_t lines[va_t];
    int line_pct;
    cond_beh_t conds[$];
    ind_beh_t inds[$];
    va_t entry;
    va_t func_start[$];
    int rec_pick;
    int line_funcs[$];  // functions whose start alone holds a line, when any are named
    bit line_start[va_t];
    bit gone[va_t];  // starts whose line the stand-in has evicted

    // The instruction at any PC. Off the laid-out code (wrong paths only) the front end
    // sees 16-bit non-transfers, so any PC decodes.
    function instr_t at(va_t pc);
      instr_t filler;
      if (code.exists(pc)) return code[pc];
      filler.len = 2;
      filler.kind = `LFE_XFER_NONE;
      filler.target = '0;
      filler.beh = -1;
      return filler;
    endfunction

    function int rnd(int low, int high);
      if (high <= low) return low;
      return low + int'($urandom_range(high - low, 0));
    endfunction

    function int unsigned pick_len(prog_cfg_t c);
      return (rnd(0, 99) < c.rvc_pct) ? 2 : 4;
    endfunction

    function cond_beh_t blank_cond();
      cond_beh_t b;
      b.kind = BehBiased;
      b.per_mille = 0;
      b.trip = 0;
      b.count = 0;
      b.pattern = '0;
      b.period = 1;
      b.phase = 0;
      b.limit = 0;
      b.last = 1'b0;
      return b;
    endfunction

    function ind_beh_t new_ind();
      ind_beh_t b;
      foreach (b.targets[i]) b.targets[i] = '0;
      b.count = 1;
      b.mode  = rnd(0, 2);
      b.phase = 0;
      b.deps  = '{0, 0};
      return b;
    endfunction

    function int new_cond(prog_cfg_t c, bit backward);
      cond_beh_t b = blank_cond();
      if (backward) begin
        b.kind = BehLoop;
        b.trip = rnd(2, 9);
      end else begin
        int r = rnd(0, 99);
        if (r < c.biased_pct) begin
          b.kind = BehBiased;
          b.per_mille = rnd(0, 1) != 0 ? c.bias_per_mille : 1000 - c.bias_per_mille;
        end else if (r < c.biased_pct + (100 - c.biased_pct) / 2) begin
          b.kind = BehPattern;
          b.period = rnd(2, 6);
          b.pattern = 16'($urandom);
        end else begin
          b.kind = BehBiased;
          b.per_mille = c.random_per_mille;
        end
      end
      conds.push_back(b);
      return conds.size() - 1;
    endfunction

    function void add(ref proto_t list[$], input int func, int unsigned len, kind_t kind,
                      int target_kind, int target_val, int beh);
      proto_t p;
      p = '{default: 0};
      p.func = func;
      p.len = len;
      p.kind = kind;
      p.target_kind = target_kind;
      p.target_val = target_val;
      p.beh = beh;
      list.push_back(p);
    endfunction

    // Local targets are indices in the function body. A call names a function.
    function void build_random(prog_cfg_t c, ref proto_t list[$], ref int first[$],
                               ref int count[$]);
      int rec_func;
      int total;
      int weights[9];

      rec_func = c.recursion ? c.funcs : -1;
      weights = '{
          c.w_fill,
          c.w_cond_fwd,
          c.w_cond_back,
          c.w_jal,
          c.w_call,
          c.w_icall,
          c.w_jalr,
          c.w_coret,
          c.w_ret_mid
      };
      total = 0;
      foreach (weights[i]) total += weights[i];

      for (int f = 0; f < c.funcs + (c.recursion ? 1 : 0); f++) begin
        int n;
        int base_index = list.size();
        first.push_back(base_index);
        if (f == rec_func) begin
          // RECURSIVE FUNCTION
          // fill, guard over the call, fill, call self, fill, label: fill, return
          int guard_at;
          cond_beh_t g = blank_cond();
          g.kind = BehGuard;
          conds.push_back(g);
          for (int k = rnd(0, 2); k > 0; k--) add(list, f, pick_len(c), `LFE_XFER_NONE, 0, 0, -1);
          guard_at = list.size();
          add(list, f, pick_len(c), `LFE_XFER_COND, 1, 0, conds.size() - 1);
          for (int k = rnd(0, 2); k > 0; k--) add(list, f, pick_len(c), `LFE_XFER_NONE, 0, 0, -1);
          add(list, f, pick_len(c), `LFE_XFER_CALL, 2, f, -1);
          for (int k = rnd(0, 2); k > 0; k--) add(list, f, pick_len(c), `LFE_XFER_NONE, 0, 0, -1);
          list[guard_at].target_val = list.size() - base_index;
          for (int k = rnd(0, 2); k > 0; k--) add(list, f, pick_len(c), `LFE_XFER_NONE, 0, 0, -1);
          add(list, f, pick_len(c), `LFE_XFER_RET, 0, 0, -1);
          count.push_back(list.size() - base_index);
          continue;
        end

        n = rnd(c.body_min, c.body_max);
        for (int i = 0; i < n; i++) begin
          int r = rnd(0, total - 1);
          int choice = 0;
          while (r >= weights[choice]) begin
            r -= weights[choice];
            choice++;
          end
          // draw only when asked, so that the other tests keep their programs
          if (i == 0 && f > 0 && c.first_cond_pct > 0 && rnd(0, 99) < c.first_cond_pct) choice = 1;
          case (choice)
            1: add(list, f, pick_len(c), `LFE_XFER_COND, 1, i + rnd(1, 6), new_cond(c, 0));
            2: begin
              if (i > 0)
                add(list, f, 4, `LFE_XFER_COND, 1, i - rnd(1, i < 8 ? i : 8), new_cond(c, 1));
              else add(list, f, pick_len(c), `LFE_XFER_NONE, 0, 0, -1);
            end
            3: add(list, f, pick_len(c), `LFE_XFER_JAL, 1, i + rnd(1, 4), -1);
            4: begin
              if (f + 1 < c.funcs)
                add(list, f, pick_len(c), `LFE_XFER_CALL, 2, rnd(f + 1, c.funcs - 1), -1);
              else add(list, f, pick_len(c), `LFE_XFER_NONE, 0, 0, -1);
            end
            5, 6: begin
              // indirect call to later functions, or a jump table to later local indices
              int k = rnd(2, 4);
              proto_t p;
              if (choice == 5 && f + 1 >= c.funcs) begin
                add(list, f, pick_len(c), `LFE_XFER_NONE, 0, 0, -1);
              end else begin
                p = '{default: 0};
                p.func = f;
                p.len = pick_len(c);
                p.kind = choice == 5 ? `LFE_XFER_ICALL : `LFE_XFER_JALR;
                p.target_kind = choice == 5 ? 2 : 1;
                p.alt_count = k;
                for (int a = 0; a < k; a++) begin
                  p.alt[a] = choice == 5 ? rnd(f + 1, c.funcs - 1) : i + rnd(1, 6);
                end
                p.beh = inds.size();
                inds.push_back(new_ind());
                list.push_back(p);
              end
            end
            7: add(list, f, pick_len(c), f == 0 ? `LFE_XFER_NONE : `LFE_XFER_CORET, 0, 0, -1);
            8: add(list, f, pick_len(c), f == 0 ? `LFE_XFER_NONE : `LFE_XFER_RET, 0, 0, -1);
            default: add(list, f, pick_len(c), `LFE_XFER_NONE, 0, 0, -1);
          endcase
        end

        // main calls the recursive function and loops back, the others return
        if (f == 0) begin
          for (int k = 0; k < c.rec_calls && c.recursion; k++) begin
            add(list, f, pick_len(c), `LFE_XFER_NONE, 0, 0, -1);
            add(list, f, pick_len(c), `LFE_XFER_CALL, 2, rec_func, -1);
          end
          add(list, f, pick_len(c), `LFE_XFER_JAL, 1, 0, -1);
        end else begin
          add(list, f, pick_len(c), `LFE_XFER_RET, 0, 0, -1);
        end
        count.push_back(list.size() - base_index);
      end

    endfunction

    // DIRECTED PROGRAMS
    // Main alone: fill, a backward branch to the start taken three times in four, fill and a
    // jump back to the start.
    function void build_period(prog_cfg_t c, int fill, ref proto_t list[$], ref int first[$],
                               ref int count[$]);
      cond_beh_t b = blank_cond();
      b.kind = BehLoop;
      b.trip = 4;
      conds.push_back(b);
      first.push_back(0);
      for (int k = 0; k < fill; k++) add(list, 0, pick_len(c), `LFE_XFER_NONE, 0, 0, -1);
      add(list, 0, 4, `LFE_XFER_COND, 1, 0, conds.size() - 1);
      add(list, 0, pick_len(c), `LFE_XFER_NONE, 0, 0, -1);
      add(list, 0, pick_len(c), `LFE_XFER_JAL, 1, 0, -1);
      count.push_back(list.size());
    endfunction

    // Each section of main: a fill, two forward branches of periods 2 and 3 that skip one
    // instruction each, and an indirect jump to one of four target regions chosen by their
    // latest outcomes. Every region jumps on to the next section.
    function void build_indirect(prog_cfg_t c, ref proto_t list[$], ref int first[$],
                                 ref int count[$]);
      int sections = c.sections > 0 ? c.sections : 4;
      int next_section;
      first.push_back(0);
      for (int s = 0; s < sections; s++) begin
        int base = list.size();
        int region_len[4];
        int region_at;
        proto_t p;
        int branch[2];
        for (int q = 0; q < 4; q++) region_len[q] = rnd(1, 2) + 1;
        next_section = base + 6 + region_len[0] + region_len[1] + region_len[2] + region_len[3];
        if (s == sections - 1) next_section = 0;
        add(list, 0, pick_len(c), `LFE_XFER_NONE, 0, 0, -1);
        for (int k = 0; k < 2; k++) begin
          cond_beh_t b = blank_cond();
          b.kind = BehPattern;
          b.period = k + 2;
          b.pattern = k == 0 ? 16'b01 : 16'b011;
          conds.push_back(b);
          branch[k] = conds.size() - 1;
          add(list, 0, pick_len(c), `LFE_XFER_COND, 1, list.size() + 2, branch[k]);
          add(list, 0, pick_len(c), `LFE_XFER_NONE, 0, 0, -1);
        end
        p = '{default: 0};
        p.func = 0;
        p.len = pick_len(c);
        p.kind = `LFE_XFER_JALR;
        p.target_kind = 1;
        p.alt_count = 4;
        region_at = base + 6;
        for (int q = 0; q < 4; q++) begin
          p.alt[q] = region_at;
          region_at += region_len[q];
        end
        p.beh = inds.size();
        inds.push_back(new_ind());
        inds[p.beh].mode = 3;
        inds[p.beh].deps = '{branch[0], branch[1]};
        list.push_back(p);
        for (int q = 0; q < 4; q++) begin
          for (int k = 1; k < region_len[q]; k++) add(list, 0, pick_len(c), `LFE_XFER_NONE, 0, 0, -1);
          add(list, 0, pick_len(c), `LFE_XFER_JAL, 1, next_section, -1);
        end
      end
      count.push_back(list.size());
    endfunction

    // Main alone: sections of a fill and a forward branch of period 2, 3 or 4 that skips one
    // instruction, then a jump back to the start.
    function void build_patterns(prog_cfg_t c, ref proto_t list[$], ref int first[$],
                                 ref int count[$]);
      int sections = c.sections > 0 ? c.sections : 6;
      first.push_back(0);
      for (int s = 0; s < sections; s++) begin
        cond_beh_t b = blank_cond();
        b.kind = BehPattern;
        b.period = 2 + s % 3;
        conds.push_back(b);
        new_pattern(conds.size() - 1);
        for (int k = rnd(1, 2); k > 0; k--) add(list, 0, pick_len(c), `LFE_XFER_NONE, 0, 0, -1);
        add(list, 0, pick_len(c), `LFE_XFER_COND, 1, list.size() + 2, conds.size() - 1);
        add(list, 0, pick_len(c), `LFE_XFER_NONE, 0, 0, -1);
      end
      add(list, 0, pick_len(c), `LFE_XFER_JAL, 1, 0, -1);
      count.push_back(list.size());
    endfunction

    // Main calls every function, slot by slot, and jumps back. A function of slot k holds k
    // fills and then its transfer, a call of the leaf, a return or a co-routine jump, so that
    // from a window-aligned start the transfer sits at slot k. Every instruction is 2 bytes and
    // every function 96, so with a window-aligned base and no padding each one starts a window.
    // Its last window is a jump to itself, so that fetch past a return that the BPU missed stays
    // there and does not find the next function's transfer before the correct path does. The
    // last three copies of the call family alone start a trace line.
    function void build_slots(ref proto_t list[$], ref int first[$], ref int count[$]);
      int func_len = 32;
      kind_t kinds[3] = '{`LFE_XFER_CALL, `LFE_XFER_RET, `LFE_XFER_CORET};
      int copies[3] = '{9, 3, 3};  // a spare return and co-routine at each slot
      int family_base[3];
      int funcs = 0;
      int leaf;
      int main_len;
      foreach (kinds[f]) begin
        family_base[f] = funcs + 1;
        funcs += 16 * copies[f];
      end
      leaf = funcs + 1;
      main_len = ((funcs + 1 + 15) / 16) * 16;

      first.push_back(0);
      for (int slot = 0; slot < 16; slot++) begin
        foreach (kinds[family]) begin
          for (int copy = 0; copy < copies[family]; copy++)
            add(list, 0, 2, `LFE_XFER_CALL, 2, family_base[family] + 16 * copy + slot, -1);
        end
      end
      while (list.size() < main_len - 1) add(list, 0, 2, `LFE_XFER_NONE, 0, 0, -1);
      add(list, 0, 2, `LFE_XFER_JAL, 1, 0, -1);
      count.push_back(list.size());

      for (int f = 1; f <= funcs; f++) begin
        int index = f - 1;
        int family = 0;
        int base = list.size();
        int slot;
        int copy;
        while (index >= 16 * copies[family]) begin
          index -= 16 * copies[family];
          family++;
        end
        slot = index % 16;
        copy = index / 16;
        first.push_back(base);
        for (int i = 0; i < func_len - 1; i++) begin
          if (i == slot) add(list, f, 2, kinds[family], 2, leaf, -1);
          else add(list, f, 2, `LFE_XFER_NONE, 0, 0, -1);
        end
        add(list, f, 2, `LFE_XFER_RET, 0, 0, -1);
        add(list, f, 2, `LFE_XFER_JAL, 1, func_len, -1);
        for (int i = 1; i < 16; i++) add(list, f, 2, `LFE_XFER_NONE, 0, 0, -1);
        count.push_back(list.size() - base);
        if (family == 0 && copy >= copies[0] - 3) line_funcs.push_back(f);
      end

      // leaf
      first.push_back(list.size());
      add(list, leaf, 2, `LFE_XFER_NONE, 0, 0, -1);
      add(list, leaf, 2, `LFE_XFER_RET, 0, 0, -1);
      count.push_back(2);
    endfunction

    // Main alone: counted loops of one or two fills and a backward branch, then a jump back to
    // the start. A one-fill body gives a line of three passes that ends at its own start, so
    // that the line pairs with itself.
    function void build_loops(prog_cfg_t c, ref proto_t list[$], ref int first[$],
                              ref int count[$]);
      int sections = c.sections > 0 ? c.sections : 3;
      first.push_back(0);
      for (int s = 0; s < sections; s++) begin
        int top = list.size();
        cond_beh_t b = blank_cond();
        b.kind = BehLoop;
        b.trip = rnd(20, 40);
        conds.push_back(b);
        for (int k = s % 2; k >= 0; k--) add(list, 0, pick_len(c), `LFE_XFER_NONE, 0, 0, -1);
        add(list, 0, 4, `LFE_XFER_COND, 1, top, conds.size() - 1);
      end
      add(list, 0, pick_len(c), `LFE_XFER_NONE, 0, 0, -1);
      add(list, 0, pick_len(c), `LFE_XFER_JAL, 1, 0, -1);
      count.push_back(list.size());
    endfunction

    // Main calls the leaf from two sites and jumps back. The leaf is longer than a line, so
    // its return is predicted from the return stack and goes to the two sites in turn. Runs of
    // fills between the calls give lines with no return-stack action, which can start pairs.
    function void build_sites(prog_cfg_t c, ref proto_t list[$], ref int first[$],
                              ref int count[$]);
      first.push_back(0);
      for (int k = 0; k < 10; k++) add(list, 0, pick_len(c), `LFE_XFER_NONE, 0, 0, -1);
      add(list, 0, pick_len(c), `LFE_XFER_CALL, 2, 1, -1);
      for (int k = 0; k < 12; k++) add(list, 0, pick_len(c), `LFE_XFER_NONE, 0, 0, -1);
      add(list, 0, pick_len(c), `LFE_XFER_CALL, 2, 1, -1);
      for (int k = 0; k < 10; k++) add(list, 0, pick_len(c), `LFE_XFER_NONE, 0, 0, -1);
      add(list, 0, pick_len(c), `LFE_XFER_JAL, 1, 0, -1);
      count.push_back(list.size());

      // leaf
      first.push_back(list.size());
      for (int k = 0; k < 10; k++) add(list, 1, pick_len(c), `LFE_XFER_NONE, 0, 0, -1);
      add(list, 1, pick_len(c), `LFE_XFER_RET, 0, 0, -1);
      count.push_back(11);
    endfunction

    // A pattern that is neither constant nor a copy of the one it replaces.
    function void new_pattern(int beh);
      logic [15:0] old = conds[beh].pattern;
      int period = conds[beh].period;
      logic [15:0] mask = 16'((1 << period) - 1);
      logic [15:0] pattern;
      do begin
        pattern = 16'($urandom) & mask;
      end while (pattern == '0 || pattern == mask || pattern == (old & mask));
      conds[beh].pattern = pattern;
      conds[beh].phase = 0;
    endfunction

    // Second learning phase: every patterned branch takes a new pattern.
    function void next_phase();
      foreach (conds[i]) if (conds[i].kind == BehPattern) new_pattern(i);
    endfunction

    function void build(prog_cfg_t c);
      proto_t list[$];
      int first[$];
      int count[$];
      int fill = 3;
      code.delete();
      conds.delete();
      inds.delete();
      func_start.delete();
      lines.delete();
      line_funcs.delete();
      line_start.delete();
      gone.delete();
      rec_pick = 0;
      line_pct = c.line_pct;
      case (c.shape)
        ShapePeriod: begin
          // The two taken transfers must append different pairs, or the history cannot tell
          // the loop's iterations apart.
          forever begin
            list.delete();
            first.delete();
            count.delete();
            conds.delete();
            build_period(c, fill, list, first, count);
            layout(c, list, first, count);
            if (pair_of(end_of(`LFE_XFER_COND), func_start[0]) !=
                pair_of(end_of(`LFE_XFER_JAL), func_start[0]))
              break;
            fill++;
          end
        end
        ShapeIndirect: begin
          build_indirect(c, list, first, count);
          layout(c, list, first, count);
        end
        ShapePatterns: begin
          build_patterns(c, list, first, count);
          layout(c, list, first, count);
        end
        ShapeLoops: begin
          build_loops(c, list, first, count);
          layout(c, list, first, count);
        end
        ShapeSites: begin
          build_sites(c, list, first, count);
          layout(c, list, first, count);
        end
        ShapeSlots: begin
          build_slots(list, first, count);
          layout(c, list, first, count);
          foreach (line_funcs[i]) line_start[func_start[line_funcs[i]]] = 1'b1;
        end
        default: begin
          build_random(c, list, first, count);
          layout(c, list, first, count);
        end
      endcase
    endfunction

    // end address of the first instruction of a kind
    function va_t end_of(kind_t kind);
      foreach (code[pc]) if (code[pc].kind == kind) return pc + va_t'(code[pc].len);
      return '0;
    endfunction

    function void layout(prog_cfg_t c, proto_t list[$], int first[$], int count[$]);
      va_t addr;
      va_t local_addr[$];
      code.delete();
      func_start.delete();

      // LAYOUT
      addr = c.base;
      for (int f = 0; f < first.size(); f++) begin
        addr += va_t'(2 * rnd(0, c.pad_max / 2));
        func_start.push_back(addr);
        for (int i = 0; i < count[f]; i++) begin
          local_addr.push_back(addr);
          addr += va_t'(list[first[f]+i].len);
        end
        local_addr.push_back(addr);  // one past the end, never a target
      end
      entry = func_start[0];

      // TARGETS
      for (int f = 0; f < first.size(); f++) begin
        // local_addr holds count + 1 addresses per function
        int lbase = first[f] + f;
        for (int i = 0; i < count[f]; i++) begin
          proto_t p = list[first[f]+i];
          instr_t ins;
          int local_target;
          ins.len = p.len;
          ins.kind = p.kind;
          ins.target = '0;
          ins.beh = p.beh;
          if (p.alt_count > 0) begin
            for (int a = 0; a < p.alt_count; a++) begin
              if (p.target_kind == 2) begin
                inds[p.beh].targets[a] = func_start[p.alt[a]];
              end else begin
                local_target = p.alt[a] < count[f] ? p.alt[a] : count[f] - 1;
                inds[p.beh].targets[a] = local_addr[lbase+local_target];
              end
            end
            inds[p.beh].count = p.alt_count;
          end else if (p.target_kind == 2) begin
            ins.target = func_start[p.target_val];
          end else if (p.target_kind == 1) begin
            local_target = p.target_val < count[f] ? p.target_val : count[f] - 1;
            ins.target   = local_addr[lbase+local_target];
          end
          code[local_addr[lbase+i]] = ins;
        end
      end
    endfunction

    // One correct-path execution: outcome, next PC and the call-stack effect.
    function void execute(va_t pc, lfe_bpu_state s, prog_cfg_t c, output bit taken,
                          output va_t next, output instr_t ins);
      va_t end_addr;
      ins = at(pc);
      end_addr = pc + va_t'(ins.len);
      taken = 1'b0;
      next = end_addr;
      case (ins.kind)
        `LFE_XFER_COND: begin
          taken = cond_outcome(ins.beh, s.stack.size(), c);
          if (taken) next = ins.target;
        end
        `LFE_XFER_JAL: begin
          taken = 1'b1;
          next  = ins.target;
        end
        `LFE_XFER_CALL: begin
          taken = 1'b1;
          next  = ins.target;
          call_push(s, end_addr);
        end
        `LFE_XFER_JALR: begin
          taken = 1'b1;
          next  = indirect(ins.beh);
        end
        `LFE_XFER_ICALL: begin
          taken = 1'b1;
          next  = indirect(ins.beh);
          call_push(s, end_addr);
        end
        `LFE_XFER_RET: begin
          taken = 1'b1;
          next  = call_pop(s);
        end
        `LFE_XFER_CORET: begin
          taken = 1'b1;
          next  = call_pop(s);
          call_push(s, end_addr);
        end
        default: ;
      endcase
    endfunction

    function void call_push(lfe_bpu_state s, va_t addr);
      s.stack.push_back(addr);
      if (s.stack.size() > StackMax) void'(s.stack.pop_front());
    endfunction

    // A return with nothing to return to goes back to the program entry.
    function va_t call_pop(lfe_bpu_state s);
      if (s.stack.size() == 0) return entry;
      return s.stack.pop_back();
    endfunction

    function bit cond_outcome(int beh, int depth, prog_cfg_t c);
      bit taken;
      case (conds[beh].kind)
        BehLoop: begin
          conds[beh].count++;
          taken = conds[beh].count < conds[beh].trip;
          if (!taken) conds[beh].count = 0;
        end
        BehPattern: begin
          taken = conds[beh].pattern[conds[beh].phase];
          conds[beh].phase = (conds[beh].phase + 1) % conds[beh].period;
        end
        BehGuard: begin
          // the depth limit is drawn again at the outermost level
          if (depth <= 1) begin
            if (c.rec_list.size() > 0) begin
              conds[beh].limit = c.rec_list[rec_pick%c.rec_list.size()];
              rec_pick++;
            end else begin
              conds[beh].limit = rnd(c.rec_min, c.rec_max);
            end
          end
          taken = depth >= conds[beh].limit;
        end
        default: taken = rnd(0, 999) < conds[beh].per_mille;
      endcase
      conds[beh].last = taken;
      return taken;
    endfunction

    function va_t indirect(int beh);
      int choice;
      case (inds[beh].mode)
        1: begin
          choice = inds[beh].phase;
          inds[beh].phase = (inds[beh].phase + 1) % inds[beh].count;
        end
        2: choice = rnd(0, 9) == 0 ? rnd(0, inds[beh].count - 1) : 0;
        3: choice = int'(conds[inds[beh].deps[0]].last) + 2 * int'(conds[inds[beh].deps[1]].last);
        default: choice = rnd(0, inds[beh].count - 1);
      endcase
      return inds[beh].targets[choice];
    endfunction

    // The direction a line records for a branch: the likely one, or a fixed draw per branch
    // when it has none.
    function bit stored_dir(va_t pc);
      int beh = code[pc].beh;
      case (conds[beh].kind)
        BehLoop: return 1'b1;
        BehPattern: return conds[beh].pattern[0];
        BehGuard: return 1'b0;
        default: begin
          if (conds[beh].per_mille != 500) return conds[beh].per_mille > 500;
          return pc[3] ^ pc[6] ^ pc[9];
        end
      endcase
    endfunction

    function bit has_line(va_t a);
      longint unsigned h = longint'(a[31:1]) * 64'd2654435761;
      if (line_funcs.size() > 0) return line_start.exists(a);
      return code.exists(a) && int'((h >> 16) % 100) < line_pct;
    endfunction

    // The line stored for start A, built along the recorded directions.
    function bit line_at(va_t a, output tline_t line);
      va_t pc = a;
      int transfers = 0;
      int branches = 0;
      line = '{default: 0};
      line.exit_rec = -1;
      if (gone.exists(a)) return 1'b0;
      if (lines.exists(a)) begin
        line = lines[a];
        return 1'b1;
      end
      if (!has_line(a)) return 1'b0;
      line.start = a;
      line.set = a[6:1] ^ a[12:7];
      line.way = a[15:13] ^ a[18:16];
      forever begin
        instr_t ins;
        va_t end_addr;
        va_t next;
        bit stop;
        if (!code.exists(pc)) return 1'b0;
        ins = code[pc];
        end_addr = pc + va_t'(ins.len);
        next = end_addr;
        line.pc[line.len] = pc;
        line.kind[line.len] = ins.kind;
        if (is_transfer(ins.kind)) begin
          int r = line.records;
          va_t target = ins.target;
          bit taken = 1'b1;
          if (ins.kind == `LFE_XFER_COND) taken = stored_dir(pc);
          if (ins.kind == `LFE_XFER_JALR || ins.kind == `LFE_XFER_ICALL)
            target = inds[ins.beh].targets[0];
          if (ins.kind == `LFE_XFER_RET || ins.kind == `LFE_XFER_CORET) target = entry;
          line.rec_slot[r] = line.len;
          line.rec_kind[r] = ins.kind;
          line.rec_taken[r] = taken;
          line.rec_hbits[r] = pair_of(end_addr, target);
          line.rec_target[r] = target;
          line.rec_fall[r] = end_addr;
          line.records++;
          transfers++;
          if (taken) next = target;
        end
        line.len++;
        stop = line.len == `LFE_TC_UOPS || transfers == `LFE_XRECS || is_jalr_kind(ins.kind);
        if (stop) begin
          line.next = end_addr;
          if (is_transfer(ins.kind)) line.exit_rec = line.records - 1;
          break;
        end
        if (ins.kind == `LFE_XFER_COND) begin
          line.path[branches] = line.rec_taken[line.records-1];
          line.branch_rec[branches] = line.records - 1;
          branches++;
        end
        pc = next;
      end
      line.path[3:2] = 2'(branches);
      lines[a] = line;
      return 1'b1;
    endfunction

    function int unsigned size_bytes();
      va_t low = '1;
      va_t high = '0;
      foreach (code[pc]) begin
        if (pc < low) low = pc;
        if (pc > high) high = pc;
      end
      return int'(high - low);
    endfunction
  endclass

endpackage
