// Main BTB: 1,024 sets of four ways over 32-byte windows, four transfers per entry.
`include "lfe_defs.vh"

module lfe_btb #(
    parameter integer XFERS = 4  // transfers per entry, fixed by the row layout
) (
    input wire clk,
    input wire rst_n,

    // lookup, presented in cycle N
    input  wire                 lk_valid,
    input  wire                 lk_prio,
    /* verilator lint_off UNUSEDSIGNAL */
    // bit 0 of a block start is always zero
    input  wire [`LFE_VA_W-1:0] lk_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                 lk_ready,
    input  wire                 adv,
    input  wire                 flush,
    input  wire                 p1_kill,

    // P1 entry: transfers at or after the block start, in order, packed from slot 0
    output wire                         p1_hit,
    output wire [            XFERS-1:0] p1_xfer_valid,
    output wire [XFERS*`LFE_HOFF_W-1:0] p1_xfer_end,
    output wire [XFERS*`LFE_XFER_W-1:0] p1_xfer_kind,
    output wire [            XFERS-1:0] p1_xfer_target_ok,
    output wire [  XFERS*`LFE_VA_W-1:0] p1_xfer_target,
    output wire [  XFERS*`LFE_VA_W-1:0] p1_xfer_fall,       // address after the transfer
    output wire [        `LFE_VA_W-1:0] p1_seq,             // window base plus 32
    output wire                         p1_meta,            // a transfer ends after A

    // training from the committed FTQ block
    input  wire                  trn_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the start, exit fields, records, trace bit and this table's metadata
    input  wire [`LFE_BLK_W-1:0] trn_blk,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                  trn_drop_event,

    // younger committed block of the same cycle, only with trn_valid
    input  wire                  trn2_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`LFE_BLK_W-1:0] trn2_blk,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                  trn2_drop_event
);

  // GEOMETRY
  localparam integer VA_W = `LFE_VA_W;
  localparam integer HOFF_W = `LFE_HOFF_W;
  localparam integer KIND_W = `LFE_XFER_W;
  localparam integer WAYS = 4;
  localparam integer SETS = 1024;
  localparam integer BANK_ROWS = SETS / 2;
  localparam integer ROW_W = 9;  // VA[14:6]; VA[5] is the bank
  localparam integer SET_W = ROW_W + 1;  // {row, bank} = VA[14:5]
  localparam integer TAG_W = 15;  // VA[29:15] ^ VA[44:30]
  localparam integer LOW_W = 18;  // target VA[18:1]
  localparam integer REGION_LSB = LOW_W + 1;
  localparam integer REGION_W = VA_W - REGION_LSB;  // VA[63:19]
  localparam integer WLOW_W = REGION_LSB - `LFE_WIN_OFF_W;  // VA[18:5]
  localparam integer SEL_W = 2;
  localparam integer OFF_W = `LFE_WIN_OFF_W - 1;  // VA[4:1]
  localparam integer XRECS = `LFE_XRECS;
  localparam integer XREC_W = `LFE_XREC_W;

  // transfer fields
  localparam integer X_KIND_LSB = 0;
  localparam integer X_END_LSB = X_KIND_LSB + KIND_W;
  localparam integer X_SEL_LSB = X_END_LSB + HOFF_W;
  localparam integer X_LOW_LSB = X_SEL_LSB + SEL_W;
  localparam integer XFER_BITS = X_LOW_LSB + LOW_W;

  // way fields
  localparam integer W_XFERS_LSB = 0;
  localparam integer W_TAG_LSB = W_XFERS_LSB + XFERS * XFER_BITS;
  localparam integer W_RECENT_BIT = W_TAG_LSB + TAG_W;
  localparam integer WAY_BITS = W_RECENT_BIT + 1;
  localparam integer ROW_BITS = WAYS * WAY_BITS;

  // target region select: the stored low bits lie in this region of the window, the next or
  // the previous one, or the target is out of reach
  localparam [SEL_W-1:0] SEL_SAME = 2'd0;
  localparam [SEL_W-1:0] SEL_NEXT = 2'd1;
  localparam [SEL_W-1:0] SEL_PREV = 2'd2;
  localparam [SEL_W-1:0] SEL_FAR = 2'd3;

  localparam [KIND_W-1:0] KIND_NONE = `LFE_XFER_NONE;
  localparam [REGION_W-1:0] REGION_ONE = {{(REGION_W - 1) {1'b0}}, 1'b1};
  localparam [WLOW_W-1:0] WLOW_ONE = {{(WLOW_W - 1) {1'b0}}, 1'b1};

  // training queue
  localparam integer QUEUE = 8;
  localparam integer QPTR_W = 3;
  localparam integer QCNT_W = 4;
  localparam [QCNT_W-1:0] QUEUE_FULL = QUEUE[QCNT_W-1:0];
  localparam [QCNT_W-1:0] QCNT_ONE = {{(QCNT_W - 1) {1'b0}}, 1'b1};
  localparam [QPTR_W-1:0] QPTR_ONE = {{(QPTR_W - 1) {1'b0}}, 1'b1};
  localparam integer WBUF = 2;  // rows waiting for a write

  `include "lfe_hist_hash.vh"

  function [TAG_W-1:0] tag_hash;
    input [44:15] pc_bits;
    begin
      tag_hash = pc_bits[29:15] ^ pc_bits[44:30];
    end
  endfunction

  // LOOKUP IN CYCLE N
  wire                    lk_bank = lk_pc[`LFE_WIN_OFF_W];
  wire [       ROW_W-1:0] lk_row = lk_pc[`LFE_WIN_OFF_W+1+:ROW_W];
  wire [       TAG_W-1:0] lk_tag = tag_hash(lk_pc[44:15]);

  // TARGET REGION
  // The region select compares instead of subtracting: b is a + 1 exactly when every bit
  // where they differ is one at or below the lowest zero of a.
  function [REGION_W-1:0] ones_below;  // bit i: a[i-1:0] all ones
    input [REGION_W-2:0] a;
    integer step;
    integer k;
    reg [REGION_W-1:0] run;
    begin
      run = {a, 1'b1};
      for (step = 1; step < REGION_W; step = step * 2) begin
        for (k = REGION_W - 1; k >= step; k = k - 1) begin
          run[k] = run[k] & run[k-step];
        end
      end
      ones_below = run;
    end
  endfunction

  // TRAINING REQUESTS
  // The committed blocks are registered on entry, because trn_blk arrives late from the FTQ's
  // read-out. Training sees them one cycle later. Request 2 is the younger block.
  reg                     req_valid_reg;
  reg  [        VA_W-1:1] req_start_reg;
  reg  [        VA_W-1:1] req_next_reg;
  reg  [      HOFF_W-1:0] req_end_reg;
  reg  [      KIND_W-1:0] req_kind_reg;
  reg                     req_taken_reg;
  reg                     req_trace_reg;
  reg                     req_used_reg;  // P1 saw this table's transfers
  reg                     req_kept_reg;  // and kept a repaired block against them
  reg  [XRECS*XREC_W-1:0] req_xrec_reg;
  reg                     req2_valid_reg;
  reg  [        VA_W-1:1] req2_start_reg;
  reg  [        VA_W-1:1] req2_next_reg;
  reg  [      HOFF_W-1:0] req2_end_reg;
  reg  [      KIND_W-1:0] req2_kind_reg;
  reg                     req2_taken_reg;
  reg                     req2_trace_reg;
  reg                     req2_used_reg;
  reg                     req2_kept_reg;
  reg  [XRECS*XREC_W-1:0] req2_xrec_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg  <= 1'b0;
      req2_valid_reg <= 1'b0;
    end else begin
      req_valid_reg  <= trn_valid;
      req2_valid_reg <= trn_valid && trn2_valid;
    end
  end

  always @(posedge clk) begin
    if (trn_valid) begin
      req_start_reg <= trn_blk[`LFE_BLK_START_LSB+1+:VA_W-1];
      req_next_reg  <= trn_blk[`LFE_BLK_NEXT_LSB+1+:VA_W-1];
      req_end_reg   <= trn_blk[`LFE_BLK_END_LSB+:HOFF_W];
      req_kind_reg  <= trn_blk[`LFE_BLK_KIND_LSB+:KIND_W];
      req_taken_reg <= trn_blk[`LFE_BLK_TAKEN_BIT];
      req_trace_reg <= trn_blk[`LFE_BLK_TRACE_BIT];
      req_used_reg  <= trn_blk[`LFE_BLK_META_LSB+`LFE_META_BTB_LSB+`LFE_BTB_META_SEEN];
      req_kept_reg  <= trn_blk[`LFE_BLK_META_LSB+`LFE_META_BTB_LSB+`LFE_BTB_META_KEPT];
      req_xrec_reg  <= trn_blk[`LFE_BLK_XREC_LSB+:XRECS*XREC_W];
    end
    if (trn2_valid) begin
      req2_start_reg <= trn2_blk[`LFE_BLK_START_LSB+1+:VA_W-1];
      req2_next_reg  <= trn2_blk[`LFE_BLK_NEXT_LSB+1+:VA_W-1];
      req2_end_reg   <= trn2_blk[`LFE_BLK_END_LSB+:HOFF_W];
      req2_kind_reg  <= trn2_blk[`LFE_BLK_KIND_LSB+:KIND_W];
      req2_taken_reg <= trn2_blk[`LFE_BLK_TAKEN_BIT];
      req2_trace_reg <= trn2_blk[`LFE_BLK_TRACE_BIT];
      req2_used_reg  <= trn2_blk[`LFE_BLK_META_LSB+`LFE_META_BTB_LSB+`LFE_BTB_META_SEEN];
      req2_kept_reg  <= trn2_blk[`LFE_BLK_META_LSB+`LFE_META_BTB_LSB+`LFE_BTB_META_KEPT];
      req2_xrec_reg  <= trn2_blk[`LFE_BLK_XREC_LSB+:XRECS*XREC_W];
    end
  end

  wire [2*(VA_W-1)-1:0] both_start = {req2_start_reg, req_start_reg};
  wire [2*(VA_W-1)-1:0] both_next = {req2_next_reg, req_next_reg};
  wire [2*HOFF_W-1:0] both_end = {req2_end_reg, req_end_reg};
  wire [2*KIND_W-1:0] both_kind = {req2_kind_reg, req_kind_reg};
  wire [1:0] both_taken = {req2_taken_reg, req_taken_reg};
  wire [1:0] both_used = {req2_used_reg, req_used_reg};
  wire [1:0] both_kept = {req2_kept_reg, req_kept_reg};
  wire [2*XRECS*XREC_W-1:0] both_xrec = {req2_xrec_reg, req_xrec_reg};

  wire [1:0] req_sane;
  wire [1:0] req_predicted;
  wire [SEL_W-1:0] req_sel[0:1];

  genvar rq;
  generate
    for (rq = 0; rq < 2; rq = rq + 1) begin : g_req
      /* verilator lint_off UNUSEDSIGNAL */
      // the queue takes the set, tag and target bits from the request registers
      wire [VA_W-1:1] start = both_start[rq*(VA_W-1)+:VA_W-1];
      wire [VA_W-1:1] next = both_next[rq*(VA_W-1)+:VA_W-1];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [HOFF_W-1:0] xend = both_end[rq*HOFF_W+:HOFF_W];
      wire [KIND_W-1:0] kind = both_kind[rq*KIND_W+:KIND_W];
      wire taken = both_taken[rq];
      wire [XRECS*XREC_W-1:0] xrec = both_xrec[rq*XRECS*XREC_W+:XRECS*XREC_W];

      wire [REGION_W-1:0] region = start[VA_W-1:REGION_LSB];
      wire [REGION_W-1:0] region_next = next[VA_W-1:REGION_LSB];
      wire [REGION_W-1:0] region_diff = region ^ region_next;
      wire same = region_diff == {REGION_W{1'b0}};
      wire ahead = region_diff == ones_below(region[REGION_W-2:0]);
      wire behind = region_diff == ones_below(region_next[REGION_W-2:0]);

      reg [SEL_W-1:0] sel;
      always @* begin
        if (same) sel = SEL_SAME;
        else if (ahead) sel = SEL_NEXT;
        else if (behind) sel = SEL_PREV;
        else sel = SEL_FAR;
      end

      // EXIT AS PREDICTED
      // A block whose transfers P1 took from this table, and whose exit is still the record
      // that P1 gave it, leaves the row as it is apart from the recent bit, so it is not
      // queued. A changed target of a taken exit shows in the record's history pair, which P1
      // hashed from the predicted target. A block that P1 kept against this table's transfers
      // is always queued, because they contradict it.
      reg exit_recorded;
      reg exit_same;
      integer r;

      always @* begin
        exit_recorded = 1'b0;
        exit_same = 1'b0;
        for (r = 0; r < XRECS; r = r + 1) begin
          if (xrec[r*XREC_W+`LFE_XREC_VALID_BIT] &&
              (xrec[r*XREC_W+`LFE_XREC_POS_LSB+:HOFF_W] == xend)) begin
            exit_recorded = 1'b1;
            exit_same = (xrec[r*XREC_W+`LFE_XREC_KIND_LSB+:KIND_W] == kind) &&
                (xrec[r*XREC_W+`LFE_XREC_TAKEN_BIT] == taken) &&
                (!taken || xrec[r*XREC_W+`LFE_XREC_HBITS_LSB+:`LFE_GHIST_BITS] ==
                 hist_hash(xend[3:0], next[4:1]));
          end
        end
      end

      wire [OFF_W-1:0] off = start[OFF_W:1];

      assign req_predicted[rq] = both_used[rq] && !both_kept[rq] &&
          (exit_recorded ? exit_same : kind == KIND_NONE);
      assign req_sane[rq] = (xend > {1'b0, off}) && (xend <= `LFE_HOFF_STRADDLE);
      assign req_sel[rq] = sel;
    end
  endgenerate

  // Trace blocks carry slots, not window positions, so they train nothing here. A window
  // block without an exit transfer that P1 did not take from this table has nothing to teach.
  wire req_useful = req_valid_reg && !req_trace_reg && req_sane[0] && !req_predicted[0] &&
      (req_kind_reg != KIND_NONE || req_used_reg);
  wire req2_useful = req2_valid_reg && !req2_trace_reg && req_sane[1] && !req_predicted[1] &&
      (req2_kind_reg != KIND_NONE || req2_used_reg);

  // TRAINING QUEUE
  reg [QCNT_W-1:0] q_count_reg;
  reg [QPTR_W-1:0] q_head_reg;
  reg [QPTR_W-1:0] q_tail_reg;
  reg [SET_W-1:0] q_set_reg[0:QUEUE-1];
  reg [TAG_W-1:0] q_tag_reg[0:QUEUE-1];
  reg [OFF_W-1:0] q_off_reg[0:QUEUE-1];
  reg [HOFF_W-1:0] q_end_reg[0:QUEUE-1];
  reg [KIND_W-1:0] q_kind_reg[0:QUEUE-1];
  reg q_taken_reg[0:QUEUE-1];
  reg [SEL_W-1:0] q_sel_reg[0:QUEUE-1];
  reg [LOW_W-1:0] q_low_reg[0:QUEUE-1];

  // The younger request takes the slot after the older one's.
  wire q_full = q_count_reg == QUEUE_FULL;
  wire q_full_after_one = q_count_reg >= QUEUE_FULL - QCNT_ONE;
  wire q_push = req_useful && !q_full;
  wire q_push2 = req2_useful && (q_push ? !q_full_after_one : !q_full);
  wire [QPTR_W-1:0] q_tail2 = q_push ? q_tail_reg + QPTR_ONE : q_tail_reg;
  wire [QCNT_W-1:0] q_push_count = {{(QCNT_W - 1) {1'b0}}, q_push} +
      {{(QCNT_W - 1) {1'b0}}, q_push2};
  wire q_pop;

  assign trn_drop_event = req_useful && q_full;
  assign trn2_drop_event = req2_useful && !q_push2;

  always @(posedge clk) begin
    if (!rst_n) begin
      q_count_reg <= {QCNT_W{1'b0}};
      q_head_reg  <= {QPTR_W{1'b0}};
      q_tail_reg  <= {QPTR_W{1'b0}};
    end else begin
      q_tail_reg  <= q_tail_reg + {{(QPTR_W - 1) {1'b0}}, q_push} + {{(QPTR_W - 1) {1'b0}}, q_push2};
      if (q_pop) q_head_reg <= q_head_reg + QPTR_ONE;
      q_count_reg <= q_count_reg + q_push_count - {{(QCNT_W - 1) {1'b0}}, q_pop};
    end
  end

  always @(posedge clk) begin
    if (q_push) begin
      q_set_reg[q_tail_reg]   <= req_start_reg[`LFE_WIN_OFF_W+:SET_W];
      q_tag_reg[q_tail_reg]   <= tag_hash(req_start_reg[44:15]);
      q_off_reg[q_tail_reg]   <= req_start_reg[OFF_W:1];
      q_end_reg[q_tail_reg]   <= req_end_reg;
      q_kind_reg[q_tail_reg]  <= req_kind_reg;
      q_taken_reg[q_tail_reg] <= req_taken_reg;
      q_sel_reg[q_tail_reg]   <= req_sel[0];
      q_low_reg[q_tail_reg]   <= req_next_reg[LOW_W:1];
    end
    if (q_push2) begin
      q_set_reg[q_tail2]   <= req2_start_reg[`LFE_WIN_OFF_W+:SET_W];
      q_tag_reg[q_tail2]   <= tag_hash(req2_start_reg[44:15]);
      q_off_reg[q_tail2]   <= req2_start_reg[OFF_W:1];
      q_end_reg[q_tail2]   <= req2_end_reg;
      q_kind_reg[q_tail2]  <= req2_kind_reg;
      q_taken_reg[q_tail2] <= req2_taken_reg;
      q_sel_reg[q_tail2]   <= req_sel[1];
      q_low_reg[q_tail2]   <= req2_next_reg[LOW_W:1];
    end
  end

  wire [SET_W-1:0] head_set = q_set_reg[q_head_reg];
  wire head_bank = head_set[0];

  // TRAINING PIPELINE
  // read: the queue head reads its set; mod: the new row is computed from the read data;
  // write: a changed row waits in a two-row buffer until its bank is free. A read waits while
  // an update of the same set is in mod or in the buffer, and while the buffer could not take
  // its row.
  reg mod_valid_reg;
  reg [SET_W-1:0] mod_set_reg;
  reg [TAG_W-1:0] mod_tag_reg;
  reg [OFF_W-1:0] mod_off_reg;
  reg [HOFF_W-1:0] mod_end_reg;
  reg [KIND_W-1:0] mod_kind_reg;
  reg mod_taken_reg;
  reg [SEL_W-1:0] mod_sel_reg;
  reg [LOW_W-1:0] mod_low_reg;
  reg mod_init_reg;

  reg [WBUF-1:0] wbuf_valid_reg;
  reg wbuf_head_reg;
  reg wbuf_tail_reg;
  reg [SET_W-1:0] wbuf_set_reg[0:WBUF-1];
  reg [ROW_BITS-1:0] wbuf_row_reg[0:WBUF-1];

  wire [SET_W-1:0] wr_set = wbuf_set_reg[wbuf_head_reg];
  wire wr_bank = wr_set[0];
  wire wr_want = wbuf_valid_reg[wbuf_head_reg];
  wire [ROW_BITS-1:0] wr_row = wbuf_row_reg[wbuf_head_reg];

  wire rd_hazard = (mod_valid_reg && mod_set_reg == head_set) ||
      (wbuf_valid_reg[0] && wbuf_set_reg[0] == head_set) ||
      (wbuf_valid_reg[1] && wbuf_set_reg[1] == head_set);
  wire rd_room = !(&wbuf_valid_reg) && !(mod_valid_reg && (|wbuf_valid_reg));
  wire rd_want = (q_count_reg != {QCNT_W{1'b0}}) && !rd_hazard && rd_room;
  wire rd_bank = head_bank;

  // BANK ARBITRATION
  wire p0_bank;
  /* verilator lint_off UNUSEDSIGNAL */
  // the BTB has no second lookup
  wire lkb_idle_go;
  wire lkb_idle_bank;
  /* verilator lint_on UNUSEDSIGNAL */
  wire wr_grant;
  wire rd_grant;

  lfe_bank_arb u_arb (
      .clk     (clk),
      .rst_n   (rst_n),
      .lk_valid(lk_valid),
      .lk_prio (lk_prio),
      .lk_bank (lk_bank),
      .lk_ready(lk_ready),
      .adv     (adv),
      .flush   (flush),
      .p1_kill (p1_kill),
      .p0_bank (p0_bank),
      .lkb_valid(1'b0),
      .lkb_bank(1'b0),
      .lkb_go  (lkb_idle_go),
      .advb    (1'b0),
      .p1b_kill(1'b0),
      .p0b_bank(lkb_idle_bank),
      .wr_want (wr_want),
      .wr_bank (wr_bank),
      .wr_grant(wr_grant),
      .rd_want (rd_want),
      .rd_bank (rd_bank),
      .rd_grant(rd_grant)
  );

  // ARRAYS
  wire [ROW_BITS-1:0] bank_rdata[0:1];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      localparam [0:0] BANK_ID = bank;
      wire lk_access = lk_valid && (lk_bank == BANK_ID);
      wire wr_access = wr_grant && (wr_bank == BANK_ID);
      wire rd_access = rd_grant && (rd_bank == BANK_ID);

      lfe_ram_1rw #(
          .DEPTH(BANK_ROWS),
          .WIDTH(ROW_BITS),
          .MACRO("fakeram7_256x256")
      ) u_ram (
          .clk  (clk),
          .ce   (lk_access || wr_access || rd_access),
          .we   (wr_access),
          .addr (lk_access ? lk_row : wr_access ? wr_set[ROW_W:1] : head_set[ROW_W:1]),
          .wdata(wr_row),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // SET INITIALISED SINCE RESET
  // The rows are never cleared, so a set reads as empty until training first writes it. The
  // bit is set one cycle after the write, to keep the late grant off the 1,024 enables. No
  // lookup sees the gap, because a lookup of the set reaches P0 two cycles after the write at
  // the earliest.
  reg [SETS-1:0] set_init_reg;
  reg init_valid_reg;
  reg [SET_W-1:0] init_set_reg;

  always @(posedge clk) begin
    if (!rst_n) init_valid_reg <= 1'b0;
    else init_valid_reg <= wr_grant;
  end

  always @(posedge clk) begin
    init_set_reg <= wr_set;
  end

  always @(posedge clk) begin
    if (!rst_n) set_init_reg <= {SETS{1'b0}};
    else if (init_valid_reg) set_init_reg[init_set_reg] <= 1'b1;
  end

  // The training read takes the set's bit in the read cycle, to keep the 1,024-way select off
  // the row update. A bit still on its way from the write one cycle earlier is forwarded.
  wire head_init = set_init_reg[head_set] || (init_valid_reg && init_set_reg == head_set);

  // P0 REGISTERS
  reg [ROW_W-1:0] p0_row_reg;
  reg [TAG_W-1:0] p0_tag_reg;
  reg [ VA_W-1:1] p0_pc_reg;

  always @(posedge clk) begin
    if (lk_valid) begin
      p0_row_reg <= lk_row;
      p0_tag_reg <= lk_tag;
      p0_pc_reg  <= lk_pc[VA_W-1:1];
    end
  end

  // P0 COMPARE
  // A window keeps its first four transfers in one way and its later ones in a second way of
  // the set under the same tag. The matching way whose first transfer ends lower is read
  // first, so the eight transfers below are in end order.
  wire [ROW_BITS-1:0] p0_rdata = bank_rdata[p0_bank];
  wire p0_init = set_init_reg[{p0_row_reg, p0_bank}];
  reg [WAYS-1:0] p0_match;
  reg [WAYS-1:0] p0_lower;
  reg [WAYS-1:0] p0_upper;
  reg [HOFF_W-1:0] p0_first_end[0:WAYS-1];
  reg [2*XFERS*XFER_BITS-1:0] p0_xfers;  // lower way, then upper way
  integer w;
  integer v;
  integer t;

  always @* begin
    for (w = 0; w < WAYS; w = w + 1) begin
      p0_match[w] = 1'b0;
      for (t = 0; t < XFERS; t = t + 1) begin
        p0_match[w] = p0_match[w] ||
            (p0_rdata[w*WAY_BITS+W_XFERS_LSB+t*XFER_BITS+X_KIND_LSB+:KIND_W] != KIND_NONE);
      end
      p0_match[w] = p0_init && p0_match[w] && (p0_rdata[w*WAY_BITS+W_TAG_LSB+:TAG_W] == p0_tag_reg);
      p0_first_end[w] = p0_rdata[w*WAY_BITS+W_XFERS_LSB+X_END_LSB+:HOFF_W];
    end
    for (w = 0; w < WAYS; w = w + 1) begin
      p0_lower[w] = p0_match[w];
      for (v = 0; v < WAYS; v = v + 1) begin
        if (v != w && p0_match[v] && p0_first_end[v] < p0_first_end[w]) p0_lower[w] = 1'b0;
      end
      p0_upper[w] = p0_match[w] && !p0_lower[w];
    end
    p0_xfers = {(2 * XFERS * XFER_BITS) {1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      p0_xfers = p0_xfers | {
        {(XFERS * XFER_BITS) {p0_upper[w]}} & p0_rdata[w*WAY_BITS+W_XFERS_LSB+:XFERS*XFER_BITS],
        {(XFERS * XFER_BITS) {p0_lower[w]}} & p0_rdata[w*WAY_BITS+W_XFERS_LSB+:XFERS*XFER_BITS]
      };
    end
  end

  wire p0_hit = |p0_match;

  // TRANSFERS AT OR AFTER THE START
  // Stored transfers are in end order, so dropping those that end at or before the start
  // and packing the first four of the rest keeps the order.
  wire [OFF_W-1:0] p0_off = p0_pc_reg[OFF_W:1];
  reg [2*XFERS-1:0] p0_keep;
  reg [XFERS*XFER_BITS-1:0] p0_packed;
  reg [XFERS-1:0] p0_packed_valid;
  reg [3:0] p0_rank;
  integer s;

  always @* begin
    for (t = 0; t < 2 * XFERS; t = t + 1) begin
      p0_keep[t] = (p0_xfers[t*XFER_BITS+X_KIND_LSB+:KIND_W] != KIND_NONE) &&
          (p0_xfers[t*XFER_BITS+X_END_LSB+:HOFF_W] > {1'b0, p0_off});
    end
    p0_packed = {(XFERS * XFER_BITS) {1'b0}};
    p0_packed_valid = {XFERS{1'b0}};
    p0_rank = 4'd0;
    for (t = 0; t < 2 * XFERS; t = t + 1) begin
      for (s = 0; s < XFERS; s = s + 1) begin
        if (p0_keep[t] && p0_rank == s[3:0]) begin
          p0_packed[s*XFER_BITS+:XFER_BITS] = p0_xfers[t*XFER_BITS+:XFER_BITS];
          p0_packed_valid[s] = 1'b1;
        end
      end
      p0_rank = p0_rank + {3'd0, p0_keep[t]};
    end
  end

  // REGIONS AND WINDOW
  wire [REGION_W-1:0] p0_region = p0_pc_reg[VA_W-1:REGION_LSB];
  wire [WLOW_W-1:0] p0_wlow = p0_pc_reg[REGION_LSB-1:`LFE_WIN_OFF_W];

  // P1 REGISTERS
  reg p1_hit_reg;
  reg [XFERS-1:0] p1_xfer_valid_reg;
  reg [XFERS*XFER_BITS-1:0] p1_xfers_reg;
  reg [REGION_W-1:0] p1_region_reg;
  reg [REGION_W-1:0] p1_region_next_reg;
  reg [REGION_W-1:0] p1_region_prev_reg;
  reg [WLOW_W-1:0] p1_wlow_reg;
  reg [WLOW_W-1:0] p1_wlow_next_reg;
  reg p1_wcarry_reg;  // the next window lies in the next region

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_hit_reg <= 1'b0;
      p1_xfer_valid_reg <= {XFERS{1'b0}};
    end else if (adv) begin
      p1_hit_reg <= p0_hit;
      p1_xfer_valid_reg <= p0_packed_valid;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      p1_xfers_reg       <= p0_packed;
      p1_region_reg      <= p0_region;
      p1_region_next_reg <= p0_region + REGION_ONE;
      p1_region_prev_reg <= p0_region - REGION_ONE;
      p1_wlow_reg        <= p0_wlow;
      p1_wlow_next_reg   <= p0_wlow + WLOW_ONE;
      p1_wcarry_reg      <= &p0_wlow;
    end
  end

  // P1 ADDRESSES
  // Targets and fall-through addresses are selected, never added, in P1.
  wire [VA_W-1:`LFE_WIN_OFF_W] p1_win = {p1_region_reg, p1_wlow_reg};
  wire [VA_W-1:`LFE_WIN_OFF_W] p1_win_next = {
    p1_wcarry_reg ? p1_region_next_reg : p1_region_reg, p1_wlow_next_reg
  };

  genvar slot;
  generate
    for (slot = 0; slot < XFERS; slot = slot + 1) begin : g_out
      wire [XFER_BITS-1:0] xfer = p1_xfers_reg[slot*XFER_BITS+:XFER_BITS];
      wire [SEL_W-1:0] sel = xfer[X_SEL_LSB+:SEL_W];
      wire [HOFF_W-1:0] xend = xfer[X_END_LSB+:HOFF_W];
      wire [REGION_W-1:0] region = (sel == SEL_NEXT) ? p1_region_next_reg :
                                   (sel == SEL_PREV) ? p1_region_prev_reg : p1_region_reg;

      assign p1_xfer_end[slot*HOFF_W+:HOFF_W] = xend;
      assign p1_xfer_kind[slot*KIND_W+:KIND_W] = xfer[X_KIND_LSB+:KIND_W];
      assign p1_xfer_target_ok[slot] = p1_xfer_valid_reg[slot] && (sel != SEL_FAR);
      assign p1_xfer_target[slot*VA_W+:VA_W] = {region, xfer[X_LOW_LSB+:LOW_W], 1'b0};
      assign p1_xfer_fall[slot*VA_W+:VA_W] = {
        xend[HOFF_W-1] ? p1_win_next : p1_win, xend[HOFF_W-2:0], 1'b0
      };
    end
  endgenerate

  assign p1_hit = p1_hit_reg;
  assign p1_xfer_valid = p1_xfer_valid_reg;
  assign p1_seq = {p1_win_next, {`LFE_WIN_OFF_W{1'b0}}};
  assign p1_meta = |p1_xfer_valid_reg;

  // ROW UPDATE
  wire [ROW_BITS-1:0] row_new;
  wire row_write;

  lfe_btb_update #(
      .XFERS   (XFERS),
      .TAG_W   (TAG_W),
      .LOW_W   (LOW_W),
      .SEL_W   (SEL_W),
      .ROW_BITS(ROW_BITS)
  ) u_update (
      .old_row  (bank_rdata[mod_set_reg[0]]),
      .old_init (mod_init_reg),
      .req_tag  (mod_tag_reg),
      .req_off  (mod_off_reg),
      .req_end  (mod_end_reg),
      .req_kind (mod_kind_reg),
      .req_taken(mod_taken_reg),
      .req_sel  (mod_sel_reg),
      .req_low  (mod_low_reg),
      .new_row  (row_new),
      .write    (row_write)
  );

  // PIPELINE STATE
  assign q_pop = rd_grant;
  wire wbuf_push = mod_valid_reg && row_write;

  always @(posedge clk) begin
    if (!rst_n) begin
      mod_valid_reg  <= 1'b0;
      wbuf_valid_reg <= {WBUF{1'b0}};
      wbuf_head_reg  <= 1'b0;
      wbuf_tail_reg  <= 1'b0;
    end else begin
      mod_valid_reg <= rd_grant;
      if (wr_grant) begin
        wbuf_valid_reg[wbuf_head_reg] <= 1'b0;
        wbuf_head_reg <= !wbuf_head_reg;
      end
      if (wbuf_push) begin
        wbuf_valid_reg[wbuf_tail_reg] <= 1'b1;
        wbuf_tail_reg <= !wbuf_tail_reg;
      end
    end
  end

  // The mod fields load in every cycle and are used only with mod_valid_reg, so the late
  // grant drives no enable.
  always @(posedge clk) begin
    mod_set_reg   <= head_set;
    mod_tag_reg   <= q_tag_reg[q_head_reg];
    mod_off_reg   <= q_off_reg[q_head_reg];
    mod_end_reg   <= q_end_reg[q_head_reg];
    mod_kind_reg  <= q_kind_reg[q_head_reg];
    mod_taken_reg <= q_taken_reg[q_head_reg];
    mod_sel_reg   <= q_sel_reg[q_head_reg];
    mod_low_reg   <= q_low_reg[q_head_reg];
    mod_init_reg  <= head_init;
  end

  always @(posedge clk) begin
    if (wbuf_push) begin
      wbuf_set_reg[wbuf_tail_reg] <= mod_set_reg;
      wbuf_row_reg[wbuf_tail_reg] <= row_new;
    end
  end

endmodule
