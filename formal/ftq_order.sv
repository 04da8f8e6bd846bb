// Formal harness for FTQ allocation order, truncation and commit.
`include "lfe_defs.vh"

module ftq_order #(
    parameter integer DEPTH = 5,
    parameter integer IDX_W = 3
) (
    input wire clk,
    input wire rst_n,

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
    input wire                       s_commit_valid,
    input wire [          IDX_W-1:0] s_commit_ftq_idx,
    input wire                       s_commit_second,
    input wire                       bpu_wr_valid,
    input wire [     `LFE_BLK_W-1:0] bpu_wr_blk,
    input wire [      `LFE_VA_W-1:0] bpu_wr_fall,
    input wire                       bpu_wr_take,
    input wire                       bpu_wr2_valid,
    input wire [     `LFE_BLK_W-1:0] bpu_wr2_blk,
    input wire [      `LFE_VA_W-1:0] bpu_wr2_fall,
    input wire                       fetch_ready,
    input wire                       fetch2_ready,
    input wire                       pf_ready,
    input wire                       dec_rdr_valid,
    input wire [          IDX_W-1:0] dec_rdr_idx,
    input wire [    `LFE_SLOT_W-1:0] dec_rdr_slot,
    input wire                       dec_rdr_at,
    input wire [      `LFE_VA_W-1:0] dec_rdr_pc,
    input wire [      `LFE_VA_W-1:0] dec_rdr_target,
    input wire [    `LFE_HOFF_W-1:0] dec_rdr_end_hoff,
    input wire                       dec_rdr_taken,
    input wire [    `LFE_XFER_W-1:0] dec_rdr_kind,
    input wire                       trc_rdr_valid,
    input wire [          IDX_W-1:0] trc_rdr_idx,
    input wire [ `LFE_TC_LINES-1:0] tc_chg_vec
);

  localparam integer CNT_W = IDX_W + 1;
  localparam [CNT_W-1:0] FULL = DEPTH[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_ONE = {{IDX_W{1'b0}}, 1'b1};
  localparam [CNT_W-1:0] CNT_TWO = {{(IDX_W - 1) {1'b0}}, 2'd2};
  localparam [IDX_W-1:0] LAST_IDX = DEPTH[IDX_W-1:0] - 1'b1;

  // DESIGN
  wire                  bpu_wr_ready;
  wire                  bpu_wr2_ready;
  wire                  fetch_valid;
  wire [     IDX_W-1:0] fetch_idx;
  wire                  fetch2_valid;
  wire [     IDX_W-1:0] fetch2_idx;
  wire                  pf_valid;
  wire [     IDX_W-1:0] pf_idx;
  wire                  rep_valid;
  wire                  rep_none;
  wire [     IDX_W-1:0] rep_idx;
  wire                  trn_valid;
  wire [`LFE_BLK_W-1:0] trn_blk;
  wire                  trn2_valid;
  wire [`LFE_BLK_W-1:0] trn2_blk;

  lfe_ftq #(
      .DEPTH(DEPTH),
      .IDX_W(IDX_W)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_redirect_valid    (s_redirect_valid),
      .s_redirect_kind     (s_redirect_kind),
      .s_redirect_ftq_valid(s_redirect_ftq_valid),
      .s_redirect_ftq_idx  (s_redirect_ftq_idx),
      .s_redirect_slot     (s_redirect_slot),
      .s_redirect_pc       (s_redirect_pc),
      .s_redirect_rvc      (s_redirect_rvc),
      .s_redirect_xfer     (s_redirect_xfer),
      .s_redirect_taken    (s_redirect_taken),
      .s_redirect_target   (s_redirect_target),
      .s_commit_valid      (s_commit_valid),
      .s_commit_ftq_idx    (s_commit_ftq_idx),
      .s_commit_second     (s_commit_second),
      .bpu_wr_valid        (bpu_wr_valid),
      .bpu_wr_ready        (bpu_wr_ready),
      .bpu_wr_blk          (bpu_wr_blk),
      .bpu_wr_fall         (bpu_wr_fall),
      .bpu_wr_take         (bpu_wr_take),
      .bpu_wr2_valid       (bpu_wr2_valid),
      .bpu_wr2_ready       (bpu_wr2_ready),
      .bpu_wr2_blk         (bpu_wr2_blk),
      .bpu_wr2_fall        (bpu_wr2_fall),
      .fetch_valid         (fetch_valid),
      .fetch_ready         (fetch_ready),
      .fetch_idx           (fetch_idx),
      .fetch_blk           (),
      .fetch2_valid        (fetch2_valid),
      .fetch2_ready        (fetch2_ready),
      .fetch2_idx          (fetch2_idx),
      .fetch2_blk          (),
      .pf_valid            (pf_valid),
      .pf_ready            (pf_ready),
      .pf_idx              (pf_idx),
      .pf_blk              (),
      .dec_rdr_valid       (dec_rdr_valid),
      .dec_rdr_idx         (dec_rdr_idx),
      .dec_rdr_slot        (dec_rdr_slot),
      .dec_rdr_at          (dec_rdr_at),
      .dec_rdr_pc          (dec_rdr_pc),
      .dec_rdr_target      (dec_rdr_target),
      .dec_rdr_end_hoff    (dec_rdr_end_hoff),
      .dec_rdr_taken       (dec_rdr_taken),
      .dec_rdr_kind        (dec_rdr_kind),
      .trc_rdr_valid       (trc_rdr_valid),
      .trc_rdr_idx         (trc_rdr_idx),
      .tc_chg_vec          (tc_chg_vec),
      .rep_valid           (rep_valid),
      .rep_none            (rep_none),
      .rep_snap_valid      (),
      .rep_target          (),
      .rep_train           (),
      .rep_blk             (),
      .rep_hist_ptr        (),
      .rep_hist_cnt        (),
      .rep_hist_bits       (),
      .rep_ras_op          (),
      .rep_ras_addr        (),
      .rep_tc_suppress     (),
      .rep_idx             (rep_idx),
      .rep_slot            (),
      .rep_at              (),
      .trn_valid           (trn_valid),
      .trn_blk             (trn_blk),
      .trn_fall            (),
      .trn2_valid          (trn2_valid),
      .trn2_blk            (trn2_blk),
      .trn2_fall           ()
  );

  // SHADOW QUEUE
  // Entries in allocation order: the oldest uncommitted one at head_reg, then count_reg - 1
  // younger ones at the following indices, of which the oldest fetched_reg are fetched.
  reg [IDX_W-1:0] head_reg;
  reg [CNT_W-1:0] count_reg;
  reg [CNT_W-1:0] fetched_reg;

  // sampled back-end redirect, applied in the next cycle
  reg pend_valid_reg;
  reg pend_named_reg;
  reg [IDX_W-1:0] pend_idx_reg;
  reg [`LFE_SLOT_W-1:0] pend_slot_reg;
  reg pend_at_reg;
  reg pend_committed_reg;  // named entry committed in the sample cycle

  reg exp_trn_valid_reg;
  reg [IDX_W-1:0] exp_trn_idx_reg;
  reg exp_trn2_valid_reg;
  reg [IDX_W-1:0] exp_trn2_idx_reg;

  reg started_reg;
  initial started_reg = 1'b0;

  function [CNT_W-1:0] age;
    input [IDX_W-1:0] idx;
    input [IDX_W-1:0] head;
    begin
      if (idx >= head) age = {1'b0, idx} - {1'b0, head};
      else age = {1'b0, idx} + FULL - {1'b0, head};
    end
  endfunction

  function [IDX_W-1:0] idx_at;
    input [IDX_W-1:0] head;
    input [CNT_W-1:0] offset;
    reg [CNT_W:0] sum;
    begin
      sum = {2'b0, head} + {1'b0, offset};
      if (sum >= {1'b0, FULL}) sum = sum - {1'b0, FULL};
      idx_at = sum[IDX_W-1:0];
    end
  endfunction

  // a fetched entry that is not committed
  function named_ok;
    input [IDX_W-1:0] idx;
    begin
      named_ok = idx <= LAST_IDX && age(idx, head_reg) < fetched_reg;
    end
  endfunction

  // REPAIR OF THIS CYCLE
  // Back end first, then decode, then the trace name mismatch.
  wire g_be = pend_valid_reg;
  wire g_dec = dec_rdr_valid && !pend_valid_reg;
  wire g_trc = trc_rdr_valid && !pend_valid_reg && !dec_rdr_valid;
  wire g_rep = g_be || g_dec || g_trc;
  wire g_none = g_be && !pend_named_reg;
  wire [IDX_W-1:0] g_idx = g_be ? pend_idx_reg : (g_dec ? dec_rdr_idx : trc_rdr_idx);
  wire g_at0 = g_be ? (pend_at_reg && pend_slot_reg == 0) :
                      (g_dec ? (dec_rdr_at && dec_rdr_slot == 0) : 1'b1);

  // up to two commits, two writes and two fetches
  wire g_commit = s_commit_valid && count_reg != 0 && fetched_reg != 0;
  wire g_commit2 = g_commit && s_commit_second && fetched_reg >= CNT_TWO;
  wire [IDX_W-1:0] head2 = idx_at(head_reg, CNT_ONE);
  wire g_commits_named = (g_be && pend_committed_reg) || (g_commit && head_reg == g_idx) ||
                         (g_commit2 && head2 == g_idx);
  wire g_remove = g_at0 && !g_commits_named;

  wire g_write = bpu_wr_valid && bpu_wr_ready;
  wire g_write2 = g_write && bpu_wr2_valid && bpu_wr2_ready;
  wire g_fetch = (fetch_valid && fetch_ready) || (g_write && bpu_wr_take);
  wire g_fetch2 = fetch_valid && fetch_ready && fetch2_valid && fetch2_ready;

  wire [CNT_W-1:0] commits = g_commit2 ? CNT_TWO : (g_commit ? CNT_ONE : 0);
  wire [CNT_W-1:0] writes = g_write2 ? CNT_TWO : (g_write ? CNT_ONE : 0);
  wire [CNT_W-1:0] fetches = g_fetch2 ? CNT_TWO : (g_fetch ? CNT_ONE : 0);

  wire [CNT_W-1:0] keep = g_remove ? age(g_idx, head_reg) : age(g_idx, head_reg) + CNT_ONE;

  reg [CNT_W-1:0] count_next;
  reg [CNT_W-1:0] fetched_next;

  always @* begin
    if (g_none || (g_be && pend_committed_reg)) begin
      count_next   = 0;
      fetched_next = 0;
    end else if (g_rep) begin
      count_next   = keep - commits;
      fetched_next = ((fetched_reg < keep) ? fetched_reg : keep) - commits;
    end else begin
      count_next   = count_reg + writes - commits;
      fetched_next = fetched_reg + fetches - commits;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg           <= 0;
      count_reg          <= 0;
      fetched_reg        <= 0;
      pend_valid_reg     <= 1'b0;
      pend_named_reg     <= 1'b0;
      pend_idx_reg       <= 0;
      pend_slot_reg      <= 0;
      pend_at_reg        <= 1'b0;
      pend_committed_reg <= 1'b0;
      exp_trn_valid_reg  <= 1'b0;
      exp_trn_idx_reg    <= 0;
      exp_trn2_valid_reg <= 1'b0;
      exp_trn2_idx_reg   <= 0;
      started_reg        <= 1'b1;
    end else begin
      head_reg          <= idx_at(head_reg, commits);
      count_reg         <= count_next;
      fetched_reg       <= fetched_next;
      pend_valid_reg    <= s_redirect_valid;
      pend_named_reg    <= s_redirect_ftq_valid;
      pend_idx_reg      <= s_redirect_ftq_idx;
      pend_slot_reg     <= s_redirect_slot;
      pend_at_reg       <= s_redirect_kind == `LFE_RDR_AT;
      pend_committed_reg <= (g_commit && head_reg == s_redirect_ftq_idx) ||
                            (g_commit2 && head2 == s_redirect_ftq_idx);
      exp_trn_valid_reg <= g_commit;
      exp_trn_idx_reg   <= head_reg;
      exp_trn2_valid_reg <= g_commit2;
      exp_trn2_idx_reg  <= head2;
    end
  end

  // INPUT RULES
  always @* begin
    if (!started_reg) assume (!rst_n);

    if (rst_n) begin
      // commit names the oldest uncommitted entry, and never one younger than a pending
      // back-end redirect point
      if (s_commit_valid) begin
        assume (count_reg != 0 && s_commit_ftq_idx == head_reg);
        if (pend_valid_reg) assume (pend_named_reg && !pend_committed_reg);
      end

      // A second commit is never younger than the point that a repair of this cycle keeps,
      // and a redirect sampled with two commits does not name the older one, because it would
      // squash the younger.
      if (g_commit2 && g_rep && !g_none) assume (age(g_idx, head_reg) != 0);
      if (s_commit_valid && s_commit_second && s_redirect_valid && s_redirect_ftq_valid) begin
        assume (s_redirect_ftq_idx != head_reg);
      end

      // a named entry has been fetched and is not committed before this cycle
      if (s_redirect_valid && s_redirect_ftq_valid) assume (named_ok(s_redirect_ftq_idx));
      if (g_dec) assume (named_ok(dec_rdr_idx));
      if (g_trc) assume (named_ok(trc_rdr_idx));

      // a redirect sampled in the repair cycle names a point at or before the pending one
      if (s_redirect_valid && pend_valid_reg) begin
        if (!pend_named_reg || pend_committed_reg) assume (!s_redirect_ftq_valid);
        else if (s_redirect_ftq_valid) begin
          assume (age(s_redirect_ftq_idx, head_reg) < age(pend_idx_reg, head_reg) ||
                  (s_redirect_ftq_idx == pend_idx_reg && !(pend_at_reg && pend_slot_reg == 0) &&
                   s_redirect_slot <= pend_slot_reg));
        end
      end

      // decode and trace redirects name points younger than every delivered micro-op
      if (s_redirect_valid && s_redirect_ftq_valid && g_dec) begin
        assume (age(dec_rdr_idx, head_reg) > age(s_redirect_ftq_idx, head_reg) ||
                (dec_rdr_idx == s_redirect_ftq_idx && !(dec_rdr_at && dec_rdr_slot == 0)));
      end
      if (s_redirect_valid && s_redirect_ftq_valid && g_trc) begin
        assume (age(trc_rdr_idx, head_reg) > age(s_redirect_ftq_idx, head_reg));
      end

      // the trace bypass takes a block only when nothing is left to fetch
      if (bpu_wr_take) assume (bpu_wr_valid && fetched_reg == count_reg);

      // Each block carries the index of its entry in the low bits of its start, so that the
      // training read-out shows which entry it retires.
      if (bpu_wr_valid) assume (bpu_wr_blk[`LFE_BLK_START_LSB+:IDX_W] == idx_at(head_reg, count_reg));
      if (bpu_wr2_valid && count_reg < FULL) begin
        assume (bpu_wr2_blk[`LFE_BLK_START_LSB+:IDX_W] == idx_at(head_reg, count_reg + CNT_ONE));
      end
    end
  end

  // PROPERTIES
  always @* begin
    if (rst_n && started_reg) begin
      // fetch takes the oldest unfetched entry, and only a live one
      assert (fetch_valid == (fetched_reg < count_reg && !g_rep));
      if (fetch_valid) assert (fetch_idx == idx_at(head_reg, fetched_reg));
      assert (fetch2_valid == (fetched_reg + CNT_ONE < count_reg && !g_rep));
      if (fetch2_valid) assert (fetch2_idx == idx_at(head_reg, fetched_reg + CNT_ONE));

      // prefetch stays between fetch and the youngest entry
      if (pf_valid) begin
        assert (!g_rep && pf_idx <= LAST_IDX);
        assert (age(pf_idx, head_reg) >= fetched_reg && age(pf_idx, head_reg) < count_reg);
      end

      // a new block is taken exactly when there is room and no repair
      assert (bpu_wr_ready == (count_reg != FULL && !g_rep));
      assert (bpu_wr2_ready == (count_reg + CNT_ONE < FULL && !g_rep));

      // repair source and named point
      assert (rep_valid == g_rep);
      if (g_rep) assert (rep_none == g_none);
      if (g_rep && !g_none) assert (rep_idx == g_idx);

      // commit retires the oldest entry, and only once it has been fetched
      assert (trn_valid == exp_trn_valid_reg);
      if (trn_valid) assert (trn_blk[`LFE_BLK_START_LSB+:IDX_W] == exp_trn_idx_reg);
      assert (trn2_valid == exp_trn2_valid_reg);
      if (trn2_valid) assert (trn2_blk[`LFE_BLK_START_LSB+:IDX_W] == exp_trn2_idx_reg);

      // shadow queue stays in range
      assert (count_reg <= FULL && fetched_reg <= count_reg && head_reg <= LAST_IDX);
    end
  end

endmodule
