`include "lfe_defs.vh"

package lfe_npc_model_pkg;

  localparam int Entries = `LFE_UBTB_ENTRIES;
  localparam int RingBits = `LFE_GHIST_LEN;

  typedef logic [`LFE_BLK_W-1:0] blk_t;
  typedef logic [`LFE_VA_W-1:0] va_t;
  typedef logic [`LFE_GHIST_PTR_W-1:0] hptr_t;
  typedef logic [`LFE_GHIST_BITS-1:0] hbits_t;
  typedef logic [`LFE_HOFF_W-1:0] hoff_t;
  typedef logic [`LFE_XFER_W-1:0] kind_t;

  // Fields of a fetch block that the model predicts or training reads
  typedef struct {
    va_t    start;
    va_t    next;
    hoff_t  end_hoff;
    logic   taken;
    kind_t  kind;
    hptr_t  hptr;
    hbits_t hbits;
  } block_t;

  typedef struct {
    logic   rst_n;
    logic   rep_valid;
    logic   rep_none;
    va_t    rep_target;
    logic   rep_train;
    blk_t   rep_blk;
    hptr_t  rep_hist_ptr;
    logic   rep_hist_push;
    hbits_t rep_hist_bits;
    logic   ready;
    logic   trn_valid;
    blk_t   trn_blk;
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

  function automatic block_t unpack(blk_t blk);
    block_t b;
    b.start    = blk[`LFE_BLK_START_LSB+:`LFE_VA_W];
    b.next     = blk[`LFE_BLK_NEXT_LSB+:`LFE_VA_W];
    b.end_hoff = blk[`LFE_BLK_END_LSB+:`LFE_HOFF_W];
    b.taken    = blk[`LFE_BLK_TAKEN_BIT];
    b.kind     = blk[`LFE_BLK_KIND_LSB+:`LFE_XFER_W];
    b.hptr     = blk[`LFE_BLK_HPTR_LSB+:`LFE_GHIST_PTR_W];
    b.hbits    = blk[`LFE_BLK_HBITS_LSB+:`LFE_GHIST_BITS];
    return b;
  endfunction

  // Fields outside block_t keep the value they have in base.
  function automatic blk_t pack(block_t b, blk_t base);
    blk_t blk = base;
    blk[`LFE_BLK_START_LSB+:`LFE_VA_W]       = b.start;
    blk[`LFE_BLK_NEXT_LSB+:`LFE_VA_W]        = b.next;
    blk[`LFE_BLK_END_LSB+:`LFE_HOFF_W]       = b.end_hoff;
    blk[`LFE_BLK_TAKEN_BIT]                  = b.taken;
    blk[`LFE_BLK_KIND_LSB+:`LFE_XFER_W]      = b.kind;
    blk[`LFE_BLK_HPTR_LSB+:`LFE_GHIST_PTR_W] = b.hptr;
    blk[`LFE_BLK_HBITS_LSB+:`LFE_GHIST_BITS] = b.hbits;
    return blk;
  endfunction

  function automatic string describe(block_t b);
    return $sformatf(
        "start %h end %0d taken %0d kind %0d next %h hptr %0d hbits %0d",
        b.start,
        b.end_hoff,
        b.taken,
        b.kind,
        b.next,
        b.hptr,
        b.hbits
    );
  endfunction

  // Blocks compare on every predicted field. The history bits are only defined for a taken exit.
  function automatic string differences(block_t seen, block_t expected);
    string text = "";
    if (seen.start !== expected.start) text = {text, " start"};
    if (seen.next !== expected.next) text = {text, " next_pc"};
    if (seen.end_hoff !== expected.end_hoff) text = {text, " end_hoff"};
    if (seen.taken !== expected.taken) text = {text, " taken"};
    if (seen.kind !== expected.kind) text = {text, " kind"};
    if (seen.hptr !== expected.hptr) text = {text, " hist_ptr"};
    if (expected.taken && seen.hbits !== expected.hbits) text = {text, " hist_bits"};
    return text;
  endfunction

  class lfe_npc_model;

    // MICRO-BTB
    bit                         valid           [Entries];
    va_t                        tag             [Entries];
    hoff_t                      entry_end       [Entries];
    kind_t                      entry_kind      [Entries];
    bit                         entry_taken     [Entries];
    va_t                        entry_target    [Entries];
    bit          [         1:0] entry_counter   [Entries];
    int                         replace;

    // HISTORY
    bit          [RingBits-1:0] ring;
    hptr_t                      ptr;
    hptr_t                      committed_ptr;

    // PIPELINE
    bit                         started;
    va_t                        pc;
    bit                         p1_valid;
    block_t                     p1;

    // event counts for the coverage summary
    int unsigned                allocations;
    int unsigned                evictions;
    int unsigned                rewrites;
    int unsigned                counter_updates;
    int unsigned                refused;
    int unsigned                hits;
    int unsigned                misses;
    int unsigned                stalls;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (valid[i]) valid[i] = 1'b0;
      replace       = 0;
      ring          = '0;
      ptr           = '0;
      committed_ptr = '0;
      started       = 1'b0;
      p1_valid      = 1'b0;
    endfunction

    function int find(va_t start);
      for (int i = 0; i < Entries; i++) begin
        if (valid[i] && tag[i][`LFE_VA_W-1:1] == start[`LFE_VA_W-1:1]) return i;
      end
      return -1;
    endfunction

    function bit predicts_taken(int index);
      if (entry_kind[index] == `LFE_XFER_COND) return entry_counter[index][1];
      return entry_taken[index];
    endfunction

    function block_t predict(va_t start);
      block_t b;
      int index = find(start);
      b.start = start;
      b.hptr  = ptr;
      if (index < 0) begin
        b.end_hoff = `LFE_HOFF_WIN_END;
        b.taken    = 1'b0;
        b.kind     = `LFE_XFER_NONE;
      end else begin
        b.end_hoff = entry_end[index];
        b.taken    = predicts_taken(index);
        b.kind     = entry_kind[index];
      end
      b.next  = b.taken ? entry_target[index] : end_address(start, b.end_hoff);
      b.hbits = b.taken ? history_bits(end_address(start, b.end_hoff), b.next) : '0;
      return b;
    endfunction

    function void push(hbits_t bits);
      ring[ptr]    = bits[0];
      ring[ptr+1'b1] = bits[1];
      ptr += hptr_t'(`LFE_GHIST_BITS);
    endfunction

    function void rewrite(int index, block_t b);
      valid[index]        = 1'b1;
      tag[index]          = b.start;
      entry_end[index]    = b.end_hoff;
      entry_kind[index]   = b.kind;
      entry_taken[index]  = b.taken;
      entry_target[index] = b.next;
      if (b.kind == `LFE_XFER_COND) entry_counter[index] = b.taken ? 2'd2 : 2'd1;
      else entry_counter[index] = b.taken ? 2'd3 : 2'd0;
    endfunction

    function void train(block_t b);
      int index;

      if ({1'b0, b.end_hoff} <= {2'b0, b.start[`LFE_WIN_OFF_W-1:1]}) begin
        refused++;
        return;
      end

      index = find(b.start);
      if (index >= 0 && entry_end[index] == b.end_hoff && entry_kind[index] == b.kind &&
          b.kind == `LFE_XFER_COND) begin
        counter_updates++;
        if (b.taken) begin
          if (entry_counter[index] != 2'd3) entry_counter[index]++;
          entry_target[index] = b.next;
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
    endfunction

    // One rising edge. A commit is applied before a repair in the same cycle.
    function void step(inputs_t in);
      block_t b;

      if (!in.rst_n) begin
        reset();
        return;
      end

      if (in.trn_valid) begin
        b = unpack(in.trn_blk);
        committed_ptr = b.hptr + (b.taken ? hptr_t'(`LFE_GHIST_BITS) : '0);
      end

      if (in.rep_valid) begin
        if (in.rep_train) train(unpack(in.rep_blk));
        if (in.rep_none) begin
          ptr = committed_ptr;
        end else begin
          ptr = in.rep_hist_ptr;
          if (in.rep_hist_push) push(in.rep_hist_bits);
        end
        pc       = in.rep_target;
        p1_valid = 1'b0;
        started  = 1'b1;
      end else if (started && p1_valid && !in.ready) begin
        stalls++;
      end else if (started) begin
        b = predict(pc);
        if (find(pc) >= 0) hits++;
        else misses++;
        if (b.taken) push(b.hbits);
        p1       = b;
        p1_valid = 1'b1;
        pc       = b.next;
      end
    endfunction

  endclass

endpackage
