// Fetch target queue with redirect truncation, history repair and ordered commit.
`include "lfe_defs.vh"

module lfe_ftq #(
    parameter integer DEPTH = `LFE_FTQ_DEPTH,
    parameter integer IDX_W = `LFE_FTQ_IDX_W
) (
    input wire clk,
    input wire rst_n,

    // back-end redirect
    input wire                       s_redirect_valid,
    input wire [`LFE_RDR_KIND_W-1:0] s_redirect_kind,
    input wire                       s_redirect_ftq_valid,
    input wire [          IDX_W-1:0] s_redirect_ftq_idx,
    input wire [    `LFE_SLOT_W-1:0] s_redirect_slot,
    input wire [      `LFE_VA_W-1:0] s_redirect_pc,
    input wire                       s_redirect_rvc,
    input wire [    `LFE_XFER_W-1:0] s_redirect_xfer,
    input wire                       s_redirect_taken,
    input wire [      `LFE_VA_W-1:0] s_redirect_target,

    // commit
    input wire             s_commit_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the commit pointer is kept here, and the bound checker compares the index with it
    input wire [IDX_W-1:0] s_commit_ftq_idx,
    /* verilator lint_on UNUSEDSIGNAL */

    // P1 write
    input  wire                  bpu_wr_valid,
    output wire                  bpu_wr_ready,
    input  wire [`LFE_BLK_W-1:0] bpu_wr_blk,

    // fetch read
    output wire                  fetch_valid,
    input  wire                  fetch_ready,
    output wire [     IDX_W-1:0] fetch_idx,
    output wire [`LFE_BLK_W-1:0] fetch_blk,

    // prefetch read
    output wire                  pf_valid,
    input  wire                  pf_ready,
    output wire [     IDX_W-1:0] pf_idx,
    output wire [`LFE_BLK_W-1:0] pf_blk,

    // decode redirect
    input wire                   dec_rdr_valid,
    input wire [      IDX_W-1:0] dec_rdr_idx,
    input wire [`LFE_SLOT_W-1:0] dec_rdr_slot,
    input wire                   dec_rdr_at,
    input wire [  `LFE_VA_W-1:0] dec_rdr_pc,
    input wire [  `LFE_VA_W-1:0] dec_rdr_target,
    input wire [`LFE_HOFF_W-1:0] dec_rdr_end_hoff,
    input wire                   dec_rdr_taken,
    input wire [`LFE_XFER_W-1:0] dec_rdr_kind,

    // repair
    output wire                        rep_valid,
    output wire                        rep_none,
    output wire [       `LFE_VA_W-1:0] rep_target,
    output wire                        rep_train,
    output wire [      `LFE_BLK_W-1:0] rep_blk,
    output wire [`LFE_GHIST_PTR_W-1:0] rep_hist_ptr,
    output wire                        rep_hist_push,
    output wire [ `LFE_GHIST_BITS-1:0] rep_hist_bits,

    // training read-out
    output wire                  trn_valid,
    output wire [     IDX_W-1:0] trn_idx,
    output wire [`LFE_BLK_W-1:0] trn_blk
);

  // WIDTHS
  localparam integer PTR_W = IDX_W + 1;  // index plus wrap phase
  localparam integer BLK_W = `LFE_BLK_W;
  localparam integer VA_W = `LFE_VA_W;
  localparam integer HOFF_W = `LFE_HOFF_W;
  localparam integer XFER_W = `LFE_XFER_W;
  localparam integer HPTR_W = `LFE_GHIST_PTR_W;
  localparam integer HBITS_W = `LFE_GHIST_BITS;
  localparam integer WIN_OFF_W = `LFE_WIN_OFF_W;
  localparam integer WIN_W = VA_W - WIN_OFF_W;

  localparam integer IDX_SPAN = 1 << IDX_W;  // every index value
  localparam integer LAST_INT = DEPTH - 1;
  localparam [IDX_W-1:0] LAST_IDX = LAST_INT[IDX_W-1:0];
  localparam [IDX_W-1:0] IDX_ONE = {{(IDX_W - 1) {1'b0}}, 1'b1};
  localparam [WIN_W-1:0] WIN_ONE = {{(WIN_W - 1) {1'b0}}, 1'b1};
  localparam [WIN_OFF_W-1:0] STRADDLE_OFF = 5'd2;  // W + 34 is 2 bytes into the next window

  function [PTR_W-1:0] ptr_inc;
    input [PTR_W-1:0] ptr;
    begin
      if (ptr[IDX_W-1:0] == LAST_IDX) ptr_inc = {~ptr[IDX_W], {IDX_W{1'b0}}};
      else ptr_inc = {ptr[IDX_W], ptr[IDX_W-1:0] + IDX_ONE};
    end
  endfunction

  // Position relative to the commit pointer, which orders every live pointer.
  function [PTR_W-1:0] ptr_key;
    input [PTR_W-1:0] ptr;
    input [PTR_W-1:0] base;
    begin
      ptr_key = {ptr[IDX_W] ^ base[IDX_W], ptr[IDX_W-1:0]};
    end
  endfunction

  // Full pointer of a live entry named by its index.
  function [PTR_W-1:0] idx_ptr;
    input [IDX_W-1:0] idx;
    input [PTR_W-1:0] base;
    begin
      idx_ptr = {(idx >= base[IDX_W-1:0]) ? base[IDX_W] : ~base[IDX_W], idx};
    end
  endfunction

  `include "lfe_hist_hash.vh"

  // POINTERS
  reg [PTR_W-1:0] bpu_ptr_reg;
  reg [PTR_W-1:0] fetch_ptr_reg;
  reg [PTR_W-1:0] pf_ptr_reg;
  reg [PTR_W-1:0] commit_ptr_reg;
  reg [PTR_W-1:0] bpu_ptr_next;
  reg [PTR_W-1:0] fetch_ptr_next;
  reg [PTR_W-1:0] pf_ptr_next;

  // ENTRIES
  reg [BLK_W-1:0] entry_reg[0:DEPTH-1];

  // REDIRECT REGISTER
  reg rdr_valid_reg;
  reg rdr_named_reg;
  reg rdr_committed_reg;  // named entry committed in the same cycle
  reg [`LFE_RDR_KIND_W-1:0] rdr_kind_reg;
  reg [PTR_W-1:0] rdr_ptr_reg;
  reg rdr_first_reg;  // slot 0
  reg [VA_W-1:0] rdr_pc_reg;
  reg rdr_rvc_reg;
  reg [XFER_W-1:0] rdr_xfer_reg;
  reg rdr_taken_reg;
  reg [VA_W-1:0] rdr_target_reg;

  // TRAINING READ-OUT
  reg trn_valid_reg;
  reg [IDX_W-1:0] trn_idx_reg;

  // QUEUE STATE
  wire full = (bpu_ptr_reg[IDX_W-1:0] == commit_ptr_reg[IDX_W-1:0]) &&
              (bpu_ptr_reg[IDX_W] != commit_ptr_reg[IDX_W]);

  assign bpu_wr_ready = !full && !rep_valid;
  assign fetch_valid = (fetch_ptr_reg != bpu_ptr_reg) && !rep_valid;
  assign pf_valid = (pf_ptr_reg != bpu_ptr_reg) && !rep_valid;

  wire bpu_fire = bpu_wr_valid && bpu_wr_ready;
  wire fetch_fire = fetch_valid && fetch_ready;
  wire pf_fire = pf_valid && pf_ready;
  wire commit_fire = s_commit_valid && (commit_ptr_reg != fetch_ptr_reg);

  wire [PTR_W-1:0] commit_ptr_next = commit_fire ? ptr_inc(commit_ptr_reg) : commit_ptr_reg;

  // READ VIEW
  // Index values past the last entry read zero, so that every read of the entries stays in
  // range whatever index it is given.
  wire [BLK_W-1:0] entry_view[0:IDX_SPAN-1];

  genvar view;
  generate
    for (view = 0; view < IDX_SPAN; view = view + 1) begin : gen_view
      if (view < DEPTH) begin : gen_entry
        assign entry_view[view] = entry_reg[view];
      end else begin : gen_pad
        assign entry_view[view] = {BLK_W{1'b0}};
      end
    end
  endgenerate

  // READ PORTS
  assign fetch_idx = fetch_ptr_reg[IDX_W-1:0];
  assign fetch_blk = entry_view[fetch_idx];
  assign pf_idx = pf_ptr_reg[IDX_W-1:0];
  assign pf_blk = entry_view[pf_idx];

  // REDIRECT SAMPLE
  always @(posedge clk) begin
    if (!rst_n) begin
      rdr_valid_reg     <= 1'b0;
      rdr_named_reg     <= 1'b0;
      rdr_committed_reg <= 1'b0;
      rdr_kind_reg      <= `LFE_RDR_BRANCH;
      rdr_ptr_reg       <= {PTR_W{1'b0}};
      rdr_first_reg     <= 1'b0;
    end else begin
      rdr_valid_reg <= s_redirect_valid;
      if (s_redirect_valid) begin
        rdr_named_reg <= s_redirect_ftq_valid;
        rdr_committed_reg <= commit_fire && (s_redirect_ftq_idx == commit_ptr_reg[IDX_W-1:0]);
        rdr_kind_reg <= s_redirect_kind;
        rdr_ptr_reg <= idx_ptr(s_redirect_ftq_idx, commit_ptr_reg);
        rdr_first_reg <= (s_redirect_slot == {`LFE_SLOT_W{1'b0}});
      end
    end
  end

  // Redirect payload is read only while rdr_valid_reg is set.
  always @(posedge clk) begin
    if (s_redirect_valid) begin
      rdr_pc_reg     <= s_redirect_pc;
      rdr_rvc_reg    <= s_redirect_rvc;
      rdr_xfer_reg   <= s_redirect_xfer;
      rdr_taken_reg  <= s_redirect_taken;
      rdr_target_reg <= s_redirect_target;
    end
  end

  // REPAIR SOURCE
  // A registered back-end redirect wins over a decode redirect in the same cycle.
  wire be_rep = rdr_valid_reg;
  wire dec_rep = dec_rdr_valid && !rdr_valid_reg;
  wire rep_named = dec_rep || (be_rep && rdr_named_reg);

  assign rep_valid = be_rep || dec_rep;
  assign rep_none  = be_rep && !rdr_named_reg;

  wire [PTR_W-1:0] rep_ptr = be_rep ? rdr_ptr_reg : idx_ptr(dec_rdr_idx, commit_ptr_reg);
  wire [IDX_W-1:0] rep_idx = rep_ptr[IDX_W-1:0];
  wire [BLK_W-1:0] rep_entry = entry_view[rep_idx];
  wire [WIN_W-1:0] rep_win = rep_entry[`LFE_BLK_START_LSB+WIN_OFF_W+:WIN_W];

  wire rep_at = be_rep ? (rdr_kind_reg == `LFE_RDR_AT) : dec_rdr_at;
  wire rep_after = be_rep && (rdr_kind_reg == `LFE_RDR_AFTER);
  wire rep_first = be_rep ? rdr_first_reg : (dec_rdr_slot == {`LFE_SLOT_W{1'b0}});
  wire [VA_W-1:0] rep_pc = be_rep ? rdr_pc_reg : dec_rdr_pc;
  wire straddle_fix = dec_rep && dec_rdr_at;

  assign rep_target = be_rep ? rdr_target_reg : dec_rdr_target;

  // CORRECTED EXIT
  // The kept instruction ends 2 or 4 bytes after its PC, measured in halfwords from the
  // window base. Only PC[4:1] is needed because the instruction starts inside the window.
  wire [HOFF_W-1:0] be_end = {1'b0, rdr_pc_reg[4:1]} + (rdr_rvc_reg ? 5'd1 : 5'd2);
  wire [HOFF_W-1:0] at_end = {1'b0, rep_pc[4:1]};

  wire [HOFF_W-1:0] fix_end = rep_at ? at_end : (be_rep ? be_end : dec_rdr_end_hoff);
  wire fix_taken = !rep_at && !rep_after && (be_rep ? rdr_taken_reg : dec_rdr_taken);
  wire [XFER_W-1:0] fix_kind = (rep_at || rep_after) ? `LFE_XFER_NONE :
                               (be_rep ? rdr_xfer_reg : dec_rdr_kind);
  wire [VA_W-1:0] fix_next = rep_at ? rep_pc : rep_target;
  wire [HBITS_W-1:0] fix_hash = hist_hash(fix_end[3:0], fix_next[4:1]);
  wire [HBITS_W-1:0] fix_bits = fix_taken ? fix_hash : {HBITS_W{1'b0}};

  reg [BLK_W-1:0] fix_blk;
  always @* begin
    fix_blk = rep_entry;
    fix_blk[`LFE_BLK_NEXT_LSB+:VA_W] = fix_next;
    fix_blk[`LFE_BLK_END_LSB+:HOFF_W] = fix_end;
    fix_blk[`LFE_BLK_TAKEN_BIT] = fix_taken;
    fix_blk[`LFE_BLK_KIND_LSB+:XFER_W] = fix_kind;
    fix_blk[`LFE_BLK_HBITS_LSB+:HBITS_W] = fix_bits;
  end

  // A straddler cut off by a decode redirect is learned as a block that ends 2 bytes into
  // the next window, while the entry itself ends before the straddler.
  reg [BLK_W-1:0] train_blk;
  always @* begin
    train_blk = fix_blk;
    if (straddle_fix) begin
      train_blk[`LFE_BLK_NEXT_LSB+:VA_W]  = {rep_win + WIN_ONE, STRADDLE_OFF};
      train_blk[`LFE_BLK_END_LSB+:HOFF_W] = `LFE_HOFF_STRADDLE;
    end
  end

  assign rep_train = dec_rep || (be_rep && rdr_named_reg && !rep_at && !rep_after);
  assign rep_blk = train_blk;
  assign rep_hist_ptr = rep_entry[`LFE_BLK_HPTR_LSB+:HPTR_W];
  assign rep_hist_push = rep_named && fix_taken;
  assign rep_hist_bits = fix_bits;

  // TRUNCATION
  // An At at slot 0 removes the entry, unless that entry commits in the cycle of the
  // redirect, where commit goes first and the entry can only be left empty.
  wire rep_commits = (be_rep && rdr_committed_reg) || (commit_fire && (commit_ptr_reg == rep_ptr));
  wire rep_remove = rep_at && rep_first && !rep_commits;
  wire rep_rewrite = rep_named && !rep_remove;
  wire [PTR_W-1:0] rep_bpu_ptr = rep_remove ? rep_ptr : ptr_inc(rep_ptr);

  wire [PTR_W-1:0] fetch_key = ptr_key(fetch_ptr_reg, commit_ptr_reg);
  wire [PTR_W-1:0] pf_key = ptr_key(pf_ptr_reg, commit_ptr_reg);
  wire [PTR_W-1:0] rep_bpu_key = ptr_key(rep_bpu_ptr, commit_ptr_reg);

  // POINTER UPDATE
  reg [PTR_W-1:0] pf_ptr_adv;
  always @* begin
    pf_ptr_adv = pf_fire ? ptr_inc(pf_ptr_reg) : pf_ptr_reg;
    if (rep_none) begin
      bpu_ptr_next   = commit_ptr_next;
      fetch_ptr_next = commit_ptr_next;
      pf_ptr_next    = commit_ptr_next;
    end else if (rep_named) begin
      bpu_ptr_next   = rep_bpu_ptr;
      fetch_ptr_next = (fetch_key < rep_bpu_key) ? fetch_ptr_reg : rep_bpu_ptr;
      pf_ptr_next    = (pf_key < rep_bpu_key) ? pf_ptr_reg : rep_bpu_ptr;
    end else begin
      bpu_ptr_next   = bpu_fire ? ptr_inc(bpu_ptr_reg) : bpu_ptr_reg;
      fetch_ptr_next = fetch_fire ? ptr_inc(fetch_ptr_reg) : fetch_ptr_reg;
      // prefetch never trails fetch
      if (ptr_key(pf_ptr_adv, commit_ptr_reg) < ptr_key(fetch_ptr_next, commit_ptr_reg)) begin
        pf_ptr_next = fetch_ptr_next;
      end else begin
        pf_ptr_next = pf_ptr_adv;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bpu_ptr_reg    <= {PTR_W{1'b0}};
      fetch_ptr_reg  <= {PTR_W{1'b0}};
      pf_ptr_reg     <= {PTR_W{1'b0}};
      commit_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      bpu_ptr_reg    <= bpu_ptr_next;
      fetch_ptr_reg  <= fetch_ptr_next;
      pf_ptr_reg     <= pf_ptr_next;
      commit_ptr_reg <= commit_ptr_next;
    end
  end

  // ENTRY WRITE
  // Payload is read only between the commit and BPU pointers, so it is not reset. The BPU
  // write and the truncation never meet, because the BPU is held off during repair.
  always @(posedge clk) begin
    if (bpu_fire) begin
      entry_reg[bpu_ptr_reg[IDX_W-1:0]] <= bpu_wr_blk;
    end
    if (rep_rewrite) begin
      entry_reg[rep_idx][`LFE_BLK_NEXT_LSB+:VA_W] <= fix_next;
      entry_reg[rep_idx][`LFE_BLK_END_LSB+:HOFF_W] <= fix_end;
      entry_reg[rep_idx][`LFE_BLK_TAKEN_BIT] <= fix_taken;
      entry_reg[rep_idx][`LFE_BLK_KIND_LSB+:XFER_W] <= fix_kind;
      entry_reg[rep_idx][`LFE_BLK_HBITS_LSB+:HBITS_W] <= fix_bits;
    end
  end

  // TRAINING READ-OUT
  // An entry that commits at the edge where a redirect naming it is sampled is read out in
  // the repair cycle, so it is shown with the corrected exit and the committed history
  // pointer follows the correction.
  always @(posedge clk) begin
    if (!rst_n) begin
      trn_valid_reg <= 1'b0;
      trn_idx_reg   <= {IDX_W{1'b0}};
    end else begin
      trn_valid_reg <= commit_fire;
      if (commit_fire) trn_idx_reg <= commit_ptr_reg[IDX_W-1:0];
    end
  end

  wire trn_fixed = rep_rewrite && (rep_idx == trn_idx_reg);

  assign trn_valid = trn_valid_reg;
  assign trn_idx   = trn_idx_reg;
  assign trn_blk   = trn_fixed ? fix_blk : entry_view[trn_idx_reg];

endmodule
