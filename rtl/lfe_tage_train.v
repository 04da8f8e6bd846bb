// TAGE update of a committed block and the queue of its table writes.
`include "lfe_defs.vh"

module lfe_tage_train #(
    parameter integer ROW_W      = 9,
    parameter integer BASE_ROW_W = 10,
    parameter integer TAG_W      = 7,
    parameter integer CTR_W      = 3,
    parameter integer BASE_CTR_W = 2,
    parameter integer PROV_W     = 3,
    parameter integer DEPTH      = 4
) (
    input wire clk,
    input wire rst_n,

    // committed block, hashed, with its metadata taken apart
    input  wire                              trn_valid,
    input  wire [       `LFE_TAGE_SLOTS-1:0] trn_cond_valid,
    input  wire [       `LFE_TAGE_SLOTS-1:0] trn_cond_taken,
    input  wire [       `LFE_TAGE_SLOTS-1:0] trn_cond_pred,
    input  wire                              trn_bank,
    input  wire [`LFE_TAGE_TABLES*ROW_W-1:0] trn_row,
    input  wire [            BASE_ROW_W-1:0] trn_base_row,
    input  wire [`LFE_TAGE_TABLES*TAG_W-1:0] trn_tag,
    input  wire [                PROV_W-1:0] trn_provider,
    input  wire [ `LFE_TAGE_SLOTS*CTR_W-1:0] trn_provider_ctr,
    input  wire                              trn_provider_useful,
    input  wire [       `LFE_TAGE_SLOTS-1:0] trn_alt_taken,
    input  wire [      `LFE_TAGE_TABLES-1:0] trn_table_useful,
    output wire                              drop_event,

    // oldest queued write
    output wire                                                      head_valid,
    input  wire                                                      head_pop,
    output wire                                                      head_bank,
    output wire [                        `LFE_TAGE_TABLES*ROW_W-1:0] head_row,
    output wire [                                    BASE_ROW_W-1:0] head_base_row,
    output wire [                              `LFE_TAGE_TABLES-1:0] head_entry_we,
    output reg  [`LFE_TAGE_TABLES*(TAG_W+`LFE_TAGE_SLOTS*CTR_W)-1:0] head_entry_data,
    output wire [                              `LFE_TAGE_TABLES-1:0] head_useful_we,
    output wire [                              `LFE_TAGE_TABLES-1:0] head_useful_data,
    output wire                                                      head_base_we,
    output wire [                    `LFE_TAGE_SLOTS*BASE_CTR_W-1:0] head_base_data
);

  localparam integer SLOTS = `LFE_TAGE_SLOTS;
  localparam integer TABLES = `LFE_TAGE_TABLES;
  localparam integer CTRS_W = SLOTS * CTR_W;
  localparam integer BASE_W = SLOTS * BASE_CTR_W;
  localparam integer ENTRY_W = TAG_W + CTRS_W;
  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam integer LFSR_W = 16;

  localparam [CTR_W-1:0] CTR_MAX = {CTR_W{1'b1}};
  localparam [CTR_W-1:0] CTR_MIN = {CTR_W{1'b0}};
  localparam [CTR_W-1:0] CTR_ONE = {{(CTR_W - 1) {1'b0}}, 1'b1};
  localparam [CTR_W-1:0] CTR_WEAK_TAKEN = {1'b1, {(CTR_W - 1) {1'b0}}};
  localparam [CTR_W-1:0] CTR_WEAK_NOT_TAKEN = {1'b0, {(CTR_W - 1) {1'b1}}};
  localparam [BASE_CTR_W-1:0] BASE_MAX = {BASE_CTR_W{1'b1}};
  localparam [BASE_CTR_W-1:0] BASE_MIN = {BASE_CTR_W{1'b0}};
  localparam [BASE_CTR_W-1:0] BASE_ONE = {{(BASE_CTR_W - 1) {1'b0}}, 1'b1};
  localparam [PROV_W-1:0] PROV_BASE = {PROV_W{1'b0}};
  localparam [LFSR_W-1:0] LFSR_SEED = 16'h0001;
  localparam [LFSR_W-1:0] LFSR_TAPS = 16'hb400;  // x^16 + x^14 + x^13 + x^11 + 1
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [PTR_W-1:0] PTR_LAST = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [PTR_W-1:0] PTR_ONE = {{(PTR_W - 1) {1'b0}}, 1'b1};

  // PROVIDER UPDATE
  wire                     base_provider = (trn_provider == PROV_BASE);
  reg     [     SLOTS-1:0] provider_taken;
  reg     [    CTRS_W-1:0] provider_next;
  reg     [    BASE_W-1:0] base_now;
  reg     [    BASE_W-1:0] base_next;
  reg     [     CTR_W-1:0] ctr;
  reg     [BASE_CTR_W-1:0] base_ctr;
  reg     [    CTRS_W-1:0] alloc_ctrs;
  reg     [    TABLES-1:0] provider_hot;
  reg     [    TABLES-1:0] above;
  reg     [     TAG_W-1:0] provider_tag;
  integer                  k;
  integer                  t;

  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      ctr = trn_provider_ctr[k*CTR_W+:CTR_W];
      base_ctr = ctr[BASE_CTR_W-1:0];
      base_now[k*BASE_CTR_W+:BASE_CTR_W] = base_ctr;
      provider_taken[k] = base_provider ? base_ctr[BASE_CTR_W-1] : ctr[CTR_W-1];

      if (!trn_cond_valid[k]) begin
        provider_next[k*CTR_W+:CTR_W] = ctr;
      end else if (trn_cond_taken[k]) begin
        provider_next[k*CTR_W+:CTR_W] = (ctr == CTR_MAX) ? CTR_MAX : ctr + CTR_ONE;
      end else begin
        provider_next[k*CTR_W+:CTR_W] = (ctr == CTR_MIN) ? CTR_MIN : ctr - CTR_ONE;
      end

      if (!trn_cond_valid[k]) begin
        base_next[k*BASE_CTR_W+:BASE_CTR_W] = base_ctr;
      end else if (trn_cond_taken[k]) begin
        base_next[k*BASE_CTR_W+:BASE_CTR_W] = (base_ctr == BASE_MAX) ? BASE_MAX : base_ctr + BASE_ONE;
      end else begin
        base_next[k*BASE_CTR_W+:BASE_CTR_W] = (base_ctr == BASE_MIN) ? BASE_MIN : base_ctr - BASE_ONE;
      end

      // a slot without a branch starts from the provider's direction
      alloc_ctrs[k*CTR_W+:CTR_W] = (trn_cond_valid[k] ? trn_cond_taken[k] : provider_taken[k]) ?
          CTR_WEAK_TAKEN : CTR_WEAK_NOT_TAKEN;
    end

    provider_tag = {TAG_W{1'b0}};
    for (t = 0; t < TABLES; t = t + 1) begin
      provider_hot[t] = (trn_provider == t[PROV_W-1:0] + 1'b1);
      above[t] = (trn_provider <= t[PROV_W-1:0]);
      provider_tag = provider_tag | ({TAG_W{provider_hot[t]}} & trn_tag[t*TAG_W+:TAG_W]);
    end
  end

  // USEFUL BIT OF THE PROVIDER
  // It follows the provider wherever the alternate disagreed, and a wrong slot wins.
  wire [SLOTS-1:0] differ = trn_cond_valid & (provider_taken ^ trn_alt_taken);
  wire [SLOTS-1:0] provider_wrong = provider_taken ^ trn_cond_taken;
  wire useful_down = |(differ & provider_wrong);
  wire useful_up = |(differ & ~provider_wrong);
  wire useful_next = !useful_down && (useful_up || trn_provider_useful);

  // ALLOCATION
  reg [LFSR_W-1:0] lfsr_reg;
  wire [SLOTS-1:0] mispredict = trn_cond_valid & (trn_cond_taken ^ trn_cond_pred);
  wire [TABLES-1:0] room = above & ~trn_table_useful;
  wire [TABLES-1:0] room_first = room & (~room + 1'b1);
  wire [TABLES-1:0] room_rest = room & ~room_first;
  wire [TABLES-1:0] room_second = room_rest & (~room_rest + 1'b1);
  wire [TABLES-1:0] alloc_hot = (lfsr_reg[0] && |room_second) ? room_second : room_first;
  wire alloc_need = |mispredict && |above;
  wire alloc_ok = alloc_need && |room;
  wire alloc_fail = alloc_need && !(|room);

  reg [TAG_W-1:0] alloc_tag;
  integer a;

  always @* begin
    alloc_tag = {TAG_W{1'b0}};
    for (a = 0; a < TABLES; a = a + 1)
    alloc_tag = alloc_tag | ({TAG_W{alloc_hot[a]}} & trn_tag[a*TAG_W+:TAG_W]);
  end

  // WRITE SET
  wire provider_change = (provider_next != trn_provider_ctr);
  wire useful_change = (useful_next != trn_provider_useful);
  wire [TABLES-1:0] alloc_we = {TABLES{alloc_ok}} & alloc_hot;
  wire [TABLES-1:0] entry_we = ({TABLES{provider_change}} & provider_hot) | alloc_we;
  wire [TABLES-1:0] useful_we = ({TABLES{useful_change}} & provider_hot) | alloc_we |
      ({TABLES{alloc_fail}} & above);
  wire [TABLES-1:0] useful_data = {TABLES{useful_next}} & provider_hot;
  wire base_we = base_provider && (base_next != base_now);
  wire need = rst_n && trn_valid && (|entry_we || |useful_we || base_we);

  // QUEUE
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;
  reg [COUNT_W-1:0] count_reg;

  reg q_bank[0:DEPTH-1];
  reg [TABLES*ROW_W-1:0] q_row[0:DEPTH-1];
  reg [BASE_ROW_W-1:0] q_base_row[0:DEPTH-1];
  reg [TABLES-1:0] q_entry_we[0:DEPTH-1];
  reg [TABLES-1:0] q_useful_we[0:DEPTH-1];
  reg [TABLES-1:0] q_useful_data[0:DEPTH-1];
  reg q_base_we[0:DEPTH-1];
  reg [BASE_W-1:0] q_base_data[0:DEPTH-1];
  reg [TABLES-1:0] q_provider_hot[0:DEPTH-1];
  reg [ENTRY_W-1:0] q_provider_entry[0:DEPTH-1];
  reg [ENTRY_W-1:0] q_alloc_entry[0:DEPTH-1];

  wire full = (count_reg == COUNT_FULL);
  wire push = need && !full;
  wire pop = head_pop && head_valid;

  assign drop_event = need && full;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (push) tail_reg <= (tail_reg == PTR_LAST) ? {PTR_W{1'b0}} : tail_reg + PTR_ONE;
      if (pop) head_reg <= (head_reg == PTR_LAST) ? {PTR_W{1'b0}} : head_reg + PTR_ONE;
      if (push && !pop) count_reg <= count_reg + COUNT_ONE;
      else if (pop && !push) count_reg <= count_reg - COUNT_ONE;
    end
  end

  // Queue payload is read only below the count, so it is not reset.
  always @(posedge clk) begin
    if (push) begin
      q_bank[tail_reg]           <= trn_bank;
      q_row[tail_reg]            <= trn_row;
      q_base_row[tail_reg]       <= trn_base_row;
      q_entry_we[tail_reg]       <= entry_we;
      q_useful_we[tail_reg]      <= useful_we;
      q_useful_data[tail_reg]    <= useful_data;
      q_base_we[tail_reg]        <= base_we;
      q_base_data[tail_reg]      <= base_next;
      q_provider_hot[tail_reg]   <= provider_hot;
      q_provider_entry[tail_reg] <= {provider_tag, provider_next};
      q_alloc_entry[tail_reg]    <= {alloc_tag, alloc_ctrs};
    end
  end

  // ALLOCATION CHOICE
  // The register steps once per committed block, so the choice does not depend on timing.
  always @(posedge clk) begin
    if (!rst_n) begin
      lfsr_reg <= LFSR_SEED;
    end else if (trn_valid) begin
      lfsr_reg <= (lfsr_reg >> 1) ^ (lfsr_reg[0] ? LFSR_TAPS : {LFSR_W{1'b0}});
    end
  end

  // HEAD
  assign head_valid       = (count_reg != {COUNT_W{1'b0}});
  assign head_bank        = q_bank[head_reg];
  assign head_row         = q_row[head_reg];
  assign head_base_row    = q_base_row[head_reg];
  assign head_entry_we    = q_entry_we[head_reg];
  assign head_useful_we   = q_useful_we[head_reg];
  assign head_useful_data = q_useful_data[head_reg];
  assign head_base_we     = q_base_we[head_reg];
  assign head_base_data   = q_base_data[head_reg];

  wire [TABLES-1:0] head_provider_hot = q_provider_hot[head_reg];
  wire [ENTRY_W-1:0] head_provider_entry = q_provider_entry[head_reg];
  wire [ENTRY_W-1:0] head_alloc_entry = q_alloc_entry[head_reg];

  integer h;

  always @* begin
    for (h = 0; h < TABLES; h = h + 1)
    head_entry_data[h*ENTRY_W+:ENTRY_W] = head_provider_hot[h] ? head_provider_entry :
        head_alloc_entry;
  end

endmodule
