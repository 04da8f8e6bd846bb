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

    // training from a committed JALR or ICALL exit
    input wire                       trn_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [      `LFE_VA_W-1:0] trn_pc,      // block start
    input wire [    `LFE_FOLD_W-1:0] trn_fold,    // snapshot at block start
    input wire [      `LFE_VA_W-1:0] trn_target,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`LFE_ITT_META_W-1:0] trn_meta
);

  // GEOMETRY
  localparam integer VA_W = `LFE_VA_W;
  localparam integer BANK_ROWS = 256;
  localparam integer ROW_W = 8;
  localparam integer ENTRIES = 2 * BANK_ROWS;
  localparam integer TAG_W = 18;
  localparam integer CONF_W = 2;
  localparam integer TARGET_W = 48;  // VA[48:1], sign-extended from VA[48]
  localparam integer ENTRY_W = TARGET_W + TAG_W + CONF_W;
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
  localparam integer WBUF = 2;  // entries waiting for a write

  // HASHES
  function [ROW_W-1:0] row_hash;
    input [21:6] pc_bits;
    input [`LFE_FOLD_IDX_W-1:0] fold_index;
    begin
      row_hash = pc_bits[13:6] ^ pc_bits[21:14] ^ fold_index[7:0] ^ {6'd0, fold_index[9:8]};
    end
  endfunction

  function [TAG_W-1:0] tag_hash;
    input [39:22] pc_high;
    input [4:1] pc_offset;
    input [`LFE_FOLD_TAGA_W-1:0] fold_tag_a;
    input [`LFE_FOLD_TAGB_W-1:0] fold_tag_b;
    begin
      tag_hash = pc_high ^ {fold_tag_a, fold_tag_b, 1'b0} ^ {14'd0, pc_offset};
    end
  endfunction

  // LOOKUP IN CYCLE N
  wire lk_bank = lk_pc[BANK_BIT];
  wire [ROW_W-1:0] lk_row = row_hash(lk_pc[21:6], lk_fold[FOLD_IDX_LSB+:`LFE_FOLD_IDX_W]);
  wire [TAG_W-1:0] lk_tag = tag_hash(
      lk_pc[39:22],
      lk_pc[4:1],
      lk_fold[FOLD_TAGA_LSB+:`LFE_FOLD_TAGA_W],
      lk_fold[FOLD_TAGB_LSB+:`LFE_FOLD_TAGB_W]
  );

  // TRAINING REQUEST
  // The committed block is registered on entry, because trn_* arrive late from the FTQ's
  // read-out. Training sees it one cycle later.
  reg req_valid_reg;
  reg [39:1] req_pc_reg;
  reg [`LFE_FOLD_TABLE_W-1:0] req_fold_reg;
  reg [TARGET_W-1:0] req_target_reg;
  reg req_hit_reg;

  always @(posedge clk) begin
    if (!rst_n) req_valid_reg <= 1'b0;
    else req_valid_reg <= trn_valid;
  end

  always @(posedge clk) begin
    if (trn_valid) begin
      req_pc_reg     <= trn_pc[39:1];
      req_fold_reg   <= trn_fold[FOLD_IDX_LSB+:`LFE_FOLD_TABLE_W];
      req_target_reg <= trn_target[TARGET_W:1];
      req_hit_reg    <= trn_meta[0];
    end
  end

  wire req_bank = req_pc_reg[BANK_BIT];
  wire [ROW_W-1:0] req_row = row_hash(req_pc_reg[21:6], req_fold_reg[0+:`LFE_FOLD_IDX_W]);
  wire [TAG_W-1:0] req_tag = tag_hash(
      req_pc_reg[39:22],
      req_pc_reg[4:1],
      req_fold_reg[`LFE_FOLD_IDX_W+:`LFE_FOLD_TAGA_W],
      req_fold_reg[`LFE_FOLD_IDX_W+`LFE_FOLD_TAGA_W+:`LFE_FOLD_TAGB_W]
  );

  // TRAINING QUEUE
  reg [QCNT_W-1:0] q_count_reg;
  reg [QPTR_W-1:0] q_head_reg;
  reg [QPTR_W-1:0] q_tail_reg;
  reg q_bank_reg[0:QUEUE-1];
  reg [ROW_W-1:0] q_row_reg[0:QUEUE-1];
  reg [TAG_W-1:0] q_tag_reg[0:QUEUE-1];
  reg [TARGET_W-1:0] q_target_reg[0:QUEUE-1];
  reg q_hit_reg[0:QUEUE-1];  // the P1 lookup hit

  // A committed block that finds the queue full is not trained. Only the bound checker reads
  // the drop pulse.
  /* verilator lint_off UNUSEDSIGNAL */
  wire trn_drop_event;
  /* verilator lint_on UNUSEDSIGNAL */
  wire q_full = q_count_reg == QUEUE_FULL;
  wire q_push = req_valid_reg && !q_full;
  wire q_pop;

  assign trn_drop_event = req_valid_reg && q_full;

  always @(posedge clk) begin
    if (!rst_n) begin
      q_count_reg <= {QCNT_W{1'b0}};
      q_head_reg  <= {QPTR_W{1'b0}};
      q_tail_reg  <= {QPTR_W{1'b0}};
    end else begin
      if (q_push) q_tail_reg <= q_tail_reg + QPTR_ONE;
      if (q_pop) q_head_reg <= q_head_reg + QPTR_ONE;
      if (q_push && !q_pop) q_count_reg <= q_count_reg + QCNT_ONE;
      else if (q_pop && !q_push) q_count_reg <= q_count_reg - QCNT_ONE;
    end
  end

  always @(posedge clk) begin
    if (q_push) begin
      q_bank_reg[q_tail_reg]   <= req_bank;
      q_row_reg[q_tail_reg]    <= req_row;
      q_tag_reg[q_tail_reg]    <= req_tag;
      q_target_reg[q_tail_reg] <= req_target_reg;
      q_hit_reg[q_tail_reg]    <= req_hit_reg;
    end
  end

  wire head_bank = q_bank_reg[q_head_reg];
  wire [ROW_W-1:0] head_row = q_row_reg[q_head_reg];

  // TRAINING PIPELINE
  // read: the queue head reads its entry; mod: the entry is updated from the read data;
  // write: a changed entry waits in a two-entry buffer until its bank is free. A read waits
  // while an update of the same entry is in mod or in the buffer, and while the buffer could
  // not take its result.
  reg mod_valid_reg;
  reg mod_bank_reg;
  reg [ROW_W-1:0] mod_row_reg;
  reg [TAG_W-1:0] mod_tag_reg;
  reg [TARGET_W-1:0] mod_target_reg;
  reg mod_hit_reg;

  reg [WBUF-1:0] wbuf_valid_reg;
  reg wbuf_head_reg;
  reg wbuf_tail_reg;
  reg wbuf_bank_reg[0:WBUF-1];
  reg [ROW_W-1:0] wbuf_row_reg[0:WBUF-1];
  reg [ENTRY_W-1:0] wbuf_data_reg[0:WBUF-1];

  wire wr_want = wbuf_valid_reg[wbuf_head_reg];
  wire wr_bank = wbuf_bank_reg[wbuf_head_reg];
  wire [ROW_W-1:0] wr_row = wbuf_row_reg[wbuf_head_reg];
  wire [ENTRY_W-1:0] wr_data = wbuf_data_reg[wbuf_head_reg];

  wire rd_hazard = (mod_valid_reg && mod_bank_reg == head_bank && mod_row_reg == head_row) ||
      (wbuf_valid_reg[0] && wbuf_bank_reg[0] == head_bank && wbuf_row_reg[0] == head_row) ||
      (wbuf_valid_reg[1] && wbuf_bank_reg[1] == head_bank && wbuf_row_reg[1] == head_row);
  wire rd_room = !(&wbuf_valid_reg) && !(mod_valid_reg && (|wbuf_valid_reg));
  wire rd_want = (q_count_reg != {QCNT_W{1'b0}}) && !rd_hazard && rd_room;
  wire rd_bank = head_bank;

  // BANK ARBITRATION
  wire p0_bank;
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
      .wr_want (wr_want),
      .wr_bank (wr_bank),
      .wr_grant(wr_grant),
      .rd_want (rd_want),
      .rd_bank (rd_bank),
      .rd_grant(rd_grant)
  );

  // ARRAYS
  wire [ENTRY_W-1:0] bank_rdata[0:1];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      localparam [0:0] BANK_ID = bank;
      wire lk_access = lk_valid && (lk_bank == BANK_ID);
      wire wr_access = wr_grant && (wr_bank == BANK_ID);
      wire rd_access = rd_grant && (rd_bank == BANK_ID);

      lfe_ram_1rw #(
          .DEPTH(BANK_ROWS),
          .WIDTH(ENTRY_W),
          .MACRO("fakeram7_256x34")
      ) u_ram (
          .clk  (clk),
          .ce   (lk_access || wr_access || rd_access),
          .we   (wr_access),
          .addr (lk_access ? lk_row : wr_access ? wr_row : head_row),
          .wdata(wr_data),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // VALID BITS
  // A valid bit is set one cycle after its write, to keep the late grant off the 512 enables.
  // No read sees the gap, because a lookup of the entry reaches P0 and a training read of it
  // reaches mod two cycles after the write at the earliest.
  reg [ENTRIES-1:0] valid_reg;
  reg set_valid_reg;
  reg [ROW_W:0] set_entry_reg;  // {bank, row}

  always @(posedge clk) begin
    if (!rst_n) set_valid_reg <= 1'b0;
    else set_valid_reg <= wr_grant;
  end

  always @(posedge clk) begin
    set_entry_reg <= {wr_bank, wr_row};
  end

  always @(posedge clk) begin
    if (!rst_n) valid_reg <= {ENTRIES{1'b0}};
    else if (set_valid_reg) valid_reg[set_entry_reg] <= 1'b1;
  end

  // P0 COMPARE
  reg [ROW_W-1:0] p0_row_reg;
  reg [TAG_W-1:0] p0_tag_reg;

  always @(posedge clk) begin
    if (lk_valid) begin
      p0_row_reg <= lk_row;
      p0_tag_reg <= lk_tag;
    end
  end

  wire [TARGET_W-1:0] p0_target = bank_rdata[p0_bank][E_TARGET_LSB+:TARGET_W];
  // An entry predicts once its target has been seen twice, so a fresh entry of a return that
  // the stack got wrong once does not replace the stack's prediction.
  wire p0_hit = valid_reg[{p0_bank, p0_row_reg}] &&
      (bank_rdata[p0_bank][E_TAG_LSB+:TAG_W] == p0_tag_reg) &&
      (bank_rdata[p0_bank][E_CONF_LSB+:CONF_W] != CONF_ZERO);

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

  // ENTRY UPDATE
  wire [ENTRY_W-1:0] old_entry = bank_rdata[mod_bank_reg];
  wire old_valid = valid_reg[{mod_bank_reg, mod_row_reg}];
  wire [TAG_W-1:0] old_tag = old_entry[E_TAG_LSB+:TAG_W];
  wire [CONF_W-1:0] old_conf = old_entry[E_CONF_LSB+:CONF_W];
  wire [TARGET_W-1:0] old_target = old_entry[E_TARGET_LSB+:TARGET_W];
  wire old_match = old_valid && (old_tag == mod_tag_reg);

  reg new_write;
  reg [CONF_W-1:0] new_conf;
  reg [TARGET_W-1:0] new_target;

  // A resident entry with confidence left is aged rather than replaced. A lookup that hit an
  // entry replaced since then does not allocate, to avoid two jalrs taking turns.
  always @* begin
    new_write  = 1'b0;
    new_conf   = CONF_ZERO;
    new_target = mod_target_reg;
    if (old_match) begin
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
      if (old_valid && old_conf != CONF_ZERO) begin
        new_conf   = old_conf - CONF_ONE;
        new_target = old_target;
      end
    end
  end

  wire [TAG_W-1:0] new_tag = (old_match || !old_valid || old_conf == CONF_ZERO) ? mod_tag_reg : old_tag;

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

  // The mod fields load in every cycle and are used only with mod_valid_reg, so the late
  // grant drives no enable.
  always @(posedge clk) begin
    mod_bank_reg   <= head_bank;
    mod_row_reg    <= head_row;
    mod_tag_reg    <= q_tag_reg[q_head_reg];
    mod_target_reg <= q_target_reg[q_head_reg];
    mod_hit_reg    <= q_hit_reg[q_head_reg];
  end

  always @(posedge clk) begin
    if (wbuf_push) begin
      wbuf_bank_reg[wbuf_tail_reg] <= mod_bank_reg;
      wbuf_row_reg[wbuf_tail_reg]  <= mod_row_reg;
      wbuf_data_reg[wbuf_tail_reg] <= {new_conf, new_tag, new_target};
    end
  end

endmodule
