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
    input wire             s_commit_second,

    // older BPU write
    input  wire                  bpu_wr_valid,
    output wire                  bpu_wr_ready,
    input  wire [`LFE_BLK_W-1:0] bpu_wr_blk,
    /* verilator lint_off UNUSEDSIGNAL */
    // fall-through addresses are even
    input  wire [ `LFE_VA_W-1:0] bpu_wr_fall,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                  bpu_wr_take,

    // younger BPU write, only with the older one
    input  wire                  bpu_wr2_valid,
    output wire                  bpu_wr2_ready,
    input  wire [`LFE_BLK_W-1:0] bpu_wr2_blk,
    /* verilator lint_off UNUSEDSIGNAL */
    // fall-through addresses are even
    input  wire [ `LFE_VA_W-1:0] bpu_wr2_fall,
    /* verilator lint_on UNUSEDSIGNAL */

    // fetch read
    output wire                  fetch_valid,
    input  wire                  fetch_ready,
    output wire [     IDX_W-1:0] fetch_idx,
    output wire [`LFE_BLK_W-1:0] fetch_blk,

    // second fetch read, the entry after the fetch head
    output wire                  fetch2_valid,
    input  wire                  fetch2_ready,
    output wire [     IDX_W-1:0] fetch2_idx,
    output wire [`LFE_BLK_W-1:0] fetch2_blk,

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

    // trace name-mismatch redirect
    input wire             trc_rdr_valid,
    input wire [IDX_W-1:0] trc_rdr_idx,

    // trace lines killed or rewritten
    input wire [`LFE_TC_LINES-1:0] tc_chg_vec,

    // repair
    output wire                        rep_valid,
    output wire                        rep_none,
    output wire                        rep_snap_valid,
    output wire [       `LFE_VA_W-1:0] rep_target,
    output wire                        rep_train,
    output wire [      `LFE_BLK_W-1:0] rep_blk,
    output wire [`LFE_GHIST_PTR_W-1:0] rep_hist_ptr,
    output wire [ `LFE_BLK_HCNT_W-1:0] rep_hist_cnt,
    output wire [`LFE_BLK_HBITS_W-1:0] rep_hist_bits,
    output wire [                 1:0] rep_ras_op,
    output wire [       `LFE_VA_W-1:0] rep_ras_addr,
    output wire                        rep_tc_suppress,
    output wire [           IDX_W-1:0] rep_idx,
    output wire [     `LFE_SLOT_W-1:0] rep_slot,
    output wire                        rep_at,

    // training read-out
    output wire                  trn_valid,
    output wire [`LFE_BLK_W-1:0] trn_blk,
    output wire [ `LFE_VA_W-1:0] trn_fall,
    output wire                  trn2_valid,
    output wire [`LFE_BLK_W-1:0] trn2_blk,
    output wire [ `LFE_VA_W-1:0] trn2_fall
);

  // WIDTHS
  localparam integer PTR_W = IDX_W + 1;  // index plus wrap phase
  localparam integer BLK_W = `LFE_BLK_W;
  localparam integer VA_W = `LFE_VA_W;
  localparam integer HOFF_W = `LFE_HOFF_W;
  localparam integer XFER_W = `LFE_XFER_W;
  localparam integer SLOT_W = `LFE_SLOT_W;
  localparam integer HPTR_W = `LFE_GHIST_PTR_W;
  localparam integer HBITS_W = `LFE_GHIST_BITS;
  localparam integer PAIRS_W = `LFE_BLK_HBITS_W;
  localparam integer PCNT_W = `LFE_BLK_HCNT_W;
  localparam integer WIN_OFF_W = `LFE_WIN_OFF_W;
  localparam integer WIN_W = VA_W - WIN_OFF_W;
  localparam integer XRECS = `LFE_XRECS;
  localparam integer XREC_W = `LFE_XREC_W;
  localparam integer XPOS_W = `LFE_XREC_POS_W;
  localparam integer TLEN_W = `LFE_TC_LEN_W;
  localparam integer FALL_W = VA_W - 1;

  localparam integer IDX_SPAN = 1 << IDX_W;  // every index value
  localparam integer LAST_INT = DEPTH - 1;
  localparam [IDX_W-1:0] LAST_IDX = LAST_INT[IDX_W-1:0];
  localparam [IDX_W-1:0] IDX_ONE = {{(IDX_W - 1) {1'b0}}, 1'b1};
  localparam [WIN_W-1:0] WIN_ONE = {{(WIN_W - 1) {1'b0}}, 1'b1};
  localparam [WIN_OFF_W-1:0] STRADDLE_OFF = 5'd2;  // W + 34 is 2 bytes into the next window
  localparam [PCNT_W-1:0] PAIRS_MAX = 2'd3;

  // return-stack actions
  localparam [1:0] RAS_NONE = 2'd0;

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

  `include "lfe_ras_action.vh"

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
  reg [FALL_W-1:0] fall_reg[0:DEPTH-1];  // exit fall-through VA[63:1]

  // REDIRECT REGISTER
  reg rdr_valid_reg;
  reg rdr_named_reg;
  reg rdr_committed_reg;  // named entry committed in the same cycle
  reg [`LFE_RDR_KIND_W-1:0] rdr_kind_reg;
  reg [PTR_W-1:0] rdr_ptr_reg;
  reg [SLOT_W-1:0] rdr_slot_reg;
  reg [VA_W-1:0] rdr_pc_reg;
  reg [VA_W-1:0] rdr_end_addr_reg;  // pc + 2 or pc + 4
  reg rdr_rvc_reg;
  reg [XFER_W-1:0] rdr_xfer_reg;
  reg rdr_taken_reg;
  reg [VA_W-1:0] rdr_target_reg;

  // TRAINING READ-OUT
  reg trn_valid_reg;
  reg [IDX_W-1:0] trn_idx_reg;
  reg trn2_valid_reg;
  reg [IDX_W-1:0] trn2_idx_reg;

  // QUEUE STATE
  wire full = (bpu_ptr_reg[IDX_W-1:0] == commit_ptr_reg[IDX_W-1:0]) &&
              (bpu_ptr_reg[IDX_W] != commit_ptr_reg[IDX_W]);

  // second pointers, one entry on
  wire [PTR_W-1:0] bpu2_ptr = ptr_inc(bpu_ptr_reg);
  wire [PTR_W-1:0] fetch2_ptr = ptr_inc(fetch_ptr_reg);
  wire [PTR_W-1:0] commit2_ptr = ptr_inc(commit_ptr_reg);

  wire one_left = (bpu2_ptr[IDX_W-1:0] == commit_ptr_reg[IDX_W-1:0]) &&
                  (bpu2_ptr[IDX_W] != commit_ptr_reg[IDX_W]);

  assign bpu_wr_ready = !full && !rep_valid;
  assign bpu_wr2_ready = !full && !one_left && !rep_valid;
  assign fetch_valid = (fetch_ptr_reg != bpu_ptr_reg) && !rep_valid;
  assign fetch2_valid = fetch_valid && (fetch2_ptr != bpu_ptr_reg);
  assign pf_valid = (pf_ptr_reg != bpu_ptr_reg) && !rep_valid;

  wire bpu_fire = bpu_wr_valid && bpu_wr_ready;
  wire bpu2_fire = bpu_fire && bpu_wr2_valid && bpu_wr2_ready;
  wire take_fire = bpu_fire && bpu_wr_take;
  wire fetch_fire = fetch_valid && fetch_ready;
  wire fetch2_fire = fetch_fire && fetch2_valid && fetch2_ready;
  wire pf_fire = pf_valid && pf_ready;
  wire commit_fire = s_commit_valid && (commit_ptr_reg != fetch_ptr_reg);
  wire commit2_fire = commit_fire && s_commit_second && (commit2_ptr != fetch_ptr_reg);

  reg [PTR_W-1:0] commit_ptr_next;
  always @* begin
    if (commit2_fire) commit_ptr_next = ptr_inc(commit2_ptr);
    else if (commit_fire) commit_ptr_next = commit2_ptr;
    else commit_ptr_next = commit_ptr_reg;
  end

  // READ VIEW
  // Index values past the last entry read zero, so that every read of the entries stays in
  // range whatever index it is given.
  wire [BLK_W-1:0] entry_view[0:IDX_SPAN-1];
  wire [FALL_W-1:0] fall_view[0:IDX_SPAN-1];

  genvar view;
  generate
    for (view = 0; view < IDX_SPAN; view = view + 1) begin : gen_view
      if (view < DEPTH) begin : gen_entry
        assign entry_view[view] = entry_reg[view];
        assign fall_view[view]  = fall_reg[view];
      end else begin : gen_pad
        assign entry_view[view] = {BLK_W{1'b0}};
        assign fall_view[view]  = {FALL_W{1'b0}};
      end
    end
  endgenerate

  // READ PORTS
  // The fetch port reads through a one-hot copy of the fetch index, because F0 runs on from
  // this read through the ITLB to the I-cache macro address.
  reg [DEPTH-1:0] fetch_sel_reg;
  wire [DEPTH-1:0] fetch2_sel = {fetch_sel_reg[DEPTH-2:0], fetch_sel_reg[DEPTH-1]};
  reg [BLK_W-1:0] fetch_read;
  reg [BLK_W-1:0] fetch2_read;
  integer read_index;

  always @* begin
    fetch_read  = {BLK_W{1'b0}};
    fetch2_read = {BLK_W{1'b0}};
    for (read_index = 0; read_index < DEPTH; read_index = read_index + 1) begin
      fetch_read  = fetch_read | ({BLK_W{fetch_sel_reg[read_index]}} & entry_reg[read_index]);
      fetch2_read = fetch2_read | ({BLK_W{fetch2_sel[read_index]}} & entry_reg[read_index]);
    end
  end

  assign fetch_idx = fetch_ptr_reg[IDX_W-1:0];
  assign fetch_blk = fetch_read;
  assign fetch2_idx = fetch2_ptr[IDX_W-1:0];
  assign fetch2_blk = fetch2_read;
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
      rdr_slot_reg      <= {SLOT_W{1'b0}};
    end else begin
      rdr_valid_reg <= s_redirect_valid;
      if (s_redirect_valid) begin
        rdr_named_reg <= s_redirect_ftq_valid;
        rdr_committed_reg <= (commit_fire && (s_redirect_ftq_idx == commit_ptr_reg[IDX_W-1:0])) ||
                             (commit2_fire && (s_redirect_ftq_idx == commit2_ptr[IDX_W-1:0]));
        rdr_kind_reg <= s_redirect_kind;
        rdr_ptr_reg <= idx_ptr(s_redirect_ftq_idx, commit_ptr_reg);
        rdr_slot_reg <= s_redirect_slot;
      end
    end
  end

  // Redirect payload is read only while rdr_valid_reg is set.
  always @(posedge clk) begin
    if (s_redirect_valid) begin
      rdr_pc_reg       <= s_redirect_pc;
      rdr_end_addr_reg <= s_redirect_pc + (s_redirect_rvc ? 64'd2 : 64'd4);
      rdr_rvc_reg      <= s_redirect_rvc;
      rdr_xfer_reg     <= s_redirect_xfer;
      rdr_taken_reg    <= s_redirect_taken;
      rdr_target_reg   <= s_redirect_target;
    end
  end

  // REPAIR SOURCE
  // A registered back-end redirect wins over a decode redirect, and both win over a trace
  // name mismatch in the same cycle.
  wire be_rep = rdr_valid_reg;
  wire dec_rep = dec_rdr_valid && !rdr_valid_reg;
  wire trc_rep = trc_rdr_valid && !rdr_valid_reg && !dec_rdr_valid;
  wire rep_named = dec_rep || trc_rep || (be_rep && rdr_named_reg);

  assign rep_valid = be_rep || dec_rep || trc_rep;
  assign rep_none  = be_rep && !rdr_named_reg;

  wire [PTR_W-1:0] rep_ptr = be_rep ? rdr_ptr_reg : idx_ptr(
      dec_rep ? dec_rdr_idx : trc_rdr_idx, commit_ptr_reg
  );

  // A repair that names no entry reads the oldest uncommitted entry, whose snapshot is the
  // state after every committed block.
  wire [IDX_W-1:0] rep_read_idx = rep_none ? commit_ptr_reg[IDX_W-1:0] : rep_ptr[IDX_W-1:0];
  wire [BLK_W-1:0] rep_entry = entry_view[rep_read_idx];
  wire [WIN_W-1:0] rep_win = rep_entry[`LFE_BLK_START_LSB+WIN_OFF_W+:WIN_W];
  wire rep_trace = rep_entry[`LFE_BLK_TRACE_BIT];

  assign rep_idx = rep_ptr[IDX_W-1:0];
  assign rep_slot = be_rep ? rdr_slot_reg : (dec_rep ? dec_rdr_slot : {SLOT_W{1'b0}});
  assign rep_at = be_rep ? (rdr_kind_reg == `LFE_RDR_AT) : (dec_rep ? dec_rdr_at : 1'b1);
  assign rep_snap_valid = rep_named || (commit_ptr_reg != bpu_ptr_reg);
  assign rep_tc_suppress = trc_rep;

  wire rep_after = be_rep && (rdr_kind_reg == `LFE_RDR_AFTER);
  wire rep_first = rep_slot == {SLOT_W{1'b0}};
  wire [VA_W-1:0] rep_pc = be_rep ? rdr_pc_reg : dec_rdr_pc;
  wire straddle_fix = dec_rep && dec_rdr_at;

  assign rep_target = be_rep ? rdr_target_reg :
                      (dec_rep ? dec_rdr_target : rep_entry[`LFE_BLK_START_LSB+:VA_W]);

  // CORRECTED EXIT
  // The kept instruction ends 2 or 4 bytes after its PC, measured in halfwords from the
  // window base. Only PC[4:1] is needed because the instruction starts inside the window.
  wire [HOFF_W-1:0] be_end = {1'b0, rdr_pc_reg[4:1]} + (rdr_rvc_reg ? 5'd1 : 5'd2);
  wire [HOFF_W-1:0] at_end = {1'b0, rep_pc[4:1]};

  wire [HOFF_W-1:0] fix_end = rep_at ? at_end : (be_rep ? be_end : dec_rdr_end_hoff);
  wire fix_taken = !rep_at && (be_rep ? rdr_taken_reg : dec_rdr_taken);
  wire [XFER_W-1:0] fix_kind = rep_at ? `LFE_XFER_NONE : (be_rep ? rdr_xfer_reg : dec_rdr_kind);
  wire [VA_W-1:0] fix_next = rep_at ? rep_pc : rep_target;
  wire [HBITS_W-1:0] fix_hash = hist_hash(fix_end[3:0], fix_next[4:1]);

  // KEPT TRANSFER RECORDS
  // A trace entry keeps the records before the redirect slot, and the slot itself unless it
  // is squashed. A window entry keeps the records that end at or before the cut.
  wire [SLOT_W-1:0] slot_plus_one = rep_slot + {{(SLOT_W - 1) {1'b0}}, 1'b1};
  wire [SLOT_W-1:0] fix_len = rep_at ? rep_slot : slot_plus_one;

  // A decode redirect also drops the records that the decoded bytes contradict, because a
  // repair or commit that ends the entry at one would apply its stale return-stack action.
  // A conditional is kept, and so is a record at the new end of predecode's kind.
  wire [XPOS_W-1:0] exit_pos = rep_trace ? {1'b0, rep_slot} : fix_end;
  wire exit_rec_due = ras_action(fix_kind) != RAS_NONE;

  reg [XRECS*XREC_W-1:0] fix_xrec;
  reg [XRECS-1:0] pre_taken;  // kept taken records before the redirect slot
  reg [XFER_W-1:0] rec_kind;
  reg rec_decoded;
  reg rec_free;
  reg exit_recorded;
  integer r;

  always @* begin
    fix_xrec  = rep_entry[`LFE_BLK_XREC_LSB+:XRECS*XREC_W];
    pre_taken = {XRECS{1'b0}};
    for (r = 0; r < XRECS; r = r + 1) begin
      rec_kind = fix_xrec[r*XREC_W+`LFE_XREC_KIND_LSB+:XFER_W];
      rec_decoded = (rec_kind == `LFE_XFER_COND) ||
                    (!dec_rdr_at && (rec_kind == dec_rdr_kind) &&
                     (fix_xrec[r*XREC_W+`LFE_XREC_POS_LSB+:XPOS_W] == fix_end));
      if (rep_trace) begin
        if ({1'b0, fix_xrec[r*XREC_W+`LFE_XREC_POS_LSB+:XPOS_W]} >= {2'b0, fix_len}) begin
          fix_xrec[r*XREC_W+`LFE_XREC_VALID_BIT] = 1'b0;
        end
        pre_taken[r] = fix_xrec[r*XREC_W+`LFE_XREC_VALID_BIT] &&
                       fix_xrec[r*XREC_W+`LFE_XREC_TAKEN_BIT] &&
                       (fix_xrec[r*XREC_W+`LFE_XREC_POS_LSB+:XPOS_W] < {1'b0, rep_slot});
      end else if ((fix_xrec[r*XREC_W+`LFE_XREC_POS_LSB+:XPOS_W] > fix_end) ||
                   (dec_rep && !rec_decoded)) begin
        fix_xrec[r*XREC_W+`LFE_XREC_VALID_BIT] = 1'b0;
      end
    end

    // A Branch or After that ends the entry at a call, return or co-routine also leaves a record
    // of that kind at the exit. One that the BPU did not predict gets a record marked not taken,
    // so that training still sees it as unpredicted.
    exit_recorded = !exit_rec_due;
    for (r = 0; r < XRECS; r = r + 1) begin
      rec_kind = fix_xrec[r*XREC_W+`LFE_XREC_KIND_LSB+:XFER_W];
      rec_free = !fix_xrec[r*XREC_W+`LFE_XREC_VALID_BIT] ||
                 (fix_xrec[r*XREC_W+`LFE_XREC_POS_LSB+:XPOS_W] == exit_pos);
      if (!exit_recorded && rec_free) begin
        if (!fix_xrec[r*XREC_W+`LFE_XREC_VALID_BIT] || (rec_kind != fix_kind)) begin
          fix_xrec[r*XREC_W+:XREC_W] = {XREC_W{1'b0}};
          fix_xrec[r*XREC_W+`LFE_XREC_VALID_BIT] = 1'b1;
          fix_xrec[r*XREC_W+`LFE_XREC_POS_LSB+:XPOS_W] = exit_pos;
          fix_xrec[r*XREC_W+`LFE_XREC_KIND_LSB+:XFER_W] = fix_kind;
        end
        exit_recorded = 1'b1;
      end
    end
  end

  // REAPPLIED HISTORY PAIRS
  // Taken records before the redirect slot of a trace entry in program order, then the
  // redirecting transfer itself when it is kept taken.
  reg [PAIRS_W-1:0] fix_pairs;
  reg [ PCNT_W-1:0] fix_count;

  always @* begin
    fix_pairs = {PAIRS_W{1'b0}};
    fix_count = {PCNT_W{1'b0}};
    for (r = 0; r < XRECS; r = r + 1) begin
      if (pre_taken[r] && fix_count != PAIRS_MAX) begin
        fix_pairs[fix_count*HBITS_W+:HBITS_W] = fix_xrec[r*XREC_W+`LFE_XREC_HBITS_LSB+:HBITS_W];
        fix_count = fix_count + 2'd1;
      end
    end
    if (fix_taken && fix_count != PAIRS_MAX) begin
      fix_pairs[fix_count*HBITS_W+:HBITS_W] = fix_hash;
      fix_count = fix_count + 2'd1;
    end
    if (!rep_named || trc_rep) begin
      fix_pairs = {PAIRS_W{1'b0}};
      fix_count = {PCNT_W{1'b0}};
    end
  end

  reg [BLK_W-1:0] fix_blk;
  always @* begin
    fix_blk = rep_entry;
    fix_blk[`LFE_BLK_NEXT_LSB+:VA_W] = fix_next;
    fix_blk[`LFE_BLK_END_LSB+:HOFF_W] = fix_end;
    fix_blk[`LFE_BLK_TAKEN_BIT] = fix_taken;
    fix_blk[`LFE_BLK_KIND_LSB+:XFER_W] = fix_kind;
    fix_blk[`LFE_BLK_HBITS_LSB+:PAIRS_W] = fix_pairs;
    fix_blk[`LFE_BLK_HCNT_LSB+:PCNT_W] = fix_count;
    fix_blk[`LFE_BLK_XREC_LSB+:XRECS*XREC_W] = fix_xrec;
    if (rep_trace) fix_blk[`LFE_BLK_TLEN_LSB+:TLEN_W] = fix_len;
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
  assign rep_hist_cnt = fix_count;
  assign rep_hist_bits = fix_pairs;

  // RETURN-STACK ACTION
  // A call or return named by a back-end Branch or After, or by a decode Branch, is applied
  // after the restore. The rewritten exit then has that kind, so the return stack does not take
  // the action a second time from the exit record. A decode redirect gives its end in halfwords
  // from the entry's window base. The end address also becomes the rewritten entry's
  // fall-through, which the return stack pushes at commit.
  wire [VA_W-1:0] dec_end_addr = {
    dec_rdr_end_hoff[HOFF_W-1] ? rep_win + WIN_ONE : rep_win, dec_rdr_end_hoff[HOFF_W-2:0], 1'b0
  };
  wire ras_branch = (be_rep && rdr_named_reg && !rep_at) || (dec_rep && !dec_rdr_at);

  assign rep_ras_op   = ras_branch ? ras_action(fix_kind) : RAS_NONE;
  assign rep_ras_addr = be_rep ? rdr_end_addr_reg : dec_end_addr;

  // TRUNCATION
  // An At at slot 0 removes the entry, unless that entry commits in the cycle of the
  // redirect, where commit goes first and the entry can only be left empty.
  wire rep_commits = (be_rep && rdr_committed_reg) ||
                     (commit_fire && (commit_ptr_reg == rep_ptr)) ||
                     (commit2_fire && (commit2_ptr == rep_ptr));
  wire rep_remove = rep_at && rep_first && !rep_commits;
  wire rep_rewrite = rep_named && !rep_remove;
  wire [PTR_W-1:0] rep_bpu_ptr = rep_remove ? rep_ptr : ptr_inc(rep_ptr);

  wire [PTR_W-1:0] fetch_key = ptr_key(fetch_ptr_reg, commit_ptr_reg);
  wire [PTR_W-1:0] pf_key = ptr_key(pf_ptr_reg, commit_ptr_reg);
  wire [PTR_W-1:0] bpu_key = ptr_key(bpu_ptr_reg, commit_ptr_reg);
  wire [PTR_W-1:0] rep_bpu_key = ptr_key(rep_bpu_ptr, commit_ptr_reg);

  // POINTER UPDATE
  wire pf_at_fetch = (pf_ptr_reg == fetch_ptr_reg);
  wire pf_at_fetch2 = (pf_ptr_reg == fetch2_ptr);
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
      bpu_ptr_next = bpu2_fire ? ptr_inc(bpu2_ptr) : (bpu_fire ? bpu2_ptr : bpu_ptr_reg);
      // Prefetch never trails fetch. It is at or ahead of fetch, so only a fetch move from
      // its own entry, or a double move from the next one, drags it, and no pointer compare
      // waits for fetch_ready.
      if (fetch2_fire) begin
        fetch_ptr_next = ptr_inc(fetch2_ptr);
        pf_ptr_next    = (pf_at_fetch || pf_at_fetch2) ? ptr_inc(fetch2_ptr) : pf_ptr_adv;
      end else begin
        fetch_ptr_next = (fetch_fire || take_fire) ? fetch2_ptr : fetch_ptr_reg;
        pf_ptr_next = (pf_at_fetch && (fetch_fire || take_fire)) ? fetch2_ptr : pf_ptr_adv;
      end
    end
  end

  // The one-hot fetch index follows fetch_ptr_next, and a fetch move only rotates it.
  localparam [DEPTH-1:0] SEL_FIRST = {{(DEPTH - 1) {1'b0}}, 1'b1};
  reg [DEPTH-1:0] fetch_sel_next;

  always @* begin
    if (rep_none) begin
      fetch_sel_next = SEL_FIRST << commit_ptr_next[IDX_W-1:0];
    end else if (rep_named) begin
      fetch_sel_next = (fetch_key < rep_bpu_key) ? fetch_sel_reg :
          SEL_FIRST << rep_bpu_ptr[IDX_W-1:0];
    end else if (fetch2_fire) begin
      fetch_sel_next = {fetch_sel_reg[DEPTH-3:0], fetch_sel_reg[DEPTH-1:DEPTH-2]};
    end else if (fetch_fire || take_fire) begin
      fetch_sel_next = {fetch_sel_reg[DEPTH-2:0], fetch_sel_reg[DEPTH-1]};
    end else begin
      fetch_sel_next = fetch_sel_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_sel_reg <= SEL_FIRST;
    end else begin
      fetch_sel_reg <= fetch_sel_next;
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

  // TRACE MARKS
  // An unfetched trace entry, or the one being written, that names a killed or rewritten line
  // gets its mark, so that fetch takes the name-mismatch redirect whatever name it finds.
  function chg_hit;
    input trace;
    input [`LFE_TC_SET_W-1:0] set;
    input [`LFE_TC_WAY_W-1:0] way;
    input [`LFE_TC_LINES-1:0] chg;
    begin
      chg_hit = trace && chg[{set, way}];
    end
  endfunction

  reg [DEPTH-1:0] mark_set;
  integer e;

  always @* begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      mark_set[e] = chg_hit(
        entry_reg[e][`LFE_BLK_TRACE_BIT],
        entry_reg[e][`LFE_BLK_TSET_LSB+:`LFE_TC_SET_W],
        entry_reg[e][`LFE_BLK_TWAY_LSB+:`LFE_TC_WAY_W],
        tc_chg_vec
      ) && (ptr_key(
        idx_ptr(e[IDX_W-1:0], commit_ptr_reg), commit_ptr_reg
      ) >= fetch_key) && (ptr_key(
        idx_ptr(e[IDX_W-1:0], commit_ptr_reg), commit_ptr_reg
      ) < bpu_key);
    end
  end

  reg [BLK_W-1:0] wr_blk;
  reg [BLK_W-1:0] wr2_blk;
  always @* begin
    wr_blk = bpu_wr_blk;
    if (chg_hit(
            bpu_wr_blk[`LFE_BLK_TRACE_BIT],
            bpu_wr_blk[`LFE_BLK_TSET_LSB+:`LFE_TC_SET_W],
            bpu_wr_blk[`LFE_BLK_TWAY_LSB+:`LFE_TC_WAY_W],
            tc_chg_vec
        )) begin
      wr_blk[`LFE_BLK_TMARK_BIT] = 1'b1;
    end
    wr2_blk = bpu_wr2_blk;
    if (chg_hit(
            bpu_wr2_blk[`LFE_BLK_TRACE_BIT],
            bpu_wr2_blk[`LFE_BLK_TSET_LSB+:`LFE_TC_SET_W],
            bpu_wr2_blk[`LFE_BLK_TWAY_LSB+:`LFE_TC_WAY_W],
            tc_chg_vec
        )) begin
      wr2_blk[`LFE_BLK_TMARK_BIT] = 1'b1;
    end
  end

  // ENTRY WRITE
  // Payload is read only between the commit and BPU pointers, so it is not reset. The BPU
  // write and the truncation never meet, because the BPU is held off during repair, and a
  // mark never lands on the entry being written or on a named one, which is fetched.
  always @(posedge clk) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (mark_set[e]) entry_reg[e][`LFE_BLK_TMARK_BIT] <= 1'b1;
    end
    if (bpu_fire) begin
      entry_reg[bpu_ptr_reg[IDX_W-1:0]] <= wr_blk;
      fall_reg[bpu_ptr_reg[IDX_W-1:0]]  <= bpu_wr_fall[VA_W-1:1];
    end
    if (bpu2_fire) begin
      entry_reg[bpu2_ptr[IDX_W-1:0]] <= wr2_blk;
      fall_reg[bpu2_ptr[IDX_W-1:0]]  <= bpu_wr2_fall[VA_W-1:1];
    end
    if (rep_rewrite) begin
      entry_reg[rep_idx][`LFE_BLK_NEXT_LSB+:VA_W] <= fix_next;
      entry_reg[rep_idx][`LFE_BLK_END_LSB+:HOFF_W] <= fix_end;
      entry_reg[rep_idx][`LFE_BLK_TAKEN_BIT] <= fix_taken;
      entry_reg[rep_idx][`LFE_BLK_KIND_LSB+:XFER_W] <= fix_kind;
      entry_reg[rep_idx][`LFE_BLK_HBITS_LSB+:PAIRS_W] <= fix_pairs;
      entry_reg[rep_idx][`LFE_BLK_HCNT_LSB+:PCNT_W] <= fix_count;
      entry_reg[rep_idx][`LFE_BLK_XREC_LSB+:XRECS*XREC_W] <= fix_xrec;
      if (rep_trace) entry_reg[rep_idx][`LFE_BLK_TLEN_LSB+:TLEN_W] <= fix_len;
      fall_reg[rep_idx] <= rep_ras_addr[VA_W-1:1];
    end
  end

  // TRAINING READ-OUT
  // An entry that commits at the edge where a redirect naming it is sampled is read out in
  // the repair cycle, so it is shown with the corrected exit.
  always @(posedge clk) begin
    if (!rst_n) begin
      trn_valid_reg  <= 1'b0;
      trn_idx_reg    <= {IDX_W{1'b0}};
      trn2_valid_reg <= 1'b0;
      trn2_idx_reg   <= {IDX_W{1'b0}};
    end else begin
      trn_valid_reg  <= commit_fire;
      trn2_valid_reg <= commit2_fire;
      if (commit_fire) trn_idx_reg <= commit_ptr_reg[IDX_W-1:0];
      if (commit2_fire) trn2_idx_reg <= commit2_ptr[IDX_W-1:0];
    end
  end

  wire trn_fixed = rep_rewrite && (rep_idx == trn_idx_reg);
  wire trn2_fixed = rep_rewrite && (rep_idx == trn2_idx_reg);

  assign trn_valid = trn_valid_reg;
  assign trn_blk   = trn_fixed ? fix_blk : entry_view[trn_idx_reg];
  assign trn_fall  = trn_fixed ? {rep_ras_addr[VA_W-1:1], 1'b0} : {fall_view[trn_idx_reg], 1'b0};

  assign trn2_valid = trn2_valid_reg;
  assign trn2_blk   = trn2_fixed ? fix_blk : entry_view[trn2_idx_reg];
  assign trn2_fall  = trn2_fixed ? {rep_ras_addr[VA_W-1:1], 1'b0} : {fall_view[trn2_idx_reg], 1'b0};

endmodule
