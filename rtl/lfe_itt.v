// Indirect target table: tagged jalr targets keyed by block start and path history.
`include "lfe_defs.vh"

module lfe_itt (
    input wire clk,
    input wire rst_n,

    // lookup, presented in cycle N
    input  wire                   lk_valid,
    input  wire                   lk_prio,
    /* verilator lint_off UNUSEDSIGNAL */
    // the hashes use VA[39:1] of the block start and one table's folds
    input  wire [  `LFE_VA_W-1:0] lk_pc,
    input  wire [`LFE_FOLD_W-1:0] lk_fold,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                   lk_ready,
    input  wire                   adv,
    input  wire                   flush,
    input  wire                   p1_kill,

    // P1 result
    output wire                       p1_hit,
    output wire [      `LFE_VA_W-1:0] p1_target,
    output wire [`LFE_ITT_META_W-1:0] p1_meta,

    // second lookup on the second read copy, and its P1B result
    input  wire                       lkb_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `LFE_VA_W-1:0] lkb_pc,
    input  wire [    `LFE_FOLD_W-1:0] lkb_fold,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       advb,
    input  wire                       p1b_kill,
    output wire                       p1b_hit,
    output wire [      `LFE_VA_W-1:0] p1b_target,
    output wire [`LFE_ITT_META_W-1:0] p1b_meta,

    // training from a committed JALR or ICALL exit
    input wire                       trn_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [      `LFE_VA_W-1:0] trn_pc,      // block start
    input wire [    `LFE_FOLD_W-1:0] trn_fold,    // snapshot at block start
    input wire [      `LFE_VA_W-1:0] trn_target,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`LFE_ITT_META_W-1:0] trn_meta,

    // younger committed block of the same cycle, which may train alone
    input wire                       trn2_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [      `LFE_VA_W-1:0] trn2_pc,
    input wire [    `LFE_FOLD_W-1:0] trn2_fold,
    input wire [      `LFE_VA_W-1:0] trn2_target,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`LFE_ITT_META_W-1:0] trn2_meta
);

  // GEOMETRY
  localparam integer VA_W = `LFE_VA_W;
  localparam integer SETS = 64;  // per bank
  localparam integer SET_W = 6;
  localparam integer WAYS = 4;
  localparam integer WAY_W = 2;
  localparam integer ENTRIES = 2 * SETS * WAYS;
  localparam integer TAG_W = 14;
  localparam integer CONF_W = 2;
  localparam integer TARGET_W = 48;  // VA[48:1], sign-extended from VA[48]
  localparam integer ENTRY_W = TARGET_W + TAG_W + CONF_W;
  localparam integer ROW_W = WAYS * ENTRY_W;  // way 0 in the low bits, one macro word
  localparam integer BANK_BIT = 5;  // same bank bit as the BTB

  // entry fields
  localparam integer E_TARGET_LSB = 0;
  localparam integer E_TAG_LSB = E_TARGET_LSB + TARGET_W;
  localparam integer E_CONF_LSB = E_TAG_LSB + TAG_W;

  // history folds of TAGE table 2 (32 history bits)
  localparam integer FOLD_TABLE = 2;
  localparam integer FOLD_IDX_LSB = FOLD_TABLE * `LFE_FOLD_TABLE_W;
  localparam integer FOLD_TAGA_LSB = FOLD_IDX_LSB + `LFE_FOLD_IDX_W;
  localparam integer FOLD_TAGB_LSB = FOLD_TAGA_LSB + `LFE_FOLD_TAGA_W;

  localparam [CONF_W-1:0] CONF_MAX = {CONF_W{1'b1}};
  localparam [CONF_W-1:0] CONF_ZERO = {CONF_W{1'b0}};
  localparam [CONF_W-1:0] CONF_ONE = {{(CONF_W - 1) {1'b0}}, 1'b1};

  // training queue
  localparam integer QUEUE = 4;
  localparam integer QPTR_W = 2;
  localparam integer QCNT_W = 3;
  localparam [QCNT_W-1:0] QUEUE_FULL = QUEUE[QCNT_W-1:0];
  localparam [QCNT_W-1:0] QCNT_ONE = {{(QCNT_W - 1) {1'b0}}, 1'b1};
  localparam [QPTR_W-1:0] QPTR_ONE = {{(QPTR_W - 1) {1'b0}}, 1'b1};
  localparam integer WBUF = 2;  // rows waiting for a write

  // HASHES
  // The set takes the start's offset as well, so that blocks starting in one window spread
  // over the sets. The tag takes A[12:6] to make up for the narrow set.
  function [SET_W-1:0] set_hash;
    input [19:0] address;  // {A[21:6], A[4:1]}
    input [`LFE_FOLD_IDX_W-1:0] fold_index;
    begin
      set_hash = address[5:0] ^ address[11:6] ^ address[17:12] ^ {4'd0, address[19:18]} ^
          fold_index[5:0] ^ {2'd0, fold_index[9:6]};
    end
  endfunction

  function [TAG_W-1:0] tag_hash;
    input [39:22] pc_high;
    input [10:0] pc_low;  // {A[12:6], A[4:1]}
    input [17:0] folds;  // {fold A, fold B, 0}
    begin
      tag_hash = pc_high[35:22] ^ {10'd0, pc_high[39:36]} ^ folds[13:0] ^ {10'd0, folds[17:14]} ^
          {3'd0, pc_low};
    end
  endfunction

  // LOOKUP IN CYCLE N
  wire lk_bank = lk_pc[BANK_BIT];
  wire [SET_W-1:0] lk_set = set_hash(
      {lk_pc[21:6], lk_pc[4:1]}, lk_fold[FOLD_IDX_LSB+:`LFE_FOLD_IDX_W]
  );
  wire [TAG_W-1:0] lk_tag = tag_hash(
      lk_pc[39:22],
      {lk_pc[12:6], lk_pc[4:1]},
      {lk_fold[FOLD_TAGA_LSB+:`LFE_FOLD_TAGA_W], lk_fold[FOLD_TAGB_LSB+:`LFE_FOLD_TAGB_W], 1'b0}
  );

  wire lkb_bank = lkb_pc[BANK_BIT];
  wire [SET_W-1:0] lkb_set = set_hash(
      {lkb_pc[21:6], lkb_pc[4:1]}, lkb_fold[FOLD_IDX_LSB+:`LFE_FOLD_IDX_W]
  );
  wire [TAG_W-1:0] lkb_tag = tag_hash(
      lkb_pc[39:22],
      {lkb_pc[12:6], lkb_pc[4:1]},
      {lkb_fold[FOLD_TAGA_LSB+:`LFE_FOLD_TAGA_W], lkb_fold[FOLD_TAGB_LSB+:`LFE_FOLD_TAGB_W], 1'b0}
  );

  // TRAINING REQUESTS
  // The committed blocks are registered on entry, because trn_* arrive late from the FTQ's
  // read-out. Training sees them one cycle later. Request 1 is the younger block.
  reg req_valid_reg;
  reg req2_valid_reg;
  reg [39:1] req_pc_reg[0:1];
  reg [`LFE_FOLD_TABLE_W-1:0] req_fold_reg[0:1];
  reg [TARGET_W-1:0] req_target_reg[0:1];
  reg [1:0] req_hit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg  <= 1'b0;
      req2_valid_reg <= 1'b0;
    end else begin
      req_valid_reg  <= trn_valid;
      req2_valid_reg <= trn2_valid;
    end
  end

  always @(posedge clk) begin
    if (trn_valid) begin
      req_pc_reg[0]     <= trn_pc[39:1];
      req_fold_reg[0]   <= trn_fold[FOLD_IDX_LSB+:`LFE_FOLD_TABLE_W];
      req_target_reg[0] <= trn_target[TARGET_W:1];
      req_hit_reg[0]    <= trn_meta[0];
    end
    if (trn2_valid) begin
      req_pc_reg[1]     <= trn2_pc[39:1];
      req_fold_reg[1]   <= trn2_fold[FOLD_IDX_LSB+:`LFE_FOLD_TABLE_W];
      req_target_reg[1] <= trn2_target[TARGET_W:1];
      req_hit_reg[1]    <= trn2_meta[0];
    end
  end

  wire [1:0] req_bank;
  wire [SET_W-1:0] req_set[0:1];
  wire [TAG_W-1:0] req_tag[0:1];

  genvar rq;
  generate
    for (rq = 0; rq < 2; rq = rq + 1) begin : g_req
      wire [39:1] pc = req_pc_reg[rq];
      wire [`LFE_FOLD_TABLE_W-1:0] fold = req_fold_reg[rq];

      assign req_bank[rq] = pc[BANK_BIT];
      assign req_set[rq] = set_hash({pc[21:6], pc[4:1]}, fold[0+:`LFE_FOLD_IDX_W]);
      assign req_tag[rq] = tag_hash(
          pc[39:22],
          {pc[12:6], pc[4:1]},
          {
            fold[`LFE_FOLD_IDX_W+:`LFE_FOLD_TAGA_W],
            fold[`LFE_FOLD_IDX_W+`LFE_FOLD_TAGA_W+:`LFE_FOLD_TAGB_W],
            1'b0
          }
      );
    end
  endgenerate

  // TRAINING QUEUE
  reg [QCNT_W-1:0] q_count_reg;
  reg [QPTR_W-1:0] q_head_reg;
  reg [QPTR_W-1:0] q_tail_reg;
  reg q_bank_reg[0:QUEUE-1];
  reg [SET_W-1:0] q_set_reg[0:QUEUE-1];
  reg [TAG_W-1:0] q_tag_reg[0:QUEUE-1];
  reg [TARGET_W-1:0] q_target_reg[0:QUEUE-1];
  reg q_hit_reg[0:QUEUE-1];  // the P1 lookup hit

  // A committed block that finds the queue full is not trained. Only the bound checker reads
  // the drop pulses. The younger request takes the slot after the older one's.
  /* verilator lint_off UNUSEDSIGNAL */
  wire trn_drop_event;
  wire trn2_drop_event;
  /* verilator lint_on UNUSEDSIGNAL */
  wire q_full = q_count_reg == QUEUE_FULL;
  wire q_full_after_one = q_count_reg >= QUEUE_FULL - QCNT_ONE;
  wire q_push = req_valid_reg && !q_full;
  wire q_push2 = req2_valid_reg && (q_push ? !q_full_after_one : !q_full);
  wire [QPTR_W-1:0] q_tail2 = q_push ? q_tail_reg + QPTR_ONE : q_tail_reg;
  wire [QCNT_W-1:0] q_push_count = {{(QCNT_W - 1) {1'b0}}, q_push} +
      {{(QCNT_W - 1) {1'b0}}, q_push2};
  wire q_pop;

  assign trn_drop_event = req_valid_reg && q_full;
  assign trn2_drop_event = req2_valid_reg && !q_push2;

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
      q_bank_reg[q_tail_reg]   <= req_bank[0];
      q_set_reg[q_tail_reg]    <= req_set[0];
      q_tag_reg[q_tail_reg]    <= req_tag[0];
      q_target_reg[q_tail_reg] <= req_target_reg[0];
      q_hit_reg[q_tail_reg]    <= req_hit_reg[0];
    end
    if (q_push2) begin
      q_bank_reg[q_tail2]   <= req_bank[1];
      q_set_reg[q_tail2]    <= req_set[1];
      q_tag_reg[q_tail2]    <= req_tag[1];
      q_target_reg[q_tail2] <= req_target_reg[1];
      q_hit_reg[q_tail2]    <= req_hit_reg[1];
    end
  end

  wire head_bank = q_bank_reg[q_head_reg];
  wire [SET_W-1:0] head_set = q_set_reg[q_head_reg];

  // TRAINING PIPELINE
  // read: the queue head reads its set; mod: one way is updated from the read data; write:
  // a changed row waits in a two-row buffer until its bank is free. A read waits while an
  // update of the same set is in mod or in the buffer, and while the buffer could not take
  // its result.
  reg mod_valid_reg;
  reg mod_bank_reg;
  reg [SET_W-1:0] mod_set_reg;
  reg [TAG_W-1:0] mod_tag_reg;
  reg [TARGET_W-1:0] mod_target_reg;
  reg mod_hit_reg;

  reg [WBUF-1:0] wbuf_valid_reg;
  reg wbuf_head_reg;
  reg wbuf_tail_reg;
  reg wbuf_bank_reg[0:WBUF-1];
  reg [SET_W-1:0] wbuf_set_reg[0:WBUF-1];
  reg [WAY_W-1:0] wbuf_way_reg[0:WBUF-1];
  reg [ROW_W-1:0] wbuf_data_reg[0:WBUF-1];

  wire wr_want = wbuf_valid_reg[wbuf_head_reg];
  wire wr_bank = wbuf_bank_reg[wbuf_head_reg];
  wire [SET_W-1:0] wr_set = wbuf_set_reg[wbuf_head_reg];
  wire [WAY_W-1:0] wr_way = wbuf_way_reg[wbuf_head_reg];
  wire [ROW_W-1:0] wr_data = wbuf_data_reg[wbuf_head_reg];

  wire rd_hazard = (mod_valid_reg && mod_bank_reg == head_bank && mod_set_reg == head_set) ||
      (wbuf_valid_reg[0] && wbuf_bank_reg[0] == head_bank && wbuf_set_reg[0] == head_set) ||
      (wbuf_valid_reg[1] && wbuf_bank_reg[1] == head_bank && wbuf_set_reg[1] == head_set);
  wire rd_room = !(&wbuf_valid_reg) && !(mod_valid_reg && (|wbuf_valid_reg));
  wire rd_want = (q_count_reg != {QCNT_W{1'b0}}) && !rd_hazard && rd_room;
  wire rd_bank = head_bank;

  // BANK ARBITRATION
  wire p0_bank;
  wire p0b_bank;
  wire lkb_go;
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
      .lkb_valid(lkb_valid),
      .lkb_bank(lkb_bank),
      .lkb_go  (lkb_go),
      .advb    (advb),
      .p1b_kill(p1b_kill),
      .p0b_bank(p0b_bank),
      .wr_want (wr_want),
      .wr_bank (wr_bank),
      .wr_grant(wr_grant),
      .rd_want (rd_want),
      .rd_bank (rd_bank),
      .rd_grant(rd_grant)
  );

  // ARRAYS
  // Copy A serves the main lookup and the training reads, copy B the second lookup. A
  // training write goes to both copies of its bank.
  wire [ROW_W-1:0] bank_rdata[0:1];
  wire [ROW_W-1:0] bankb_rdata[0:1];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      localparam [0:0] BANK_ID = bank;
      wire lk_access = lk_valid && (lk_bank == BANK_ID);
      wire lkb_access = lkb_go && (lkb_bank == BANK_ID);
      wire wr_access = wr_grant && (wr_bank == BANK_ID);
      wire rd_access = rd_grant && (rd_bank == BANK_ID);

      lfe_ram_1rw #(
          .DEPTH(SETS),
          .WIDTH(ROW_W),
          .MACRO("fakeram7_64x256")
      ) u_ram (
          .clk  (clk),
          .ce   (lk_access || wr_access || rd_access),
          .we   (wr_access),
          .addr (lk_access ? lk_set : wr_access ? wr_set : head_set),
          .wdata(wr_data),
          .rdata(bank_rdata[bank])
      );

      lfe_ram_1rw #(
          .DEPTH(SETS),
          .WIDTH(ROW_W),
          .MACRO("fakeram7_64x256")
      ) u_ramb (
          .clk  (clk),
          .ce   (lkb_access || wr_access),
          .we   (wr_access),
          .addr (lkb_access ? lkb_set : wr_set),
          .wdata(wr_data),
          .rdata(bankb_rdata[bank])
      );
    end
  endgenerate

  // VALID AND RECENT BITS
  // A valid bit is set one cycle after its write, to keep the late grant off the 512 enables.
  // No read sees the gap, because a lookup of the entry reaches P0 and a training read of it
  // reaches mod two cycles after the write at the earliest. The recent bits of a set mark the
  // ways that training matched or filled lately.
  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES-1:0] recent_reg;
  reg set_valid_reg;
  reg [SET_W+WAY_W:0] set_entry_reg;  // {bank, set, way}

  always @(posedge clk) begin
    if (!rst_n) set_valid_reg <= 1'b0;
    else set_valid_reg <= wr_grant;
  end

  always @(posedge clk) begin
    set_entry_reg <= {wr_bank, wr_set, wr_way};
  end

  always @(posedge clk) begin
    if (!rst_n) valid_reg <= {ENTRIES{1'b0}};
    else if (set_valid_reg) valid_reg[set_entry_reg] <= 1'b1;
  end

  // P0 COMPARE
  // An entry predicts once its target has been seen twice, so a fresh entry of a return that
  // the stack got wrong once does not replace the stack's prediction. Training never leaves
  // two ways of a set with one tag, so the target is an OR of the hitting ways.
  function [WAYS+TARGET_W-1:0] row_compare;  // {way hits, target}
    input [ROW_W-1:0] row;
    input [WAYS-1:0] row_valid;
    input [TAG_W-1:0] tag;
    reg [WAYS-1:0] way_hit;
    reg [TARGET_W-1:0] target;
    integer way_index;
    begin
      target = {TARGET_W{1'b0}};
      for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
        way_hit[way_index] = row_valid[way_index] &&
            (row[way_index*ENTRY_W+E_TAG_LSB+:TAG_W] == tag) &&
            (row[way_index*ENTRY_W+E_CONF_LSB+:CONF_W] != CONF_ZERO);
        target = target |
            ({TARGET_W{way_hit[way_index]}} & row[way_index*ENTRY_W+E_TARGET_LSB+:TARGET_W]);
      end
      row_compare = {way_hit, target};
    end
  endfunction

  reg [SET_W-1:0] p0_set_reg;
  reg [TAG_W-1:0] p0_tag_reg;

  always @(posedge clk) begin
    if (lk_valid) begin
      p0_set_reg <= lk_set;
      p0_tag_reg <= lk_tag;
    end
  end

  wire [ROW_W-1:0] p0_row = bank_rdata[p0_bank];
  wire [WAYS-1:0] p0_valid = valid_reg[{p0_bank, p0_set_reg, {WAY_W{1'b0}}}+:WAYS];
  wire [WAYS-1:0] p0_way_hit;
  wire [TARGET_W-1:0] p0_target;

  assign {p0_way_hit, p0_target} = row_compare(p0_row, p0_valid, p0_tag_reg);

  wire p0_hit = |p0_way_hit;

  // P0B COMPARE
  reg [SET_W-1:0] p0b_set_reg;
  reg [TAG_W-1:0] p0b_tag_reg;

  always @(posedge clk) begin
    if (lkb_go) begin
      p0b_set_reg <= lkb_set;
      p0b_tag_reg <= lkb_tag;
    end
  end

  wire [ROW_W-1:0] p0b_row = bankb_rdata[p0b_bank];
  wire [WAYS-1:0] p0b_valid = valid_reg[{p0b_bank, p0b_set_reg, {WAY_W{1'b0}}}+:WAYS];
  wire [WAYS-1:0] p0b_way_hit;
  wire [TARGET_W-1:0] p0b_target;

  assign {p0b_way_hit, p0b_target} = row_compare(p0b_row, p0b_valid, p0b_tag_reg);

  wire p0b_hit = |p0b_way_hit;

  // P1 REGISTERS
  reg p1_hit_reg;
  reg [TARGET_W-1:0] p1_target_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_hit_reg <= 1'b0;
    end else if (adv) begin
      p1_hit_reg <= p0_hit;
    end
  end

  always @(posedge clk) begin
    if (adv) p1_target_reg <= p0_target;
  end

  assign p1_hit = p1_hit_reg;
  assign p1_target = {{(VA_W - TARGET_W - 1) {p1_target_reg[TARGET_W-1]}}, p1_target_reg, 1'b0};
  assign p1_meta = p1_hit_reg;

  // P1B REGISTERS
  reg p1b_hit_reg;
  reg [TARGET_W-1:0] p1b_target_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1b_hit_reg <= 1'b0;
    end else if (advb) begin
      p1b_hit_reg <= p0b_hit;
    end
  end

  always @(posedge clk) begin
    if (advb) p1b_target_reg <= p0b_target;
  end

  assign p1b_hit = p1b_hit_reg;
  assign p1b_target = {{(VA_W - TARGET_W - 1) {p1b_target_reg[TARGET_W-1]}}, p1b_target_reg, 1'b0};
  assign p1b_meta = p1b_hit_reg;

  // WAY CHOICE
  // A matching way is updated. Otherwise the victim is the lowest empty way, else the lowest
  // way with no confidence left, else the lowest way that is not recent.
  wire [ROW_W-1:0] old_row = bank_rdata[mod_bank_reg];
  wire [WAYS-1:0] old_valid = valid_reg[{mod_bank_reg, mod_set_reg, {WAY_W{1'b0}}}+:WAYS];
  wire [WAYS-1:0] old_recent = recent_reg[{mod_bank_reg, mod_set_reg, {WAY_W{1'b0}}}+:WAYS];
  reg [WAYS-1:0] old_match;
  reg [WAYS-1:0] old_spent;  // valid with confidence 0
  integer mw;

  always @* begin
    for (mw = 0; mw < WAYS; mw = mw + 1) begin
      old_match[mw] = old_valid[mw] && (old_row[mw*ENTRY_W+E_TAG_LSB+:TAG_W] == mod_tag_reg);
      old_spent[mw] = old_valid[mw] && (old_row[mw*ENTRY_W+E_CONF_LSB+:CONF_W] == CONF_ZERO);
    end
  end

  wire [WAYS-1:0] empty = ~old_valid;
  wire [WAYS-1:0] stale = ~old_recent;
  wire [WAYS-1:0] candidates = (|old_match) ? old_match : (|empty) ? empty :
      (|old_spent) ? old_spent : (|stale) ? stale : {WAYS{1'b1}};
  reg [WAY_W-1:0] way;
  integer cw;

  always @* begin
    way = {WAY_W{1'b0}};
    for (cw = WAYS - 1; cw >= 0; cw = cw - 1) begin
      if (candidates[cw]) way = cw[WAY_W-1:0];
    end
  end

  wire any_match = |old_match;
  wire [ENTRY_W-1:0] old_entry = old_row[way*ENTRY_W+:ENTRY_W];
  wire way_valid = old_valid[way];
  wire [TAG_W-1:0] old_tag = old_entry[E_TAG_LSB+:TAG_W];
  wire [CONF_W-1:0] old_conf = old_entry[E_CONF_LSB+:CONF_W];
  wire [TARGET_W-1:0] old_target = old_entry[E_TARGET_LSB+:TARGET_W];

  // ENTRY UPDATE
  reg new_write;
  reg [CONF_W-1:0] new_conf;
  reg [TARGET_W-1:0] new_target;

  // A resident entry with confidence left is aged rather than replaced. A lookup that hit an
  // entry replaced since then does not allocate, to avoid two jalrs taking turns.
  always @* begin
    new_write  = 1'b0;
    new_conf   = CONF_ZERO;
    new_target = mod_target_reg;
    if (any_match) begin
      if (old_target == mod_target_reg) begin
        new_write = old_conf != CONF_MAX;
        new_conf  = (old_conf == CONF_MAX) ? CONF_MAX : old_conf + CONF_ONE;
      end else if (old_conf != CONF_ZERO) begin
        new_write  = 1'b1;
        new_conf   = old_conf - CONF_ONE;
        new_target = old_target;
      end else begin
        new_write = 1'b1;
      end
    end else if (!mod_hit_reg) begin
      new_write = 1'b1;
      if (way_valid && old_conf != CONF_ZERO) begin
        new_conf   = old_conf - CONF_ONE;
        new_target = old_target;
      end
    end
  end

  wire fill = !any_match && !mod_hit_reg && (!way_valid || old_conf == CONF_ZERO);
  wire [TAG_W-1:0] new_tag = (any_match || fill) ? mod_tag_reg : old_tag;
  wire [ENTRY_W-1:0] new_entry = {new_conf, new_tag, new_target};
  reg [ROW_W-1:0] new_row;
  integer rw;

  always @* begin
    new_row = old_row;
    for (rw = 0; rw < WAYS; rw = rw + 1) begin
      if (way == rw[WAY_W-1:0]) new_row[rw*ENTRY_W+:ENTRY_W] = new_entry;
    end
  end

  // The used way is marked recent, and when every way would be marked only it stays marked.
  wire [WAYS-1:0] touched = {{(WAYS - 1) {1'b0}}, 1'b1} << way;
  wire [WAYS-1:0] marked = old_recent | touched;
  wire [WAYS-1:0] recent_new = (&marked) ? touched : marked;

  // PIPELINE STATE
  assign q_pop = rd_grant;
  wire wbuf_push = mod_valid_reg && new_write;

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

  always @(posedge clk) begin
    if (!rst_n) begin
      recent_reg <= {ENTRIES{1'b0}};
    end else if (mod_valid_reg && (any_match || fill)) begin
      recent_reg[{mod_bank_reg, mod_set_reg, {WAY_W{1'b0}}}+:WAYS] <= recent_new;
    end
  end

  // The mod fields load in every cycle and are used only with mod_valid_reg, so the late
  // grant drives no enable.
  always @(posedge clk) begin
    mod_bank_reg   <= head_bank;
    mod_set_reg    <= head_set;
    mod_tag_reg    <= q_tag_reg[q_head_reg];
    mod_target_reg <= q_target_reg[q_head_reg];
    mod_hit_reg    <= q_hit_reg[q_head_reg];
  end

  always @(posedge clk) begin
    if (wbuf_push) begin
      wbuf_bank_reg[wbuf_tail_reg] <= mod_bank_reg;
      wbuf_set_reg[wbuf_tail_reg]  <= mod_set_reg;
      wbuf_way_reg[wbuf_tail_reg]  <= way;
      wbuf_data_reg[wbuf_tail_reg] <= new_row;
    end
  end

endmodule
