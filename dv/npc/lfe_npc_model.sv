`include "lfe_defs.vh"

package lfe_npc_model_pkg;

  localparam int Entries = `LFE_UBTB_ENTRIES;
  localparam int RingBits = `LFE_GHIST_LEN;
  localparam int RasSlots = 32;
  localparam int RasDepthMax = 63;
  localparam int Records = `LFE_XRECS;
  localparam int Tables = `LFE_TAGE_TABLES;
  localparam int TableBits = `LFE_FOLD_TABLE_W;
  localparam int Xfers = 4;  // BTB transfers per window

  typedef logic [`LFE_BLK_W-1:0] blk_t;
  typedef logic [`LFE_VA_W-1:0] va_t;
  typedef logic [`LFE_GHIST_PTR_W-1:0] hptr_t;
  typedef logic [`LFE_GHIST_BITS-1:0] hbits_t;
  typedef logic [`LFE_BLK_HBITS_W-1:0] pairs_t;
  typedef logic [`LFE_BLK_HCNT_W-1:0] count_t;
  typedef logic [`LFE_HOFF_W-1:0] hoff_t;
  typedef logic [`LFE_XFER_W-1:0] kind_t;
  typedef logic [`LFE_FOLD_W-1:0] fold_t;
  typedef logic [`LFE_XREC_W-1:0] rec_t;
  typedef logic [Records*`LFE_XREC_W-1:0] recs_t;

  // return-stack actions
  localparam logic [1:0] RasNone = 2'd0;
  localparam logic [1:0] RasPush = 2'd1;
  localparam logic [1:0] RasPop = 2'd2;
  localparam logic [1:0] RasPopPush = 2'd3;

  // The return stack as software sees it: 32 slots and a depth of 0 to 63.
  typedef struct {
    va_t slot[RasSlots];
    int  depth;
  } ras_t;

  // Fields of a fetch block that the model predicts
  typedef struct {
    va_t    start;
    va_t    next;
    hoff_t  end_hoff;
    logic   taken;
    kind_t  kind;
    hptr_t  hptr;
    count_t count;
    pairs_t pairs;
    fold_t  fold;
    recs_t  xrec;
    logic   trace;
    logic [`LFE_TC_SET_W-1:0] tset;
    logic [`LFE_TC_WAY_W-1:0] tway;
    logic [`LFE_TC_LEN_W-1:0] tlen;
    logic [`LFE_TC_PATH_W-1:0] tpath;
    logic   tpartial;
    logic   uhit;
    logic [`LFE_UBTB_IDX_W-1:0] uidx;
    va_t    fall;
  } block_t;

  // The trace cache's P1 selection for the block in P1.
  typedef struct {
    logic  hit;
    logic  partial;
    logic [`LFE_TC_WAY_W-1:0] way;
    logic [`LFE_TC_SET_W-1:0] set;
    logic [`LFE_TC_LEN_W-1:0] len;
    logic [`LFE_TC_PATH_W-1:0] path;
    recs_t xrec;
    kind_t exit_kind;
    logic  exit_taken;
    va_t   exit_next;
    va_t   exit_fall;
    logic [3:0] exit_end;
  } trace_t;

  typedef struct {
    logic   rst_n;
    logic   rep_valid;
    logic   rep_none;
    logic   rep_snap_valid;
    va_t    rep_target;
    logic   rep_train;
    blk_t   rep_blk;
    hptr_t  rep_hist_ptr;
    count_t rep_hist_cnt;
    pairs_t rep_hist_bits;
    logic [1:0] rep_ras_op;
    va_t    rep_ras_addr;
    logic   rep_tc_suppress;
    ras_t   rep_ras;  // the return stack that the named snapshot stands for
    logic   rep_ras_committed;  // the snapshot's checkpoint is the oldest uncommitted one
    logic   rep_oldest_ftq;  // that one is an FTQ entry's (rep_ras), else P1's or the current
    logic   ready;
    logic   trn_valid;
    blk_t   trn_blk;
    va_t    trn_fall;
    trace_t trace;
    // results of the other units, taken as they come
    logic   lk_ready;
    logic   itt_hit;
    va_t    itt_target;
    logic   btb_hit;
    logic [Xfers-1:0] btb_valid;
    logic [Xfers*`LFE_HOFF_W-1:0] btb_end;
    logic [Xfers*`LFE_XFER_W-1:0] btb_kind;
    logic [Xfers-1:0] btb_target_ok;
    logic [Xfers*`LFE_VA_W-1:0] btb_target;
    logic [`LFE_TAGE_SLOTS-1:0] tage_pred;
  } inputs_t;

  // BLOCK FIELDS
  function automatic va_t window_of(va_t pc);
    return {pc[`LFE_VA_W-1:`LFE_WIN_OFF_W], {`LFE_WIN_OFF_W{1'b0}}};
  endfunction

  function automatic va_t end_address(va_t start, hoff_t end_hoff);
    return window_of(start) + va_t'({end_hoff, 1'b0});
  endfunction

  function automatic hbits_t history_bits(va_t end_addr, va_t target);
    return end_addr[2:1] ^ end_addr[4:3] ^ target[2:1] ^ target[4:3];
  endfunction

  // The same bits from the end address bits [4:1] alone.
  function automatic hbits_t pair_of(logic [3:0] end_bits, va_t target);
    return history_bits({59'b0, end_bits, 1'b0}, target);
  endfunction

  function automatic logic [1:0] ras_action(kind_t kind);
    case (kind)
      `LFE_XFER_CALL, `LFE_XFER_ICALL: return RasPush;
      `LFE_XFER_RET: return RasPop;
      `LFE_XFER_CORET: return RasPopPush;
      default: return RasNone;
    endcase
  endfunction

  function automatic logic is_indirect(kind_t kind);
    return kind == `LFE_XFER_JALR || kind == `LFE_XFER_ICALL || kind == `LFE_XFER_RET ||
        kind == `LFE_XFER_CORET;
  endfunction

  function automatic logic is_return(kind_t kind);
    return kind == `LFE_XFER_RET || kind == `LFE_XFER_CORET;
  endfunction

  function automatic pairs_t pairs_masked(pairs_t pairs, count_t count);
    return pairs & ~({`LFE_BLK_HBITS_W{1'b1}} << (2 * count));
  endfunction

  function automatic logic rec_valid(recs_t recs, int r);
    return recs[r*`LFE_XREC_W+`LFE_XREC_VALID_BIT];
  endfunction

  function automatic logic rec_taken(recs_t recs, int r);
    return recs[r*`LFE_XREC_W+`LFE_XREC_TAKEN_BIT];
  endfunction

  function automatic kind_t rec_kind(recs_t recs, int r);
    return recs[r*`LFE_XREC_W+`LFE_XREC_KIND_LSB+:`LFE_XFER_W];
  endfunction

  function automatic hbits_t rec_hbits(recs_t recs, int r);
    return recs[r*`LFE_XREC_W+`LFE_XREC_HBITS_LSB+:`LFE_GHIST_BITS];
  endfunction

  function automatic rec_t make_record(int pos, kind_t kind, logic taken, hbits_t hbits);
    rec_t rec = '0;
    rec[`LFE_XREC_VALID_BIT] = 1'b1;
    rec[`LFE_XREC_POS_LSB+:`LFE_XREC_POS_W] = `LFE_XREC_POS_W'(pos);
    rec[`LFE_XREC_KIND_LSB+:`LFE_XFER_W] = kind;
    rec[`LFE_XREC_TAKEN_BIT] = taken;
    rec[`LFE_XREC_HBITS_LSB+:`LFE_GHIST_BITS] = hbits;
    return rec;
  endfunction

  function automatic block_t unpack(blk_t blk);
    block_t b;
    b.start    = blk[`LFE_BLK_START_LSB+:`LFE_VA_W];
    b.next     = blk[`LFE_BLK_NEXT_LSB+:`LFE_VA_W];
    b.end_hoff = blk[`LFE_BLK_END_LSB+:`LFE_HOFF_W];
    b.taken    = blk[`LFE_BLK_TAKEN_BIT];
    b.kind     = blk[`LFE_BLK_KIND_LSB+:`LFE_XFER_W];
    b.hptr     = blk[`LFE_BLK_HPTR_LSB+:`LFE_GHIST_PTR_W];
    b.count    = blk[`LFE_BLK_HCNT_LSB+:`LFE_BLK_HCNT_W];
    b.pairs    = blk[`LFE_BLK_HBITS_LSB+:`LFE_BLK_HBITS_W];
    b.fold     = blk[`LFE_BLK_FOLD_LSB+:`LFE_FOLD_W];
    b.xrec     = blk[`LFE_BLK_XREC_LSB+:Records*`LFE_XREC_W];
    b.trace    = blk[`LFE_BLK_TRACE_BIT];
    b.tset     = blk[`LFE_BLK_TSET_LSB+:`LFE_TC_SET_W];
    b.tway     = blk[`LFE_BLK_TWAY_LSB+:`LFE_TC_WAY_W];
    b.tlen     = blk[`LFE_BLK_TLEN_LSB+:`LFE_TC_LEN_W];
    b.tpath    = blk[`LFE_BLK_TPATH_LSB+:`LFE_TC_PATH_W];
    b.tpartial = blk[`LFE_BLK_TPARTIAL_BIT];
    b.uhit     = blk[`LFE_BLK_UHIT_BIT];
    b.uidx     = blk[`LFE_BLK_UIDX_LSB+:`LFE_UBTB_IDX_W];
    b.fall     = '0;
    return b;
  endfunction

  // The exit fields and the history of a block; fields outside them keep base's value.
  function automatic blk_t pack(block_t b, blk_t base);
    blk_t blk = base;
    blk[`LFE_BLK_START_LSB+:`LFE_VA_W]          = b.start;
    blk[`LFE_BLK_NEXT_LSB+:`LFE_VA_W]           = b.next;
    blk[`LFE_BLK_END_LSB+:`LFE_HOFF_W]          = b.end_hoff;
    blk[`LFE_BLK_TAKEN_BIT]                     = b.taken;
    blk[`LFE_BLK_KIND_LSB+:`LFE_XFER_W]         = b.kind;
    blk[`LFE_BLK_HPTR_LSB+:`LFE_GHIST_PTR_W]    = b.hptr;
    blk[`LFE_BLK_HCNT_LSB+:`LFE_BLK_HCNT_W]     = b.count;
    blk[`LFE_BLK_HBITS_LSB+:`LFE_BLK_HBITS_W]   = b.pairs;
    blk[`LFE_BLK_XREC_LSB+:Records*`LFE_XREC_W] = b.xrec;
    blk[`LFE_BLK_TRACE_BIT]                     = b.trace;
    return blk;
  endfunction

  function automatic string describe(block_t b);
    return $sformatf(
        "start %h end %0d taken %0d kind %0d next %h hptr %0d pairs %0d:%b%s",
        b.start,
        b.end_hoff,
        b.taken,
        b.kind,
        b.next,
        b.hptr,
        b.count,
        pairs_masked(
            b.pairs, b.count
        ),
        b.trace ? $sformatf(" trace len %0d", b.tlen) : ""
    );
  endfunction

  // Blocks compare on every field the model predicts.
  function automatic string differences(block_t seen, block_t expected);
    string text = "";
    if (seen.start !== expected.start) text = {text, " start"};
    if (seen.next !== expected.next) text = {text, " next_pc"};
    if (seen.end_hoff !== expected.end_hoff) text = {text, " end_hoff"};
    if (seen.taken !== expected.taken) text = {text, " taken"};
    if (seen.kind !== expected.kind) text = {text, " kind"};
    if (seen.hptr !== expected.hptr) text = {text, " hist_ptr"};
    if (seen.count !== expected.count) text = {text, " hist_cnt"};
    if (pairs_masked(seen.pairs, seen.count) !== pairs_masked(expected.pairs, expected.count))
      text = {text, " hist_bits"};
    if (seen.fold !== expected.fold) text = {text, " fold"};
    if (seen.xrec !== expected.xrec) text = {text, " xrec"};
    if (seen.trace !== expected.trace) text = {text, " trace"};
    if (seen.trace === 1'b1 && {seen.tset, seen.tway, seen.tlen, seen.tpath, seen.tpartial} !==
        {expected.tset, expected.tway, expected.tlen, expected.tpath, expected.tpartial})
      text = {text, " trace line"};
    if (seen.uhit !== expected.uhit || (expected.uhit && seen.uidx !== expected.uidx))
      text = {text, " micro-BTB index"};
    if (seen.fall !== expected.fall) text = {text, " fall"};
    return text;
  endfunction

  // FOLDED HISTORY
  // Table t folds its newest LENGTH bits into each fold of width W: history bit i (0 the
  // newest) is XORed into fold bit i mod W.
  function automatic int table_length(int t);
    case (t)
      0: return `LFE_TAGE_HLEN_0;
      1: return `LFE_TAGE_HLEN_1;
      2: return `LFE_TAGE_HLEN_2;
      3: return `LFE_TAGE_HLEN_3;
      4: return `LFE_TAGE_HLEN_4;
      default: return `LFE_TAGE_HLEN_5;
    endcase
  endfunction

  function automatic fold_t fold_of(logic [RingBits-1:0] ring, hptr_t ptr);
    fold_t fold = '0;
    int widths[3] = '{`LFE_FOLD_IDX_W, `LFE_FOLD_TAGA_W, `LFE_FOLD_TAGB_W};
    int lsbs[3] = '{0, `LFE_FOLD_IDX_W, `LFE_FOLD_IDX_W + `LFE_FOLD_TAGA_W};
    for (int t = 0; t < Tables; t++) begin
      for (int i = 0; i < table_length(t); i++) begin
        logic h = ring[(int'(ptr) - 1 - i + 4 * RingBits) % RingBits];
        for (int f = 0; f < 3; f++) fold[t*TableBits+lsbs[f]+(i%widths[f])] ^= h;
      end
    end
    return fold;
  endfunction

  class lfe_npc_model;

    // MICRO-BTB
    bit            valid        [Entries];
    va_t           tag          [Entries];
    hoff_t         entry_end    [Entries];
    kind_t         entry_kind   [Entries];
    bit            entry_taken  [Entries];
    bit            entry_trace  [Entries];
    va_t           entry_next   [Entries];
    va_t           entry_fall   [Entries];
    logic   [ 3:0] entry_xend   [Entries];
    hbits_t        entry_xbits  [Entries];
    count_t        entry_pre_cnt[Entries];
    pairs_t        entry_pre    [Entries];
    bit     [ 1:0] entry_counter[Entries];
    bit            entry_repaired[Entries];  // written by a repair, not confirmed by the BTB
    int            replace;

    // HISTORY
    bit     [RingBits-1:0] ring;
    hptr_t                 ptr;

    // RETURN STACK
    ras_t                  ras;
    ras_t                  committed;

    // PIPELINE
    bit                    started;  // P0 holds a block
    bit                    p0_read;
    bit                    p0_suppress;
    va_t                   pc;
    bit                    p1_valid;
    bit                    p1_done;
    block_t                p1;  // P0's prediction with the snapshot
    bit                    p1_suppress;
    bit                    p1_utrace;
    bit                    p1_urepaired;
    bit                    p1_confirms;  // the BTB agrees with P1's repaired entry
    logic [1:0]            p1_ras_op;
    ras_t                  p1_ras;  // return stack at the block start
    block_t                final_block;  // P1's block for the cycle
    bit                    override_now;
    bit                    lookup_now;
    va_t                   lookup_pc;
    bit                    advance_now;
    int unsigned           p1_serial;  // counts blocks entering P1

    // event counts for the coverage summary
    int unsigned           allocations;
    int unsigned           evictions;
    int unsigned           rewrites;
    int unsigned           counter_updates;
    int unsigned           refused;
    int unsigned           hits;
    int unsigned           misses;
    int unsigned           stalls;
    int unsigned           overrides;
    int unsigned           trace_blocks;
    int unsigned           reissues;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (valid[i]) valid[i] = 1'b0;
      foreach (entry_repaired[i]) entry_repaired[i] = 1'b0;
      replace       = 0;
      ring          = '0;
      ptr           = '0;
      ras.depth     = 0;
      committed.depth = 0;
      foreach (ras.slot[i]) begin
        ras.slot[i] = '0;
        committed.slot[i] = '0;
      end
      started       = 1'b0;
      p0_read       = 1'b0;
      p0_suppress   = 1'b0;
      p1_valid      = 1'b0;
      p1_done       = 1'b0;
    endfunction

    // RETURN STACK
    static function va_t top_of(ras_t state);
      if (state.depth == 0) return '0;
      return state.slot[(state.depth-1)%RasSlots];
    endfunction

    static function void apply_action(ref ras_t state, input logic [1:0] op, input va_t addr);
      if (op == RasPop || op == RasPopPush) begin
        if (state.depth != 0) state.depth--;
      end
      if (op == RasPush || op == RasPopPush) begin
        state.slot[state.depth%RasSlots] = {addr[`LFE_VA_W-1:1], 1'b0};
        if (state.depth != RasDepthMax) state.depth++;
      end
    endfunction

    function va_t ras_top();
      return top_of(ras);
    endfunction

    // HISTORY
    function void push_pairs(hptr_t base, count_t count, pairs_t pairs);
      for (int b = 0; b < 2 * int'(count); b++) ring[base+hptr_t'(b)] = pairs[b];
      ptr = base + hptr_t'(2 * count);
    endfunction

    function fold_t fold();
      return fold_of(ring, ptr);
    endfunction

    // MICRO-BTB
    function int find(va_t start);
      for (int i = 0; i < Entries; i++) begin
        if (valid[i] && tag[i][`LFE_VA_W-1:1] == start[`LFE_VA_W-1:1]) return i;
      end
      return -1;
    endfunction

    // P0: the micro-BTB entry of the start, or the sequential block to the window end. A
    // return takes the return-stack top, and a trace block's pairs before its exit are
    // replayed as stored.
    function block_t predict(va_t start, output logic [1:0] op);
      block_t b;
      int index = find(start);
      count_t pre_cnt;
      pairs_t pre;
      hbits_t exit_pair;
      b = '{default: '0};
      b.start = start;
      b.hptr  = ptr;
      b.fold  = fold();
      b.uhit  = index >= 0;
      b.uidx  = index >= 0 ? `LFE_UBTB_IDX_W'(index) : '0;
      if (index < 0) begin
        b.end_hoff = `LFE_HOFF_WIN_END;
        b.taken    = 1'b0;
        b.kind     = `LFE_XFER_NONE;
        b.fall     = window_of(start) + 32;
        b.next     = b.fall;
        op         = RasNone;
        return b;
      end
      b.end_hoff = entry_end[index];
      b.kind     = entry_kind[index];
      b.taken    = entry_kind[index] == `LFE_XFER_COND ? entry_counter[index][1] : entry_taken[index];
      b.fall     = entry_fall[index];
      if (b.taken && is_return(b.kind)) b.next = ras_top();
      else if (b.taken || entry_trace[index]) b.next = entry_next[index];
      else b.next = b.fall;
      pre_cnt   = entry_pre_cnt[index];
      pre       = pairs_masked(entry_pre[index], pre_cnt);
      exit_pair = (b.taken && is_return(b.kind)) ? pair_of(entry_xend[index], b.next) :
          entry_xbits[index];
      b.count   = pre_cnt;
      b.pairs   = pre;
      if (b.taken && pre_cnt != 2'd3) begin
        b.pairs[2*pre_cnt+:2] = exit_pair;
        b.count++;
      end
      op = b.taken ? ras_action(b.kind) : RasNone;
      // the record P1 keeps when it takes this block as it is
      if (b.kind != `LFE_XFER_NONE) begin
        b.xrec[`LFE_XREC_W-1:0] = make_record(int'(b.end_hoff), b.kind, b.taken,
                                              b.taken ? b.pairs[1:0] : 2'b00);
      end
      return b;
    endfunction

    // P1: the trace selection unless suppressed, else the micro-BTB's window block, else the
    // sequential block.
    function block_t form(inputs_t in);
      block_t b = p1;
      trace_t t = in.trace;
      if (t.hit && !p1_suppress) begin
        b.trace    = 1'b1;
        b.kind     = t.exit_kind;
        b.taken    = t.exit_taken;
        b.end_hoff = {1'b0, t.exit_end};
        b.fall     = t.exit_fall;
        b.tset     = t.set;
        b.tway     = t.way;
        b.tlen     = t.len;
        b.tpath    = t.path;
        b.tpartial = t.partial;
        if (!is_indirect(t.exit_kind)) b.next = t.exit_next;
        else if (is_return(t.exit_kind)) b.next = top_of(p1_ras);
        else if (in.itt_hit) b.next = in.itt_target;
        else b.next = p1.next;
        b.xrec  = t.xrec;
        b.count = '0;
        b.pairs = '0;
        for (int r = 0; r < Records; r++) begin
          if (is_indirect(rec_kind(b.xrec, r))) begin
            b.xrec[r*`LFE_XREC_W+`LFE_XREC_HBITS_LSB+:`LFE_GHIST_BITS] = pair_of(t.exit_end, b.next);
          end
          if (rec_valid(b.xrec, r) && rec_taken(b.xrec, r) && b.count != 2'd3) begin
            b.pairs[2*b.count+:2] = rec_hbits(b.xrec, r);
            b.count++;
          end
        end
        return b;
      end
      b.trace = 1'b0;
      b.tset = '0;
      b.tway = '0;
      b.tlen = '0;
      b.tpath = '0;
      b.tpartial = 1'b0;
      return window_block(in, b);
    endfunction

    // A repaired window entry (end E, kind K) is contradicted by a BTB transfer that ends the
    // block before E whatever its direction, a transfer at E of another kind (a conditional
    // at the end of a block without exit does not count) or of another direct target when
    // P0 predicts it taken, a transfer at 16 when E is 17, a transfer at 17 when E is 16 and
    // K is NONE or COND, and by a taken exit that the BTB does not hold although it shows a
    // transfer past E or fewer than four transfers, and has no third conditional before E.
    function bit btb_contradicts(inputs_t in);
      int offset = int'(p1.start[`LFE_WIN_OFF_W-1:1]);
      int e = int'(p1.end_hoff);
      bit holds = 1'b0;
      bit beyond = 1'b0;
      bit third = 1'b0;
      int shown = 0;
      bit in_range[Xfers];
      for (int i = 0; i < Xfers; i++) begin
        in_range[i] = in.btb_hit && in.btb_valid[i] &&
            in.btb_kind[i*`LFE_XFER_W+:`LFE_XFER_W] != `LFE_XFER_NONE &&
            int'(in.btb_end[i*`LFE_HOFF_W+:`LFE_HOFF_W]) > offset;
      end
      for (int i = 0; i < Xfers; i++) begin
        int x_end = int'(in.btb_end[i*`LFE_HOFF_W+:`LFE_HOFF_W]);
        kind_t x_kind = in.btb_kind[i*`LFE_XFER_W+:`LFE_XFER_W];
        va_t x_target = in.btb_target[i*`LFE_VA_W+:`LFE_VA_W];
        bit x_cond = x_kind == `LFE_XFER_COND;
        int conds_before = 0;
        if (!in_range[i]) continue;
        shown++;
        for (int j = 0; j < Xfers; j++) begin
          int y_end = int'(in.btb_end[j*`LFE_HOFF_W+:`LFE_HOFF_W]);
          if (j != i && in_range[j] && in.btb_kind[j*`LFE_XFER_W+:`LFE_XFER_W] == `LFE_XFER_COND &&
              (y_end < x_end || (y_end == x_end && j < i)))
            conds_before++;
        end
        if (x_end > e) beyond = 1'b1;
        if (x_end < e && x_cond && conds_before == 2) third = 1'b1;
        if (x_end == e && x_kind == p1.kind) holds = 1'b1;
        if (x_end < e && !x_cond) return 1'b1;
        if (x_end == e && x_kind != p1.kind && !(p1.kind == `LFE_XFER_NONE && x_cond)) return 1'b1;
        if (x_end == e && x_kind == p1.kind && p1.taken && !is_indirect(x_kind) &&
            in.btb_target_ok[i] && x_target != p1.next)
          return 1'b1;
        if (e == 17 && x_end == 16) return 1'b1;
        if (e == 16 && x_end == 17 && (p1.kind == `LFE_XFER_NONE || p1.kind == `LFE_XFER_COND))
          return 1'b1;
      end
      return p1.taken && p1.kind != `LFE_XFER_NONE && !holds && (beyond || shown < Xfers) && !third;
    endfunction

    // A window block: the BTB's transfers that end after the start, in end order, up to the
    // first one predicted taken or the third conditional. Without such a transfer the micro-BTB's
    // window block stands, and so does a repaired one that the BTB contradicts. Without either
    // the block runs to the window end (2 bytes past it when P0 predicted a straddling
    // fall-through).
    function block_t window_block(inputs_t in, block_t b);
      int offset = int'(b.start[`LFE_WIN_OFF_W-1:1]);
      bit in_range[Xfers];
      int rank[Xfers];
      int cond_rank[Xfers];
      bit predicted[Xfers];
      bit ends[Xfers];
      int exit_index = -1;
      int records = 0;
      bit any = 0;
      hoff_t end_of[Xfers];
      kind_t kind_of[Xfers];
      va_t target;
      hbits_t pair;

      for (int i = 0; i < Xfers; i++) begin
        end_of[i]   = in.btb_end[i*`LFE_HOFF_W+:`LFE_HOFF_W];
        kind_of[i]  = in.btb_kind[i*`LFE_XFER_W+:`LFE_XFER_W];
        in_range[i] = in.btb_hit && in.btb_valid[i] && kind_of[i] != `LFE_XFER_NONE &&
            int'(end_of[i]) > offset;
        any |= in_range[i];
      end
      if (p1.uhit && !p1_utrace && p1_urepaired) begin
        bit contradicted = btb_contradicts(in);
        p1_confirms = !contradicted;
        if (any && contradicted) return b;
      end
      if (!any && p1.uhit && !p1_utrace) return b;

      for (int i = 0; i < Xfers; i++) begin
        rank[i] = 0;
        cond_rank[i] = 0;
        for (int j = 0; j < Xfers; j++) begin
          if (j != i && in_range[j] && (end_of[j] < end_of[i] || (end_of[j] == end_of[i] && j < i)))
          begin
            rank[i]++;
            if (kind_of[j] == `LFE_XFER_COND) cond_rank[i]++;
          end
        end
      end
      for (int i = 0; i < Xfers; i++) begin
        if (kind_of[i] == `LFE_XFER_COND)
          predicted[i] = cond_rank[i] < `LFE_TAGE_SLOTS && in.tage_pred[cond_rank[i]];
        else predicted[i] = 1'b1;
        ends[i] = in_range[i] && (predicted[i] || (kind_of[i] == `LFE_XFER_COND && cond_rank[i] == 2));
        if (ends[i] && (exit_index < 0 || rank[i] < rank[exit_index])) exit_index = i;
      end

      b.count = '0;
      b.pairs = '0;
      b.xrec  = '0;
      if (exit_index < 0) begin
        bit cond_straddles = 1'b0;
        for (int i = 0; i < Xfers; i++) begin
          if (in_range[i] && kind_of[i] == `LFE_XFER_COND && end_of[i] == `LFE_HOFF_STRADDLE)
            cond_straddles = 1'b1;
        end
        b.end_hoff = (cond_straddles ||
                      (p1.uhit && !p1_utrace && !p1.taken && p1.end_hoff == `LFE_HOFF_STRADDLE)) ?
            `LFE_HOFF_STRADDLE : `LFE_HOFF_WIN_END;
        b.taken = 1'b0;
        b.kind  = `LFE_XFER_NONE;
      end else begin
        b.end_hoff = end_of[exit_index];
        b.taken    = predicted[exit_index];
        b.kind     = kind_of[exit_index];
      end
      b.fall = end_address(b.start, b.end_hoff);
      target = in.btb_target_ok[exit_index < 0 ? 0 : exit_index] ?
          in.btb_target[(exit_index < 0 ? 0 : exit_index)*`LFE_VA_W+:`LFE_VA_W] : p1.next;
      if (is_return(b.kind)) target = top_of(p1_ras);
      else if (is_indirect(b.kind) && in.itt_hit) target = in.itt_target;
      b.next = b.taken ? target : b.fall;
      pair = history_bits(b.fall, b.next);
      if (b.taken) begin
        b.count = 2'd1;
        b.pairs = pairs_t'(pair);
      end
      for (int k = 0; k < Records; k++) begin
        for (int i = 0; i < Xfers; i++) begin
          if (in_range[i] && rank[i] == k && (exit_index < 0 || rank[i] <= rank[exit_index])) begin
            b.xrec[k*`LFE_XREC_W+:`LFE_XREC_W] = make_record(
                int'(end_of[i]), kind_of[i], i == exit_index && b.taken, i == exit_index ? pair : 2'b00);
          end
        end
      end
      return b;
    endfunction

    function logic differs(block_t f);
      logic [1:0] op = f.taken ? ras_action(f.kind) : RasNone;
      return f.next !== p1.next || f.count !== p1.count ||
          pairs_masked(f.pairs, f.count) !== pairs_masked(p1.pairs, p1.count) ||
          f.kind !== p1.kind || ((op == RasPush || op == RasPopPush) && f.fall !== p1.fall);
    endfunction

    // The overriding block rewrites the entry that P0 hit, or a new one.
    function void write_from_p1(block_t f);
      int index = p1.uhit ? int'(p1.uidx) : replace;
      count_t last = f.count - 2'd1;
      if (!p1.uhit) begin
        if (valid[index]) evictions++;
        allocations++;
        replace = (replace + 1) % Entries;
      end
      valid[index]         = 1'b1;
      entry_repaired[index] = 1'b0;
      tag[index]           = f.start;
      entry_end[index]     = f.end_hoff;
      entry_kind[index]    = f.kind;
      entry_taken[index]   = f.taken;
      entry_trace[index]   = f.trace;
      entry_next[index]    = f.next;
      entry_fall[index]    = f.fall;
      entry_xend[index]    = f.end_hoff[3:0];
      entry_xbits[index]   = f.count == 0 ? 2'b00 : f.pairs[2*last+:2];
      entry_pre_cnt[index] = (f.taken && f.count != 0) ? last : f.count;
      entry_pre[index]     = pairs_masked(f.pairs, entry_pre_cnt[index]);
      if (f.kind == `LFE_XFER_COND) entry_counter[index] = f.taken ? 2'd2 : 2'd1;
      else entry_counter[index] = f.taken ? 2'd3 : 2'd0;
    endfunction

    function void rewrite(int index, block_t b);
      valid[index]         = 1'b1;
      tag[index]           = b.start;
      entry_end[index]     = b.end_hoff;
      entry_kind[index]    = b.kind;
      entry_taken[index]   = b.taken;
      entry_trace[index]   = 1'b0;
      entry_next[index]    = b.next;
      entry_fall[index]    = end_address(b.start, b.end_hoff);
      entry_xend[index]    = b.end_hoff[3:0];
      entry_xbits[index]   = history_bits(end_address(b.start, b.end_hoff), b.next);
      entry_pre_cnt[index] = '0;
      entry_pre[index]     = '0;
      if (b.kind == `LFE_XFER_COND) entry_counter[index] = b.taken ? 2'd2 : 2'd1;
      else entry_counter[index] = b.taken ? 2'd3 : 2'd0;
    endfunction

    // A repair that takes the jalr exit of a stored trace block corrects that entry's next PC
    // and exit pair, and nothing else.
    function void fix_trace_exit(block_t b);
      int index = find(b.start);
      if (index >= 0 && entry_trace[index] && b.taken &&
          (b.kind == `LFE_XFER_JALR || b.kind == `LFE_XFER_ICALL) && entry_kind[index] == b.kind &&
          entry_end[index][3:0] == b.end_hoff[3:0]) begin
        entry_next[index]  = b.next;
        entry_xbits[index] = history_bits(end_address(b.start, b.end_hoff), b.next);
      end
    endfunction

    // Repair training of a window block.
    function void train(block_t b);
      int index;

      if ({1'b0, b.end_hoff} <= {2'b0, b.start[`LFE_WIN_OFF_W-1:1]} ||
          b.end_hoff > `LFE_HOFF_STRADDLE) begin
        refused++;
        return;
      end

      index = find(b.start);
      if (index >= 0 && !entry_trace[index] && entry_end[index] == b.end_hoff &&
          entry_kind[index] == b.kind && b.kind == `LFE_XFER_COND) begin
        counter_updates++;
        entry_repaired[index] = 1'b1;
        entry_fall[index] = end_address(b.start, b.end_hoff);
        entry_xend[index] = b.end_hoff[3:0];
        if (b.taken) begin
          if (entry_counter[index] != 2'd3) entry_counter[index]++;
          entry_next[index]  = b.next;
          entry_xbits[index] = history_bits(end_address(b.start, b.end_hoff), b.next);
        end else if (entry_counter[index] != 2'd0) begin
          entry_counter[index]--;
        end
        return;
      end

      if (index < 0) begin
        index = replace;
        if (valid[index]) evictions++;
        allocations++;
        replace = (replace + 1) % Entries;
      end else begin
        rewrites++;
      end
      rewrite(index, b);
      entry_repaired[index] = 1'b1;
    endfunction

    // OUTPUTS OF THE CYCLE
    // P1's block and the lookup that the cycle issues, before the rising edge.
    function void evaluate(inputs_t in);
      logic pending;
      override_now = 1'b0;
      advance_now  = 1'b0;
      lookup_now   = 1'b0;
      lookup_pc    = '0;
      if (!in.rst_n) return;
      p1_confirms = 1'b0;
      if (p1_valid) final_block = form(in);
      if (in.rep_valid) begin
        lookup_now = 1'b1;
        lookup_pc  = in.rep_target;
        return;
      end
      pending = p1_valid && !p1_done && differs(final_block);
      if (pending) begin
        override_now = 1'b1;
        lookup_now   = in.lk_ready;
        lookup_pc    = final_block.next;
      end else if (started && p0_read && (!p1_valid || in.ready)) begin
        logic [1:0] op;
        block_t b = predict(pc, op);
        advance_now = 1'b1;
        lookup_now  = in.lk_ready;
        lookup_pc   = b.next;
      end else if (started && !p0_read) begin
        lookup_now = in.lk_ready;
        lookup_pc  = pc;
      end
    endfunction

    // One rising edge. A commit is applied before a repair in the same cycle.
    function void step(inputs_t in);
      block_t b;
      block_t rep;
      logic [1:0] op;
      logic write;

      if (!in.rst_n) begin
        reset();
        return;
      end

      if (in.trn_valid) begin
        b = unpack(in.trn_blk);
        op = b.taken ? ras_action(b.kind) : RasNone;
        apply_action(committed, op, in.trn_fall);
      end

      if (in.rep_valid) begin
        rep = unpack(in.rep_blk);
        if (in.rep_train && !rep.trace) train(rep);
        if (in.rep_train && rep.trace) fix_trace_exit(rep);
        if (in.rep_snap_valid) push_pairs(in.rep_hist_ptr, in.rep_hist_cnt, in.rep_hist_bits);
        else if (p1_valid) push_pairs(p1.hptr, in.rep_hist_cnt, in.rep_hist_bits);
        else push_pairs(ptr, in.rep_hist_cnt, in.rep_hist_bits);
        if (!(in.rep_none || in.rep_ras_committed)) ras = in.rep_ras;
        else if (in.rep_oldest_ftq) ras = in.rep_ras;
        else if (p1_valid) ras = p1_ras;
        apply_action(ras, in.rep_ras_op, in.rep_ras_addr);
        pc          = in.rep_target;
        p0_suppress = in.rep_tc_suppress;
        started     = 1'b1;
        p0_read     = 1'b1;
        p1_valid    = 1'b0;
        return;
      end

      write = p1_valid && in.ready;
      if (override_now) begin
        overrides++;
        if (final_block.trace) trace_blocks++;
        write_from_p1(final_block);
        push_pairs(p1.hptr, final_block.count, final_block.pairs);
        ras = p1_ras;
        apply_action(ras, final_block.taken ? ras_action(final_block.kind) : RasNone,
                     final_block.fall);
        pc          = final_block.next;
        p0_suppress = 1'b0;
        p0_read     = in.lk_ready;
        if (write) p1_valid = 1'b0;
        else p1_done = 1'b1;
        return;
      end

      if (p1_valid && final_block.trace && write) trace_blocks++;
      if (write && p1_confirms) entry_repaired[int'(p1.uidx)] = 1'b0;
      if (write && p1.uhit && !p1_utrace && final_block.trace) entry_repaired[int'(p1.uidx)] = 1'b0;
      if (advance_now) begin
        b = predict(pc, op);
        if (b.uhit) hits++;
        else misses++;
        p1          = b;
        p1_utrace   = b.uhit && entry_trace[int'(b.uidx)];
        p1_urepaired = b.uhit && entry_repaired[int'(b.uidx)];
        p1_suppress = p0_suppress;
        p1_ras      = ras;
        p1_ras_op   = op;
        p1_valid    = 1'b1;
        p1_done     = 1'b0;
        p1_serial++;
        push_pairs(ptr, b.count, b.pairs);
        apply_action(ras, op, b.fall);
        pc          = b.next;
        p0_suppress = 1'b0;
        p0_read     = in.lk_ready;
        return;
      end
      if (started && !p0_read) begin
        reissues++;
        p0_read = in.lk_ready;
      end
      if (write) p1_valid = 1'b0;
      else if (p1_valid) stalls++;
    endfunction

  endclass

endpackage
