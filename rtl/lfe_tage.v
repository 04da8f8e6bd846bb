// TAGE conditional predictor with three predictions per block.
`include "lfe_defs.vh"

module lfe_tage #(
    parameter integer AGE_PERIOD_W = 15  // aging period in committed blocks with a branch, log2
) (
    input wire clk,
    input wire rst_n,

    // lookup in cycle N
    input  wire                   lk_valid,
    input  wire                   lk_prio,
    input  wire [  `LFE_VA_W-1:0] lk_pc,
    input  wire [`LFE_FOLD_W-1:0] lk_fold,
    output wire                   lk_ready,

    // P1 result
    input  wire                        adv,
    output wire [ `LFE_TAGE_SLOTS-1:0] p1_pred,
    output wire [`LFE_TAGE_META_W-1:0] p1_meta,

    // second lookup on the second read copy, and its P1B result
    input  wire                        lkb_valid,
    input  wire [       `LFE_VA_W-1:0] lkb_pc,
    input  wire [     `LFE_FOLD_W-1:0] lkb_fold,
    input  wire                        advb,
    output wire [ `LFE_TAGE_SLOTS-1:0] p1b_pred,
    output wire [`LFE_TAGE_META_W-1:0] p1b_meta,

    // committed block
    input  wire                        trn_valid,
    input  wire [       `LFE_VA_W-1:0] trn_pc,
    input  wire [     `LFE_FOLD_W-1:0] trn_fold,
    input  wire [ `LFE_TAGE_SLOTS-1:0] trn_cond_valid,
    input  wire [ `LFE_TAGE_SLOTS-1:0] trn_cond_taken,
    input  wire [ `LFE_TAGE_SLOTS-1:0] trn_cond_pred,
    input  wire [`LFE_TAGE_META_W-1:0] trn_meta,
    output wire                        trn_drop_event,

    // younger committed block of the same cycle, only with trn_valid
    input  wire                        trn2_valid,
    input  wire [       `LFE_VA_W-1:0] trn2_pc,
    input  wire [     `LFE_FOLD_W-1:0] trn2_fold,
    input  wire [ `LFE_TAGE_SLOTS-1:0] trn2_cond_valid,
    input  wire [ `LFE_TAGE_SLOTS-1:0] trn2_cond_taken,
    input  wire [ `LFE_TAGE_SLOTS-1:0] trn2_cond_pred,
    input  wire [`LFE_TAGE_META_W-1:0] trn2_meta,
    output wire                        trn2_drop_event
);

  // WIDTHS
  localparam integer SLOTS = `LFE_TAGE_SLOTS;
  localparam integer TABLES = `LFE_TAGE_TABLES;
  localparam integer BANKS = 2;
  localparam integer ROWS = 512;  // per tagged table and bank
  localparam integer ROW_W = 9;
  localparam integer BASE_ROWS = 1024;  // per bank
  localparam integer BASE_ROW_W = 10;
  localparam integer TAG_W = 7;
  localparam integer CTR_W = 3;
  localparam integer BASE_CTR_W = 2;
  localparam integer CTRS_W = SLOTS * CTR_W;
  localparam integer ENTRY_W = TAG_W + CTRS_W;  // counters from bit 0, slot 0 first, tag on top
  localparam integer BASE_USED_W = SLOTS * BASE_CTR_W;
  localparam integer BASE_W = 8;  // macro word, counters in the low bits
  localparam integer PROV_W = 3;  // 0 base, t + 1 for tagged table t
  localparam integer QUEUE_DEPTH = 8;
  localparam [8*24-1:0] MACRO = "fakeram_512x8";

  // METADATA FIELDS
  localparam integer META_PROV_LSB = 0;
  localparam integer META_CTR_LSB = META_PROV_LSB + PROV_W;  // provider counters, slot 0 first
  localparam integer META_USEFUL_BIT = META_CTR_LSB + CTRS_W;  // provider useful bit
  localparam integer META_ALT_LSB = META_USEFUL_BIT + 1;  // alternate direction per slot
  localparam integer META_TABLE_USEFUL_LSB = META_ALT_LSB + SLOTS;  // useful bit read per table
  localparam integer META_W = META_TABLE_USEFUL_LSB + TABLES;

  localparam [CTR_W-1:0] CTR_WEAK_TAKEN = {1'b1, {(CTR_W - 1) {1'b0}}};
  localparam [CTR_W-1:0] CTR_WEAK_NOT_TAKEN = {1'b0, {(CTR_W - 1) {1'b1}}};
  localparam [PROV_W-1:0] PROV_BASE = {PROV_W{1'b0}};

  generate
    if (META_W != `LFE_TAGE_META_W) begin : g_meta_w_check
      $error("lfe_tage: metadata takes %0d bits, LFE_TAGE_META_W is %0d", META_W, `LFE_TAGE_META_W);
    end
  endgenerate

  // LOOKUP HASH
  wire                    lk_bank;
  wire [  BASE_ROW_W-1:0] lk_base_row;
  wire [TABLES*ROW_W-1:0] lk_row;
  wire [TABLES*TAG_W-1:0] lk_tag;

  lfe_tage_hash #(
      .ROW_W     (ROW_W),
      .BASE_ROW_W(BASE_ROW_W),
      .TAG_W     (TAG_W)
  ) u_lk_hash (
      .pc      (lk_pc),
      .fold    (lk_fold),
      .bank    (lk_bank),
      .base_row(lk_base_row),
      .row     (lk_row),
      .tag     (lk_tag)
  );

  wire                    lkb_bank;
  wire [  BASE_ROW_W-1:0] lkb_base_row;
  wire [TABLES*ROW_W-1:0] lkb_row;
  wire [TABLES*TAG_W-1:0] lkb_tag;

  lfe_tage_hash #(
      .ROW_W     (ROW_W),
      .BASE_ROW_W(BASE_ROW_W),
      .TAG_W     (TAG_W)
  ) u_lkb_hash (
      .pc      (lkb_pc),
      .fold    (lkb_fold),
      .bank    (lkb_bank),
      .base_row(lkb_base_row),
      .row     (lkb_row),
      .tag     (lkb_tag)
  );

  // TRAINING REQUEST
  // The committed block is registered on entry, because trn_* arrive late from the FTQ's
  // read-out. Training sees it one cycle later.
  reg                   req_valid_reg;
  reg [  `LFE_VA_W-1:0] req_pc_reg;
  reg [`LFE_FOLD_W-1:0] req_fold_reg;
  reg [      SLOTS-1:0] req_cond_valid_reg;
  reg [      SLOTS-1:0] req_cond_taken_reg;
  reg [      SLOTS-1:0] req_cond_pred_reg;
  reg [     META_W-1:0] req_meta_reg;
  reg                   req2_valid_reg;
  reg [  `LFE_VA_W-1:0] req2_pc_reg;
  reg [`LFE_FOLD_W-1:0] req2_fold_reg;
  reg [      SLOTS-1:0] req2_cond_valid_reg;
  reg [      SLOTS-1:0] req2_cond_taken_reg;
  reg [      SLOTS-1:0] req2_cond_pred_reg;
  reg [     META_W-1:0] req2_meta_reg;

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
      req_pc_reg         <= trn_pc;
      req_fold_reg       <= trn_fold;
      req_cond_valid_reg <= trn_cond_valid;
      req_cond_taken_reg <= trn_cond_taken;
      req_cond_pred_reg  <= trn_cond_pred;
      req_meta_reg       <= trn_meta;
    end
    if (trn2_valid) begin
      req2_pc_reg         <= trn2_pc;
      req2_fold_reg       <= trn2_fold;
      req2_cond_valid_reg <= trn2_cond_valid;
      req2_cond_taken_reg <= trn2_cond_taken;
      req2_cond_pred_reg  <= trn2_cond_pred;
      req2_meta_reg       <= trn2_meta;
    end
  end

  // TRAINING
  wire                    trn_bank;
  wire [  BASE_ROW_W-1:0] trn_base_row;
  wire [TABLES*ROW_W-1:0] trn_row;
  wire [TABLES*TAG_W-1:0] trn_tag;

  lfe_tage_hash #(
      .ROW_W     (ROW_W),
      .BASE_ROW_W(BASE_ROW_W),
      .TAG_W     (TAG_W)
  ) u_trn_hash (
      .pc      (req_pc_reg),
      .fold    (req_fold_reg),
      .bank    (trn_bank),
      .base_row(trn_base_row),
      .row     (trn_row),
      .tag     (trn_tag)
  );

  wire                    trn2_bank;
  wire [  BASE_ROW_W-1:0] trn2_base_row;
  wire [TABLES*ROW_W-1:0] trn2_row;
  wire [TABLES*TAG_W-1:0] trn2_tag;

  lfe_tage_hash #(
      .ROW_W     (ROW_W),
      .BASE_ROW_W(BASE_ROW_W),
      .TAG_W     (TAG_W)
  ) u_trn2_hash (
      .pc      (req2_pc_reg),
      .fold    (req2_fold_reg),
      .bank    (trn2_bank),
      .base_row(trn2_base_row),
      .row     (trn2_row),
      .tag     (trn2_tag)
  );

  wire                      head_valid;
  wire                      head_pop;
  wire                      head_bank;
  wire [  TABLES*ROW_W-1:0] head_row;
  wire [    BASE_ROW_W-1:0] head_base_row;
  wire [        TABLES-1:0] head_entry_we;
  wire [TABLES*ENTRY_W-1:0] head_entry_data;
  wire [        TABLES-1:0] head_useful_we;
  wire [        TABLES-1:0] head_useful_data;
  wire                      head_base_we;
  wire [   BASE_USED_W-1:0] head_base_data;

  lfe_tage_train #(
      .ROW_W     (ROW_W),
      .BASE_ROW_W(BASE_ROW_W),
      .TAG_W     (TAG_W),
      .CTR_W     (CTR_W),
      .BASE_CTR_W(BASE_CTR_W),
      .PROV_W    (PROV_W),
      .DEPTH     (QUEUE_DEPTH)
  ) u_train (
      .clk                (clk),
      .rst_n              (rst_n),
      .trn_valid          (req_valid_reg),
      .trn_cond_valid     (req_cond_valid_reg),
      .trn_cond_taken     (req_cond_taken_reg),
      .trn_cond_pred      (req_cond_pred_reg),
      .trn_bank           (trn_bank),
      .trn_row            (trn_row),
      .trn_base_row       (trn_base_row),
      .trn_tag            (trn_tag),
      .trn_provider       (req_meta_reg[META_PROV_LSB+:PROV_W]),
      .trn_provider_ctr   (req_meta_reg[META_CTR_LSB+:CTRS_W]),
      .trn_provider_useful(req_meta_reg[META_USEFUL_BIT]),
      .trn_alt_taken      (req_meta_reg[META_ALT_LSB+:SLOTS]),
      .trn_table_useful   (req_meta_reg[META_TABLE_USEFUL_LSB+:TABLES]),
      .drop_event         (trn_drop_event),
      .trn2_valid          (req2_valid_reg),
      .trn2_cond_valid     (req2_cond_valid_reg),
      .trn2_cond_taken     (req2_cond_taken_reg),
      .trn2_cond_pred      (req2_cond_pred_reg),
      .trn2_bank           (trn2_bank),
      .trn2_row            (trn2_row),
      .trn2_base_row       (trn2_base_row),
      .trn2_tag            (trn2_tag),
      .trn2_provider       (req2_meta_reg[META_PROV_LSB+:PROV_W]),
      .trn2_provider_ctr   (req2_meta_reg[META_CTR_LSB+:CTRS_W]),
      .trn2_provider_useful(req2_meta_reg[META_USEFUL_BIT]),
      .trn2_alt_taken      (req2_meta_reg[META_ALT_LSB+:SLOTS]),
      .trn2_table_useful   (req2_meta_reg[META_TABLE_USEFUL_LSB+:TABLES]),
      .drop2_event         (trn2_drop_event),
      .head_valid         (head_valid),
      .head_pop           (head_pop),
      .head_bank          (head_bank),
      .head_row           (head_row),
      .head_base_row      (head_base_row),
      .head_entry_we      (head_entry_we),
      .head_entry_data    (head_entry_data),
      .head_useful_we     (head_useful_we),
      .head_useful_data   (head_useful_data),
      .head_base_we       (head_base_we),
      .head_base_data     (head_base_data)
  );

  // BANK ARBITRATION
  // A queued write takes its bank in both copies whenever neither lookup uses it. After one
  // cycle of waiting it takes the bank from the lookups and lowers lk_ready, unless lk_prio is
  // high. That write always completes, so the next one has not waited yet, and lk_ready is
  // never low in two cycles running. lk_ready does not depend on lkb_valid, because the
  // second lookup is issued only with lk_ready. It takes the second lookup's bank into
  // account only after that lookup held a write, so an idle second lookup changes nothing.
  reg  blocked_reg;  // the head waited for a lookup in the last cycle
  reg  blocked_b_reg;  // the second lookup was among the causes

  wire lkb_go = lkb_valid && lk_ready;
  wire steal = head_valid && blocked_reg && !lk_prio &&
      ((head_bank == lk_bank) || (blocked_b_reg && head_bank == lkb_bank));
  wire conflict_a = lk_valid && (lk_bank == head_bank);
  wire conflict_b = lkb_go && (lkb_bank == head_bank);
  wire write_go = head_valid && !conflict_a && !conflict_b;

  assign lk_ready = !steal;
  assign head_pop = write_go;

  always @(posedge clk) begin
    if (!rst_n) begin
      blocked_reg   <= 1'b0;
      blocked_b_reg <= 1'b0;
    end else begin
      blocked_reg   <= head_valid && !write_go;
      blocked_b_reg <= head_valid && conflict_b;
    end
  end

  // AGING
  // Every 2^AGE_PERIOD_W committed blocks with a conditional, all useful bits are cleared. The
  // clear is registered first, because it fans out to every useful bit.
  reg  [AGE_PERIOD_W-1:0] age_count_reg;
  reg                     age_clear_reg;
  wire                    age_tick = req_valid_reg && |req_cond_valid_reg;
  wire                    age_tick2 = req2_valid_reg && |req2_cond_valid_reg;
  wire [  AGE_PERIOD_W:0] age_sum = {1'b0, age_count_reg} + {{AGE_PERIOD_W{1'b0}}, age_tick} +
      {{AGE_PERIOD_W{1'b0}}, age_tick2};
  wire                    age_start = age_sum[AGE_PERIOD_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      age_count_reg <= {AGE_PERIOD_W{1'b0}};
      age_clear_reg <= 1'b0;
    end else begin
      age_count_reg <= age_sum[AGE_PERIOD_W-1:0];
      age_clear_reg <= age_start;
    end
  end

  // USEFUL BITS
  // They are flops rather than an array, so that aging clears all of them in one cycle. They
  // are read in P0 with the registered rows, in parallel with the tag compare.
  reg     [BANKS*ROWS-1:0] useful_reg[0:TABLES-1];
  integer                  uw;

  always @(posedge clk) begin
    for (uw = 0; uw < TABLES; uw = uw + 1) begin
      if (!rst_n || age_clear_reg) begin
        useful_reg[uw] <= {(BANKS * ROWS) {1'b0}};
      end else if (write_go && head_useful_we[uw]) begin
        useful_reg[uw][{head_bank, head_row[uw*ROW_W+:ROW_W]}] <= head_useful_data[uw];
      end
    end
  end

  // ARRAYS
  // Copy A serves the main lookup and copy B the second one, and a training write goes to
  // both copies of its bank.
  wire [BANKS-1:0] look;
  wire [BANKS-1:0] lookb;
  wire [BANKS-1:0] write_bank;
  wire [2*BANKS*TABLES*ENTRY_W-1:0] entry_rdata;  // copy, then bank, then table
  wire [2*BANKS*BASE_W-1:0] base_rdata;

  genvar c;
  genvar b;
  genvar t;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam [0:0] BANK_ID = b;

      assign look[b] = lk_valid && (lk_bank == BANK_ID);
      assign lookb[b] = lkb_go && (lkb_bank == BANK_ID);
      assign write_bank[b] = write_go && (head_bank == BANK_ID);
    end

    for (c = 0; c < 2; c = c + 1) begin : g_copy
      for (b = 0; b < BANKS; b = b + 1) begin : g_bank
        wire copy_look = (c == 0) ? look[b] : lookb[b];
        wire [TABLES*ROW_W-1:0] copy_row = (c == 0) ? lk_row : lkb_row;
        wire [BASE_ROW_W-1:0] copy_base_row = (c == 0) ? lk_base_row : lkb_base_row;

        for (t = 0; t < TABLES; t = t + 1) begin : g_table
          lfe_ram_1rw #(
              .DEPTH(ROWS),
              .WIDTH(ENTRY_W),
              .MACRO(MACRO)
          ) u_entry (
              .clk  (clk),
              .ce   (copy_look || (write_bank[b] && head_entry_we[t])),
              .we   (!copy_look),
              .addr (copy_look ? copy_row[t*ROW_W+:ROW_W] : head_row[t*ROW_W+:ROW_W]),
              .wdata(head_entry_data[t*ENTRY_W+:ENTRY_W]),
              .rdata(entry_rdata[((c*BANKS+b)*TABLES+t)*ENTRY_W+:ENTRY_W])
          );
        end

        lfe_ram_1rw #(
            .DEPTH(BASE_ROWS),
            .WIDTH(BASE_W),
            .MACRO(MACRO)
        ) u_base (
            .clk  (clk),
            .ce   (copy_look || (write_bank[b] && head_base_we)),
            .we   (!copy_look),
            .addr (copy_look ? copy_base_row : head_base_row),
            .wdata({{(BASE_W - BASE_USED_W) {1'b0}}, head_base_data}),
            .rdata(base_rdata[(c*BANKS+b)*BASE_W+:BASE_W])
        );
      end
    end
  endgenerate

  // LOOKUP STAGES
  // Each copy has its own P0 compare, hold and P1 registers. The compare result is kept at
  // the end of the first P0 cycle, because a training write may reuse the bank while P0
  // stalls.
  wire [1:0] stage_look = {lkb_go, lk_valid};
  wire [1:0] stage_adv = {advb, adv};
  wire [1:0] stage_bank = {lkb_bank, lk_bank};
  wire [2*TABLES*ROW_W-1:0] stage_row = {lkb_row, lk_row};
  wire [2*TABLES*TAG_W-1:0] stage_tag = {lkb_tag, lk_tag};
  wire [2*SLOTS-1:0] stage_pred;
  wire [2*META_W-1:0] stage_meta;

  generate
    for (c = 0; c < 2; c = c + 1) begin : g_stage

      // P0 STATE
      reg                    p0_fresh_reg;  // the arrays hold this block's rows
      reg                    p0_bank_reg;
      reg [TABLES*ROW_W-1:0] p0_row_reg;
      reg [TABLES*TAG_W-1:0] p0_tag_reg;

      always @(posedge clk) begin
        if (!rst_n) p0_fresh_reg <= 1'b0;
        else p0_fresh_reg <= stage_look[c];
      end

      always @(posedge clk) begin
        if (stage_look[c]) begin
          p0_bank_reg <= stage_bank[c];
          p0_row_reg  <= stage_row[c*TABLES*ROW_W+:TABLES*ROW_W];
          p0_tag_reg  <= stage_tag[c*TABLES*TAG_W+:TABLES*TAG_W];
        end
      end

      // P0 COMPARE
      wire [2*TABLES*ENTRY_W-1:0] copy_entry = entry_rdata[c*BANKS*TABLES*ENTRY_W+:
          BANKS*TABLES*ENTRY_W];
      wire [2*BASE_W-1:0] copy_base = base_rdata[c*BANKS*BASE_W+:BANKS*BASE_W];
      wire [TABLES*ENTRY_W-1:0] read_entry = p0_bank_reg ?
          copy_entry[TABLES*ENTRY_W+:TABLES*ENTRY_W] : copy_entry[0+:TABLES*ENTRY_W];
      wire [BASE_W-1:0] read_base = p0_bank_reg ? copy_base[BASE_W+:BASE_W] :
          copy_base[0+:BASE_W];
      reg [TABLES-1:0] read_useful;
      integer ur;

      always @* begin
        for (ur = 0; ur < TABLES; ur = ur + 1)
        read_useful[ur] = useful_reg[ur][{p0_bank_reg, p0_row_reg[ur*ROW_W+:ROW_W]}];
      end

      reg [TABLES-1:0] hit;
      reg [PROV_W-1:0] provider;
      reg [CTRS_W-1:0] provider_ctr;
      reg provider_useful;
      reg [SLOTS-1:0] provider_taken;
      reg [SLOTS-1:0] alt_taken;
      reg [SLOTS-1:0] use_alt;
      reg [SLOTS-1:0] live_pred;
      reg [ENTRY_W-1:0] entry;
      reg [CTR_W-1:0] ctr;
      reg [BASE_CTR_W-1:0] base_ctr;
      integer pt;
      integer pk;

      always @* begin
        for (pk = 0; pk < SLOTS; pk = pk + 1) begin
          base_ctr = read_base[pk*BASE_CTR_W+:BASE_CTR_W];
          provider_ctr[pk*CTR_W+:CTR_W] = {{(CTR_W - BASE_CTR_W) {1'b0}}, base_ctr};
          provider_taken[pk] = base_ctr[BASE_CTR_W-1];
        end
        provider        = PROV_BASE;
        provider_useful = 1'b0;
        alt_taken       = provider_taken;

        // the longest table that hits provides, the next one below it is the alternate
        for (pt = 0; pt < TABLES; pt = pt + 1) begin
          entry   = read_entry[pt*ENTRY_W+:ENTRY_W];
          hit[pt] = (entry[CTRS_W+:TAG_W] == p0_tag_reg[pt*TAG_W+:TAG_W]);
          if (hit[pt]) begin
            alt_taken       = provider_taken;
            provider        = pt[PROV_W-1:0] + 1'b1;
            provider_ctr    = entry[0+:CTRS_W];
            provider_useful = read_useful[pt];
            for (pk = 0; pk < SLOTS; pk = pk + 1) provider_taken[pk] = entry[pk*CTR_W+CTR_W-1];
          end
        end

        // a fresh entry that has not yet proved useful defers to the alternate while weak
        for (pk = 0; pk < SLOTS; pk = pk + 1) begin
          ctr = provider_ctr[pk*CTR_W+:CTR_W];
          use_alt[pk] = (provider != PROV_BASE) && !provider_useful &&
              ((ctr == CTR_WEAK_TAKEN) || (ctr == CTR_WEAK_NOT_TAKEN));
          live_pred[pk] = use_alt[pk] ? alt_taken[pk] : provider_taken[pk];
        end
      end

      wire [META_W-1:0] live_meta;
      assign live_meta[META_PROV_LSB+:PROV_W]         = provider;
      assign live_meta[META_CTR_LSB+:CTRS_W]          = provider_ctr;
      assign live_meta[META_USEFUL_BIT]               = provider_useful;
      assign live_meta[META_ALT_LSB+:SLOTS]           = alt_taken;
      assign live_meta[META_TABLE_USEFUL_LSB+:TABLES] = read_useful;

      // HOLD AND P1
      reg [ SLOTS-1:0] hold_pred_reg;
      reg [META_W-1:0] hold_meta_reg;
      reg [ SLOTS-1:0] p1_pred_reg;
      reg [META_W-1:0] p1_meta_reg;

      always @(posedge clk) begin
        if (p0_fresh_reg) begin
          hold_pred_reg <= live_pred;
          hold_meta_reg <= live_meta;
        end
        if (stage_adv[c]) begin
          p1_pred_reg <= p0_fresh_reg ? live_pred : hold_pred_reg;
          p1_meta_reg <= p0_fresh_reg ? live_meta : hold_meta_reg;
        end
      end

      assign stage_pred[c*SLOTS+:SLOTS] = p1_pred_reg;
      assign stage_meta[c*META_W+:META_W] = p1_meta_reg;
    end
  endgenerate

  assign p1_pred  = stage_pred[0+:SLOTS];
  assign p1_meta  = stage_meta[0+:META_W];
  assign p1b_pred = stage_pred[SLOTS+:SLOTS];
  assign p1b_meta = stage_meta[META_W+:META_W];

endmodule
