// Micro-BTB: 64 fully associative entries in flops, looked up in P0.
`include "lfe_defs.vh"

module lfe_ubtb (
    input wire clk,
    input wire rst_n,

    // P0 lookup
    input  wire [        `LFE_VA_W-1:1] pc,
    output reg  [`LFE_UBTB_ENTRIES-1:0] hit,
    output reg  [      `LFE_HOFF_W-1:0] hit_end,
    output reg  [      `LFE_XFER_W-1:0] hit_kind,
    output reg  [        `LFE_VA_W-1:0] hit_next,
    output reg  [        `LFE_VA_W-1:1] hit_fall,
    output reg  [                  3:0] hit_xend,
    output reg  [  `LFE_GHIST_BITS-1:0] hit_xbits,
    output reg  [  `LFE_BLK_HCNT_W-1:0] hit_pre_cnt,
    output reg  [ `LFE_BLK_HBITS_W-1:0] hit_pre_bits,
    output wire                         hit_ctr_taken,  // counter 2 or 3
    output reg                          hit_taken,
    output reg                          hit_trace,
    output reg  [  `LFE_RAS_PCNT_W-1:0] hit_pcnt,
    output reg  [        `LFE_VA_W-1:0] hit_ptop,
    output reg  [  `LFE_UBTB_IDX_W-1:0] hit_idx,
    output reg                          hit_repaired,  // written by a repair, not yet confirmed

    // second block of a pair hit
    output reg                        hit_pair,
    output reg [     `LFE_HOFF_W-1:0] hit_b_end,
    output reg [     `LFE_XFER_W-1:0] hit_b_kind,
    output reg                        hit_b_taken,
    output reg [       `LFE_VA_W-1:0] hit_b_next,
    output reg [       `LFE_VA_W-1:1] hit_b_fall,
    output reg [ `LFE_BLK_HCNT_W-1:0] hit_b_count,
    output reg [`LFE_BLK_HBITS_W-1:0] hit_b_bits,
    output reg [ `LFE_RAS_PCNT_W-1:0] hit_b_pcnt,
    output reg [       `LFE_VA_W-1:0] hit_b_ptop,

    // repair training
    input  wire                         train_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the start and exit fields are read
    input  wire [       `LFE_BLK_W-1:0] train_blk,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                         train_en,
    output reg  [`LFE_UBTB_ENTRIES-1:0] train_hit,

    // P1 finds the BTB in agreement with a repaired entry
    input wire                       confirm_valid,
    input wire [`LFE_UBTB_IDX_W-1:0] confirm_idx,

    // P1 override write
    input wire                        p1_write,
    input wire                        p1_hit,
    input wire [ `LFE_UBTB_IDX_W-1:0] p1_idx,
    /* verilator lint_off UNUSEDSIGNAL */
    // block starts are even
    input wire [       `LFE_VA_W-1:0] p1_start,
    input wire [       `LFE_VA_W-1:0] blk_fall,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                        blk_trace,
    input wire [       `LFE_VA_W-1:0] blk_next,
    input wire [     `LFE_HOFF_W-1:0] blk_end,
    input wire                        blk_taken,
    input wire [     `LFE_XFER_W-1:0] blk_kind,
    input wire [                 3:0] exit_end,
    input wire [ `LFE_GHIST_BITS-1:0] exit_bits,
    input wire [ `LFE_BLK_HCNT_W-1:0] pre_count,
    input wire [`LFE_BLK_HBITS_W-1:0] pre_bits,
    input wire [ `LFE_RAS_PCNT_W-1:0] blk_pcnt,
    /* verilator lint_off UNUSEDSIGNAL */
    // return addresses are even
    input wire [       `LFE_VA_W-1:0] blk_ptop,
    /* verilator lint_on UNUSEDSIGNAL */

    // pair write: the entry of A, checked against its start, takes B
    input wire                        pair_write,
    input wire [ `LFE_UBTB_IDX_W-1:0] pair_idx,
    /* verilator lint_off UNUSEDSIGNAL */
    // block starts and return addresses are even
    input wire [       `LFE_VA_W-1:0] pair_start,
    input wire [       `LFE_VA_W-1:0] pair_fall,
    input wire [       `LFE_VA_W-1:0] pair_ptop,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [     `LFE_HOFF_W-1:0] pair_end,
    input wire [     `LFE_XFER_W-1:0] pair_kind,
    input wire                        pair_taken,
    input wire [       `LFE_VA_W-1:0] pair_next,
    input wire [ `LFE_BLK_HCNT_W-1:0] pair_count,
    input wire [`LFE_BLK_HBITS_W-1:0] pair_bits,
    input wire [ `LFE_RAS_PCNT_W-1:0] pair_pcnt,

    // pair cut: the entry describes A alone again
    input wire                       cut_valid,
    input wire [`LFE_UBTB_IDX_W-1:0] cut_idx
);

  // WIDTHS
  localparam integer VA_W = `LFE_VA_W;
  localparam integer HOFF_W = `LFE_HOFF_W;
  localparam integer XFER_W = `LFE_XFER_W;
  localparam integer HBITS_W = `LFE_GHIST_BITS;
  localparam integer PAIRS_W = `LFE_BLK_HBITS_W;
  localparam integer PCNT_W = `LFE_BLK_HCNT_W;
  localparam integer ENTRIES = `LFE_UBTB_ENTRIES;
  localparam integer UIDX_W = `LFE_UBTB_IDX_W;
  localparam integer WIN_OFF_W = `LFE_WIN_OFF_W;
  localparam integer WIN_W = VA_W - WIN_OFF_W;
  localparam integer TAG_W = VA_W - 1;
  localparam integer CTR_W = 2;
  localparam integer PCNT_RAS_W = `LFE_RAS_PCNT_W;

  localparam [WIN_W-1:0] WIN_ONE = {{(WIN_W - 1) {1'b0}}, 1'b1};
  localparam [CTR_W-1:0] CTR_MAX = 2'd3;
  localparam [CTR_W-1:0] CTR_WEAK_TAKEN = 2'd2;
  localparam [CTR_W-1:0] CTR_WEAK_NOT_TAKEN = 2'd1;
  localparam [CTR_W-1:0] CTR_MIN = 2'd0;
  localparam [UIDX_W-1:0] UIDX_ONE = {{(UIDX_W - 1) {1'b0}}, 1'b1};

  `include "lfe_hist_hash.vh"

  // ENTRIES
  reg [ENTRIES-1:0] ubtb_valid_reg;
  reg [ENTRIES-1:0] ubtb_taken_reg;
  reg [ENTRIES-1:0] ubtb_trace_reg;
  reg [TAG_W-1:0] ubtb_tag_reg[0:ENTRIES-1];  // block start VA[63:1]
  reg [HOFF_W-1:0] ubtb_end_reg[0:ENTRIES-1];
  reg [XFER_W-1:0] ubtb_kind_reg[0:ENTRIES-1];
  reg [VA_W-1:0] ubtb_next_reg[0:ENTRIES-1];  // taken target, or a trace block's next start
  reg [TAG_W-1:0] ubtb_fall_reg[0:ENTRIES-1];  // exit fall-through VA[63:1]
  reg [3:0] ubtb_xend_reg[0:ENTRIES-1];  // exit end address bits [4:1]
  reg [HBITS_W-1:0] ubtb_xbits_reg[0:ENTRIES-1];  // pair of the taken exit
  reg [PCNT_W-1:0] ubtb_pre_cnt_reg[0:ENTRIES-1];  // pairs before the exit
  reg [PAIRS_W-1:0] ubtb_pre_bits_reg[0:ENTRIES-1];
  reg [CTR_W-1:0] ubtb_ctr_reg[0:ENTRIES-1];
  reg [PCNT_RAS_W-1:0] ubtb_pcnt_reg[0:ENTRIES-1];  // embedded pushes
  reg [TAG_W-1:0] ubtb_ptop_reg[0:ENTRIES-1];  // VA[63:1] left on top by them
  reg [UIDX_W-1:0] ubtb_repl_reg;
  reg [ENTRIES-1:0] ubtb_repaired_reg;

  // PAIR PART
  reg [ENTRIES-1:0] pair_valid_reg;
  reg [ENTRIES-1:0] pair_taken_reg;
  reg [HOFF_W-1:0] pair_end_reg[0:ENTRIES-1];
  reg [XFER_W-1:0] pair_kind_reg[0:ENTRIES-1];
  reg [VA_W-1:0] pair_next_reg[0:ENTRIES-1];  // next PC C after B
  reg [TAG_W-1:0] pair_fall_reg[0:ENTRIES-1];
  reg [PCNT_W-1:0] pair_count_reg[0:ENTRIES-1];
  reg [PAIRS_W-1:0] pair_bits_reg[0:ENTRIES-1];
  reg [PCNT_RAS_W-1:0] pair_pcnt_reg[0:ENTRIES-1];
  reg [TAG_W-1:0] pair_ptop_reg[0:ENTRIES-1];

  // LOOKUP
  reg [CTR_W-1:0] hit_ctr;
  integer i;
  integer j;
  integer k;
  integer m;

  always @* begin
    hit          = {ENTRIES{1'b0}};
    hit_end      = {HOFF_W{1'b0}};
    hit_kind     = {XFER_W{1'b0}};
    hit_next     = {VA_W{1'b0}};
    hit_fall     = {TAG_W{1'b0}};
    hit_xend     = 4'd0;
    hit_xbits    = {HBITS_W{1'b0}};
    hit_pre_cnt  = {PCNT_W{1'b0}};
    hit_pre_bits = {PAIRS_W{1'b0}};
    hit_ctr      = {CTR_W{1'b0}};
    hit_taken    = 1'b0;
    hit_trace    = 1'b0;
    hit_pcnt     = {PCNT_RAS_W{1'b0}};
    hit_ptop     = {VA_W{1'b0}};
    hit_idx      = {UIDX_W{1'b0}};
    hit_repaired = 1'b0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      hit[i] = ubtb_valid_reg[i] && (ubtb_tag_reg[i] == pc);
      hit_end = hit_end | ({HOFF_W{hit[i]}} & ubtb_end_reg[i]);
      hit_kind = hit_kind | ({XFER_W{hit[i]}} & ubtb_kind_reg[i]);
      hit_next = hit_next | ({VA_W{hit[i]}} & ubtb_next_reg[i]);
      hit_fall = hit_fall | ({TAG_W{hit[i]}} & ubtb_fall_reg[i]);
      hit_xend = hit_xend | ({4{hit[i]}} & ubtb_xend_reg[i]);
      hit_xbits = hit_xbits | ({HBITS_W{hit[i]}} & ubtb_xbits_reg[i]);
      hit_pre_cnt = hit_pre_cnt | ({PCNT_W{hit[i]}} & ubtb_pre_cnt_reg[i]);
      hit_pre_bits = hit_pre_bits | ({PAIRS_W{hit[i]}} & ubtb_pre_bits_reg[i]);
      hit_ctr = hit_ctr | ({CTR_W{hit[i]}} & ubtb_ctr_reg[i]);
      hit_taken = hit_taken | (hit[i] & ubtb_taken_reg[i]);
      hit_trace = hit_trace | (hit[i] & ubtb_trace_reg[i]);
      hit_pcnt = hit_pcnt | ({PCNT_RAS_W{hit[i]}} & ubtb_pcnt_reg[i]);
      hit_ptop = hit_ptop | ({VA_W{hit[i]}} & {ubtb_ptop_reg[i], 1'b0});
      hit_idx = hit_idx | ({UIDX_W{hit[i]}} & i[UIDX_W-1:0]);
      hit_repaired = hit_repaired | (hit[i] & ubtb_repaired_reg[i]);
    end
  end

  // PAIR LOOKUP
  always @* begin
    hit_pair    = 1'b0;
    hit_b_end   = {HOFF_W{1'b0}};
    hit_b_kind  = {XFER_W{1'b0}};
    hit_b_taken = 1'b0;
    hit_b_next  = {VA_W{1'b0}};
    hit_b_fall  = {TAG_W{1'b0}};
    hit_b_count = {PCNT_W{1'b0}};
    hit_b_bits  = {PAIRS_W{1'b0}};
    hit_b_pcnt  = {PCNT_RAS_W{1'b0}};
    hit_b_ptop  = {VA_W{1'b0}};
    for (m = 0; m < ENTRIES; m = m + 1) begin
      hit_pair    = hit_pair | (hit[m] & pair_valid_reg[m]);
      hit_b_end   = hit_b_end | ({HOFF_W{hit[m]}} & pair_end_reg[m]);
      hit_b_kind  = hit_b_kind | ({XFER_W{hit[m]}} & pair_kind_reg[m]);
      hit_b_taken = hit_b_taken | (hit[m] & pair_taken_reg[m]);
      hit_b_next  = hit_b_next | ({VA_W{hit[m]}} & pair_next_reg[m]);
      hit_b_fall  = hit_b_fall | ({TAG_W{hit[m]}} & pair_fall_reg[m]);
      hit_b_count = hit_b_count | ({PCNT_W{hit[m]}} & pair_count_reg[m]);
      hit_b_bits  = hit_b_bits | ({PAIRS_W{hit[m]}} & pair_bits_reg[m]);
      hit_b_pcnt  = hit_b_pcnt | ({PCNT_RAS_W{hit[m]}} & pair_pcnt_reg[m]);
      hit_b_ptop  = hit_b_ptop | ({VA_W{hit[m]}} & {pair_ptop_reg[m], 1'b0});
    end
  end

  // MICRO-BTB TRAINING LOOKUP
  wire [  TAG_W-1:0] train_tag = train_blk[`LFE_BLK_START_LSB+1+:TAG_W];
  wire [   VA_W-1:0] train_next = train_blk[`LFE_BLK_NEXT_LSB+:VA_W];
  wire [ HOFF_W-1:0] train_end = train_blk[`LFE_BLK_END_LSB+:HOFF_W];
  wire               train_taken = train_blk[`LFE_BLK_TAKEN_BIT];
  wire [ XFER_W-1:0] train_kind = train_blk[`LFE_BLK_KIND_LSB+:XFER_W];

  reg  [ HOFF_W-1:0] train_old_end;
  reg  [ XFER_W-1:0] train_old_kind;
  reg                train_old_trace;
  reg  [  CTR_W-1:0] train_old_ctr;
  reg  [HBITS_W-1:0] train_old_xbits;
  reg  [ UIDX_W-1:0] train_hit_idx;

  always @* begin
    train_hit      = {ENTRIES{1'b0}};
    train_old_end  = {HOFF_W{1'b0}};
    train_old_kind = {XFER_W{1'b0}};
    train_old_ctr  = {CTR_W{1'b0}};
    train_hit_idx  = {UIDX_W{1'b0}};
    for (j = 0; j < ENTRIES; j = j + 1) begin
      train_hit[j]   = ubtb_valid_reg[j] && (ubtb_tag_reg[j] == train_tag);
      train_old_end  = train_old_end | ({HOFF_W{train_hit[j]}} & ubtb_end_reg[j]);
      train_old_kind = train_old_kind | ({XFER_W{train_hit[j]}} & ubtb_kind_reg[j]);
      train_old_ctr  = train_old_ctr | ({CTR_W{train_hit[j]}} & ubtb_ctr_reg[j]);
      train_hit_idx  = train_hit_idx | ({UIDX_W{train_hit[j]}} & j[UIDX_W-1:0]);
    end
  end

  always @* begin
    train_old_trace = 1'b0;
    train_old_xbits = {HBITS_W{1'b0}};
    for (k = 0; k < ENTRIES; k = k + 1) begin
      train_old_trace = train_old_trace | (train_hit[k] & ubtb_trace_reg[k]);
      train_old_xbits = train_old_xbits | ({HBITS_W{train_hit[k]}} & ubtb_xbits_reg[k]);
    end
  end

  // MICRO-BTB TRAINING
  // A repair trains window blocks only, because trace blocks are learned from P1. A block
  // whose end does not lie past its start would predict an empty block, so it is never
  // written.
  wire train_sane = (train_end > {1'b0, train_tag[3:0]}) && (train_end <= `LFE_HOFF_STRADDLE);
  assign train_en = train_valid && !train_blk[`LFE_BLK_TRACE_BIT] && train_sane;
  wire train_any = |train_hit;
  wire [UIDX_W-1:0] train_idx = train_any ? train_hit_idx : ubtb_repl_reg;
  wire train_cond = (train_kind == `LFE_XFER_COND);
  wire train_same = train_any && !train_old_trace && (train_old_end == train_end) &&
                    (train_old_kind == train_kind);

  // A not-taken conditional exit that is already stored only moves its counter and keeps
  // the taken target.
  wire train_keep_target = train_cond && !train_taken && train_same;

  reg [CTR_W-1:0] train_ctr;
  always @* begin
    if (!train_cond) begin
      train_ctr = {CTR_W{train_taken}};
    end else if (train_taken) begin
      if (!train_same) train_ctr = CTR_WEAK_TAKEN;
      else if (train_old_ctr == CTR_MAX) train_ctr = CTR_MAX;
      else train_ctr = train_old_ctr + 2'd1;
    end else begin
      if (!train_same) train_ctr = CTR_WEAK_NOT_TAKEN;
      else if (train_old_ctr == CTR_MIN) train_ctr = CTR_MIN;
      else train_ctr = train_old_ctr - 2'd1;
    end
  end

  // TRACE EXIT TARGET
  // P1 writes a trace block's jalr exit with the ITT's target, or with the micro-BTB's own
  // next PC when the ITT misses, so a wrong target would stay until the ITT learned it. A
  // repair that takes the same exit of the stored trace block therefore corrects its next PC
  // and exit pair in place, and leaves the rest of the entry as P1 wrote it.
  wire train_jalr = (train_kind == `LFE_XFER_JALR) || (train_kind == `LFE_XFER_ICALL);
  wire trace_fix = train_valid && train_blk[`LFE_BLK_TRACE_BIT] && train_any &&
                   train_old_trace && train_taken && train_jalr &&
                   (train_old_kind == train_kind) && (train_old_end[3:0] == train_end[3:0]);

  wire [WIN_W-1:0] train_win = train_tag[TAG_W-1:WIN_OFF_W-1];
  wire [TAG_W-1:0] train_fall = {
    train_end[HOFF_W-1] ? train_win + WIN_ONE : train_win, train_end[HOFF_W-2:0]
  };

  // MICRO-BTB WRITE
  // P1 writes the block it overrides with, into the entry that P0 hit or a new one. The
  // counter of a written block starts as for a new entry.
  wire ubtb_write = train_en || p1_write;
  wire ubtb_alloc = train_en ? !train_any : (p1_write && !p1_hit);
  wire [UIDX_W-1:0] wr_idx = train_en ? train_idx : (p1_hit ? p1_idx : ubtb_repl_reg);
  wire p1_cond = (blk_kind == `LFE_XFER_COND);
  wire [CTR_W-1:0] p1_ctr = p1_cond ? (blk_taken ? CTR_WEAK_TAKEN : CTR_WEAK_NOT_TAKEN) :
                                      {CTR_W{blk_taken}};

  wire [TAG_W-1:0] wr_tag = train_en ? train_tag : p1_start[VA_W-1:1];
  wire [HOFF_W-1:0] wr_end = train_en ? train_end : blk_end;
  wire [XFER_W-1:0] wr_kind = train_en ? train_kind : blk_kind;
  wire wr_taken = train_en ? train_taken : blk_taken;
  wire wr_trace = !train_en && blk_trace;
  wire [CTR_W-1:0] wr_ctr = train_en ? train_ctr : p1_ctr;
  wire wr_keep_next = train_en && train_keep_target;
  wire [VA_W-1:0] wr_next = train_en ? train_next : blk_next;
  wire [TAG_W-1:0] wr_fall = train_en ? train_fall : blk_fall[VA_W-1:1];
  wire [3:0] wr_xend = train_en ? train_end[3:0] : exit_end;
  wire [HBITS_W-1:0] train_xbits = hist_hash(train_end[3:0], train_next[4:1]);
  wire [HBITS_W-1:0] wr_xbits = !train_en ? exit_bits :
                                (wr_keep_next ? train_old_xbits : train_xbits);
  wire [PCNT_W-1:0] wr_pre_cnt = train_en ? {PCNT_W{1'b0}} : pre_count;
  wire [PAIRS_W-1:0] wr_pre_bits = train_en ? {PAIRS_W{1'b0}} : pre_bits;
  wire [PCNT_RAS_W-1:0] wr_pcnt = train_en ? {PCNT_RAS_W{1'b0}} : blk_pcnt;
  wire [TAG_W-1:0] wr_ptop = train_en ? {TAG_W{1'b0}} : blk_ptop[VA_W-1:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      ubtb_valid_reg <= {ENTRIES{1'b0}};
      ubtb_repl_reg  <= {UIDX_W{1'b0}};
    end else if (ubtb_write) begin
      ubtb_valid_reg[wr_idx] <= 1'b1;
      if (ubtb_alloc) ubtb_repl_reg <= ubtb_repl_reg + UIDX_ONE;
    end
  end

  // Entry payload is read only through a valid hit, so it is not reset.
  always @(posedge clk) begin
    if (ubtb_write) begin
      ubtb_tag_reg[wr_idx]      <= wr_tag;
      ubtb_end_reg[wr_idx]      <= wr_end;
      ubtb_kind_reg[wr_idx]     <= wr_kind;
      ubtb_taken_reg[wr_idx]    <= wr_taken;
      ubtb_trace_reg[wr_idx]    <= wr_trace;
      ubtb_ctr_reg[wr_idx]      <= wr_ctr;
      ubtb_fall_reg[wr_idx]     <= wr_fall;
      ubtb_xend_reg[wr_idx]     <= wr_xend;
      ubtb_xbits_reg[wr_idx]    <= wr_xbits;
      ubtb_pre_cnt_reg[wr_idx]  <= wr_pre_cnt;
      ubtb_pre_bits_reg[wr_idx] <= wr_pre_bits;
      ubtb_pcnt_reg[wr_idx]     <= wr_pcnt;
      ubtb_ptop_reg[wr_idx]     <= wr_ptop;
      if (!wr_keep_next) ubtb_next_reg[wr_idx] <= wr_next;
    end
    if (trace_fix) begin
      ubtb_next_reg[train_hit_idx]  <= train_next;
      ubtb_xbits_reg[train_hit_idx] <= train_xbits;
    end
  end

  // REPAIRED MARK
  // A repair's window block is marked so that P1 keeps it against BTB transfers that
  // contradict it. The BTB learns the block only when it commits, and an entry removed by the
  // repair never commits, so without the mark P1 would put the stale block back on every
  // refetch. P1 clears the mark once the BTB agrees, and its own writes replace the block.
  always @(posedge clk) begin
    if (!rst_n) begin
      ubtb_repaired_reg <= {ENTRIES{1'b0}};
    end else begin
      if (confirm_valid) ubtb_repaired_reg[confirm_idx] <= 1'b0;
      if (ubtb_write) ubtb_repaired_reg[wr_idx] <= train_en;
    end
  end

  // PAIR WRITE AND CUT
  // A pair is written only into the entry that still holds A, because the entry may have
  // been replaced since A was looked up. Every write of the entry's own block drops its pair,
  // and so does a repair that moves a trace block's exit target, which is B's start. The
  // clears come last, so they win over a pair write to the same entry.
  wire pair_match = ubtb_valid_reg[pair_idx] && (ubtb_tag_reg[pair_idx] == pair_start[VA_W-1:1]);
  wire pair_set = pair_write && pair_match;

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_valid_reg <= {ENTRIES{1'b0}};
    end else begin
      if (pair_set) pair_valid_reg[pair_idx] <= 1'b1;
      if (cut_valid) pair_valid_reg[cut_idx] <= 1'b0;
      if (ubtb_write) pair_valid_reg[wr_idx] <= 1'b0;
      if (trace_fix) pair_valid_reg[train_hit_idx] <= 1'b0;
    end
  end

  // Pair payload is read only through a valid pair, so it is not reset.
  always @(posedge clk) begin
    if (pair_set) begin
      pair_end_reg[pair_idx]   <= pair_end;
      pair_kind_reg[pair_idx]  <= pair_kind;
      pair_taken_reg[pair_idx] <= pair_taken;
      pair_next_reg[pair_idx]  <= pair_next;
      pair_fall_reg[pair_idx]  <= pair_fall[VA_W-1:1];
      pair_count_reg[pair_idx] <= pair_count;
      pair_bits_reg[pair_idx]  <= pair_bits;
      pair_pcnt_reg[pair_idx]  <= pair_pcnt;
      pair_ptop_reg[pair_idx]  <= pair_ptop[VA_W-1:1];
    end
  end

  assign hit_ctr_taken = hit_ctr[1];

endmodule
