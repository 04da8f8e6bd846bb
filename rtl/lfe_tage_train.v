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

    // younger committed block of the same cycle, only with the older one
    input  wire                              trn2_valid,
    input  wire [       `LFE_TAGE_SLOTS-1:0] trn2_cond_valid,
    input  wire [       `LFE_TAGE_SLOTS-1:0] trn2_cond_taken,
    input  wire [       `LFE_TAGE_SLOTS-1:0] trn2_cond_pred,
    input  wire                              trn2_bank,
    input  wire [`LFE_TAGE_TABLES*ROW_W-1:0] trn2_row,
    input  wire [            BASE_ROW_W-1:0] trn2_base_row,
    input  wire [`LFE_TAGE_TABLES*TAG_W-1:0] trn2_tag,
    input  wire [                PROV_W-1:0] trn2_provider,
    input  wire [ `LFE_TAGE_SLOTS*CTR_W-1:0] trn2_provider_ctr,
    input  wire                              trn2_provider_useful,
    input  wire [       `LFE_TAGE_SLOTS-1:0] trn2_alt_taken,
    input  wire [      `LFE_TAGE_TABLES-1:0] trn2_table_useful,
    output wire                              drop2_event,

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

  // REQUESTS
  // Request 0 is the older committed block, request 1 the younger one of the same cycle.
  localparam integer REQS = 2;

  wire [REQS-1:0] in_valid = {trn2_valid, trn_valid};
  wire [REQS*SLOTS-1:0] in_cond_valid = {trn2_cond_valid, trn_cond_valid};
  wire [REQS*SLOTS-1:0] in_cond_taken = {trn2_cond_taken, trn_cond_taken};
  wire [REQS*SLOTS-1:0] in_cond_pred = {trn2_cond_pred, trn_cond_pred};
  wire [REQS-1:0] in_bank = {trn2_bank, trn_bank};
  wire [REQS*TABLES*ROW_W-1:0] in_row = {trn2_row, trn_row};
  wire [REQS*BASE_ROW_W-1:0] in_base_row = {trn2_base_row, trn_base_row};
  wire [REQS*TABLES*TAG_W-1:0] in_tag = {trn2_tag, trn_tag};
  wire [REQS*PROV_W-1:0] in_provider = {trn2_provider, trn_provider};
  wire [REQS*CTRS_W-1:0] in_provider_ctr = {trn2_provider_ctr, trn_provider_ctr};
  wire [REQS-1:0] in_provider_useful = {trn2_provider_useful, trn_provider_useful};
  wire [REQS*SLOTS-1:0] in_alt_taken = {trn2_alt_taken, trn_alt_taken};
  wire [REQS*TABLES-1:0] in_table_useful = {trn2_table_useful, trn_table_useful};

  // ALLOCATION CHOICE
  // The register steps once per committed block, so the choice does not depend on timing. The
  // younger block of a pair of commits takes the value after one step.
  reg [LFSR_W-1:0] lfsr_reg;
  wire [LFSR_W-1:0] lfsr_one = (lfsr_reg >> 1) ^ (lfsr_reg[0] ? LFSR_TAPS : {LFSR_W{1'b0}});
  wire [LFSR_W-1:0] lfsr_two = (lfsr_one >> 1) ^ (lfsr_one[0] ? LFSR_TAPS : {LFSR_W{1'b0}});
  wire [REQS-1:0] in_coin = {trn_valid ? lfsr_one[0] : lfsr_reg[0], lfsr_reg[0]};

  // QUEUE STATE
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

  wire push;
  wire [31:0] head_index = {{(32 - PTR_W) {1'b0}}, head_reg};

  // The older request's write set, which the younger one of the same cycle starts from.
  wire [TABLES-1:0] older_entry_we;
  wire [TABLES-1:0] older_provider_hot;
  wire [ENTRY_W-1:0] older_provider_entry;
  wire [ENTRY_W-1:0] older_alloc_entry;
  wire older_base_we;
  wire [BASE_W-1:0] older_base_next;

  // UPDATE OF EACH REQUEST
  wire [REQS-1:0] up_need;
  wire [REQS*TABLES-1:0] up_entry_we;
  wire [REQS*TABLES-1:0] up_useful_we;
  wire [REQS*TABLES-1:0] up_useful_data;
  wire [REQS-1:0] up_base_we;
  wire [REQS*BASE_W-1:0] up_base_next;
  wire [REQS*TABLES-1:0] up_provider_hot;
  wire [REQS*ENTRY_W-1:0] up_provider_entry;
  wire [REQS*ENTRY_W-1:0] up_alloc_entry;

  wire [REQS*CTRS_W-1:0] step_start;
  wire [REQS*BASE_W-1:0] step_base_start;
  wire [REQS*CTRS_W-1:0] step_next;
  wire [REQS*BASE_W-1:0] step_base_next;

  genvar q;
  generate
    for (q = 0; q < REQS; q = q + 1) begin : g_update
      wire                        valid = in_valid[q];
      wire                        bank = in_bank[q];
      wire [    TABLES*ROW_W-1:0] rows = in_row[q*TABLES*ROW_W+:TABLES*ROW_W];
      wire [      BASE_ROW_W-1:0] base_row = in_base_row[q*BASE_ROW_W+:BASE_ROW_W];
      wire [           SLOTS-1:0] cond_valid = in_cond_valid[q*SLOTS+:SLOTS];
      wire [           SLOTS-1:0] cond_taken = in_cond_taken[q*SLOTS+:SLOTS];
      wire [           SLOTS-1:0] cond_pred = in_cond_pred[q*SLOTS+:SLOTS];
      wire [    TABLES*TAG_W-1:0] tags = in_tag[q*TABLES*TAG_W+:TABLES*TAG_W];
      wire [          PROV_W-1:0] provider = in_provider[q*PROV_W+:PROV_W];
      wire [          CTRS_W-1:0] provider_ctr = in_provider_ctr[q*CTRS_W+:CTRS_W];
      wire                        provider_useful = in_provider_useful[q];
      wire [           SLOTS-1:0] alt_taken = in_alt_taken[q*SLOTS+:SLOTS];
      wire [          TABLES-1:0] table_useful = in_table_useful[q*TABLES+:TABLES];

      // PROVIDER
      wire                        base_provider = (provider == PROV_BASE);
      reg     [     SLOTS-1:0] provider_taken;
      reg     [    CTRS_W-1:0] alloc_ctrs;
      reg     [    TABLES-1:0] provider_hot;
      reg     [    TABLES-1:0] above;
      reg     [     TAG_W-1:0] provider_tag;
      reg     [     CTR_W-1:0] ctr;
      integer                  k;
      integer                  t;

      always @* begin
        for (k = 0; k < SLOTS; k = k + 1) begin
          ctr = provider_ctr[k*CTR_W+:CTR_W];
          provider_taken[k] = base_provider ? ctr[BASE_CTR_W-1] : ctr[CTR_W-1];

          // a slot without a branch starts from the provider's direction
          alloc_ctrs[k*CTR_W+:CTR_W] = (cond_valid[k] ? cond_taken[k] : provider_taken[k]) ?
              CTR_WEAK_TAKEN : CTR_WEAK_NOT_TAKEN;
        end

        provider_tag = {TAG_W{1'b0}};
        for (t = 0; t < TABLES; t = t + 1) begin
          provider_hot[t] = (provider == t[PROV_W-1:0] + 1'b1);
          above[t] = (provider <= t[PROV_W-1:0]);
          provider_tag = provider_tag | ({TAG_W{provider_hot[t]}} & tags[t*TAG_W+:TAG_W]);
        end
      end

      // COUNTERS TO STEP
      reg [BASE_W-1:0] base_now;
      integer m;

      always @* begin
        for (m = 0; m < SLOTS; m = m + 1)
        base_now[m*BASE_CTR_W+:BASE_CTR_W] = provider_ctr[m*CTR_W+:BASE_CTR_W];
      end

      // NEWEST COUNTERS
      // A write still in the queue is newer than the metadata, so the step starts from the
      // newest queued write of the provider's entry, and the older block of the same cycle is
      // newer than anything queued. When that write put another tag in the provider's row, the
      // entry was replaced and the provider is left alone.
      reg [CTRS_W-1:0] start_ctr;
      reg [BASE_W-1:0] base_start;
      reg provider_gone;
      reg [TABLES-1:0] row_same;
      reg [TABLES-1:0] older_row_same;
      reg [ENTRY_W-1:0] newer_entry;
      integer age;
      integer slot;
      integer r;

      always @* begin
        start_ctr = provider_ctr;
        base_start = base_now;
        provider_gone = 1'b0;
        newer_entry = {ENTRY_W{1'b0}};

        for (age = 0; age < DEPTH; age = age + 1) begin
          slot = head_index + age;
          if (slot >= DEPTH) slot = slot - DEPTH;
          for (r = 0; r < TABLES; r = r + 1)
          row_same[r] = (q_row[slot][r*ROW_W+:ROW_W] == rows[r*ROW_W+:ROW_W]);
          if ((age < count_reg) && (q_bank[slot] == bank)) begin
            if (|(provider_hot & q_entry_we[slot] & row_same)) begin
              newer_entry = |(provider_hot & q_provider_hot[slot]) ? q_provider_entry[slot] :
                  q_alloc_entry[slot];
              start_ctr = newer_entry[0+:CTRS_W];
              provider_gone = (newer_entry[CTRS_W+:TAG_W] != provider_tag);
            end
            if (base_provider && q_base_we[slot] && (q_base_row[slot] == base_row)) begin
              base_start = q_base_data[slot];
            end
          end
        end

        for (r = 0; r < TABLES; r = r + 1)
        older_row_same[r] = (in_row[r*ROW_W+:ROW_W] == rows[r*ROW_W+:ROW_W]);
        if ((q != 0) && push && (in_bank[0] == bank)) begin
          if (|(provider_hot & older_entry_we & older_row_same)) begin
            newer_entry = |(provider_hot & older_provider_hot) ? older_provider_entry :
                older_alloc_entry;
            start_ctr = newer_entry[0+:CTRS_W];
            provider_gone = (newer_entry[CTRS_W+:TAG_W] != provider_tag);
          end
          if (base_provider && older_base_we && (in_base_row[0+:BASE_ROW_W] == base_row)) begin
            base_start = older_base_next;
          end
        end
      end

      wire [CTRS_W-1:0] provider_next = step_next[q*CTRS_W+:CTRS_W];
      wire [BASE_W-1:0] base_next = step_base_next[q*BASE_W+:BASE_W];

      assign step_start[q*CTRS_W+:CTRS_W] = start_ctr;
      assign step_base_start[q*BASE_W+:BASE_W] = base_start;

      // USEFUL BIT OF THE PROVIDER
      // It follows the provider wherever the alternate disagreed, and a wrong slot wins.
      wire [SLOTS-1:0] differ = cond_valid & (provider_taken ^ alt_taken);
      wire [SLOTS-1:0] provider_wrong = provider_taken ^ cond_taken;
      wire useful_down = |(differ & provider_wrong);
      wire useful_up = |(differ & ~provider_wrong);
      wire useful_next = !useful_down && (useful_up || provider_useful);

      // ALLOCATION
      wire [SLOTS-1:0] mispredict = cond_valid & (cond_taken ^ cond_pred);
      wire [TABLES-1:0] room = above & ~table_useful;
      wire [TABLES-1:0] room_first = room & (~room + 1'b1);
      wire [TABLES-1:0] room_rest = room & ~room_first;
      wire [TABLES-1:0] room_second = room_rest & (~room_rest + 1'b1);
      wire [TABLES-1:0] alloc_hot = (in_coin[q] && |room_second) ? room_second : room_first;
      wire alloc_need = |mispredict && |above;
      wire alloc_ok = alloc_need && |room;
      wire alloc_fail = alloc_need && !(|room);

      reg [TAG_W-1:0] alloc_tag;
      integer a;

      always @* begin
        alloc_tag = {TAG_W{1'b0}};
        for (a = 0; a < TABLES; a = a + 1)
        alloc_tag = alloc_tag | ({TAG_W{alloc_hot[a]}} & tags[a*TAG_W+:TAG_W]);
      end

      // WRITE SET
      wire provider_change = !provider_gone && (provider_next != start_ctr);
      wire useful_change = !provider_gone && (useful_next != provider_useful);
      wire [TABLES-1:0] alloc_we = {TABLES{alloc_ok}} & alloc_hot;
      wire [TABLES-1:0] entry_we = ({TABLES{provider_change}} & provider_hot) | alloc_we;
      wire [TABLES-1:0] useful_we = ({TABLES{useful_change}} & provider_hot) | alloc_we |
          ({TABLES{alloc_fail}} & above);
      wire base_we = base_provider && (base_next != base_start);

      assign up_need[q] = rst_n && valid && (|entry_we || |useful_we || base_we);
      assign up_entry_we[q*TABLES+:TABLES] = entry_we;
      assign up_useful_we[q*TABLES+:TABLES] = useful_we;
      assign up_useful_data[q*TABLES+:TABLES] = {TABLES{useful_next}} & provider_hot;
      assign up_base_we[q] = base_we;
      assign up_base_next[q*BASE_W+:BASE_W] = base_next;
      assign up_provider_hot[q*TABLES+:TABLES] = provider_hot;
      assign up_provider_entry[q*ENTRY_W+:ENTRY_W] = {provider_tag, provider_next};
      assign up_alloc_entry[q*ENTRY_W+:ENTRY_W] = {alloc_tag, alloc_ctrs};
    end
  endgenerate

  // COUNTER STEPS
  // Each request steps its counters toward the resolved directions, the older one first.
  reg [CTRS_W-1:0] provider_next;
  reg [BASE_W-1:0] base_next;
  reg [CTRS_W-1:0] provider2_next;
  reg [BASE_W-1:0] base2_next;
  reg [CTR_W-1:0] ctr;
  reg [BASE_CTR_W-1:0] base_ctr;
  reg [CTR_W-1:0] ctr2;
  reg [BASE_CTR_W-1:0] base2_ctr;
  integer k;

  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      ctr = step_start[k*CTR_W+:CTR_W];
      base_ctr = step_base_start[k*BASE_CTR_W+:BASE_CTR_W];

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
    end
  end

  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      ctr2 = step_start[CTRS_W+k*CTR_W+:CTR_W];
      base2_ctr = step_base_start[BASE_W+k*BASE_CTR_W+:BASE_CTR_W];

      if (!trn2_cond_valid[k]) begin
        provider2_next[k*CTR_W+:CTR_W] = ctr2;
      end else if (trn2_cond_taken[k]) begin
        provider2_next[k*CTR_W+:CTR_W] = (ctr2 == CTR_MAX) ? CTR_MAX : ctr2 + CTR_ONE;
      end else begin
        provider2_next[k*CTR_W+:CTR_W] = (ctr2 == CTR_MIN) ? CTR_MIN : ctr2 - CTR_ONE;
      end

      if (!trn2_cond_valid[k]) begin
        base2_next[k*BASE_CTR_W+:BASE_CTR_W] = base2_ctr;
      end else if (trn2_cond_taken[k]) begin
        base2_next[k*BASE_CTR_W+:BASE_CTR_W] = (base2_ctr == BASE_MAX) ? BASE_MAX :
            base2_ctr + BASE_ONE;
      end else begin
        base2_next[k*BASE_CTR_W+:BASE_CTR_W] = (base2_ctr == BASE_MIN) ? BASE_MIN :
            base2_ctr - BASE_ONE;
      end
    end
  end

  assign step_next = {provider2_next, provider_next};
  assign step_base_next = {base2_next, base_next};

  assign older_entry_we = up_entry_we[0+:TABLES];
  assign older_provider_hot = up_provider_hot[0+:TABLES];
  assign older_provider_entry = up_provider_entry[0+:ENTRY_W];
  assign older_alloc_entry = up_alloc_entry[0+:ENTRY_W];
  assign older_base_we = up_base_we[0];
  assign older_base_next = up_base_next[0+:BASE_W];

  // QUEUE
  // The younger request takes the slot after the older one's when both are queued.
  wire full = (count_reg == COUNT_FULL);
  wire full_after_one = (count_reg >= COUNT_FULL - COUNT_ONE);
  assign push = up_need[0] && !full;
  wire push2 = up_need[1] && (push ? !full_after_one : !full);
  wire pop = head_pop && head_valid;
  wire [PTR_W-1:0] tail_next = (tail_reg == PTR_LAST) ? {PTR_W{1'b0}} : tail_reg + PTR_ONE;
  wire [PTR_W-1:0] tail2 = push ? tail_next : tail_reg;
  wire [PTR_W-1:0] tail2_next = (tail2 == PTR_LAST) ? {PTR_W{1'b0}} : tail2 + PTR_ONE;
  wire [COUNT_W-1:0] push_count = {{(COUNT_W - 1) {1'b0}}, push} +
      {{(COUNT_W - 1) {1'b0}}, push2};

  assign drop_event = up_need[0] && full;
  assign drop2_event = up_need[1] && !push2;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (push2) tail_reg <= tail2_next;
      else if (push) tail_reg <= tail_next;
      if (pop) head_reg <= (head_reg == PTR_LAST) ? {PTR_W{1'b0}} : head_reg + PTR_ONE;
      count_reg <= count_reg + push_count - {{(COUNT_W - 1) {1'b0}}, pop};
    end
  end

  // Queue payload is read only below the count, so it is not reset.
  always @(posedge clk) begin
    if (push) begin
      q_bank[tail_reg]           <= in_bank[0];
      q_row[tail_reg]            <= in_row[0+:TABLES*ROW_W];
      q_base_row[tail_reg]       <= in_base_row[0+:BASE_ROW_W];
      q_entry_we[tail_reg]       <= up_entry_we[0+:TABLES];
      q_useful_we[tail_reg]      <= up_useful_we[0+:TABLES];
      q_useful_data[tail_reg]    <= up_useful_data[0+:TABLES];
      q_base_we[tail_reg]        <= up_base_we[0];
      q_base_data[tail_reg]      <= up_base_next[0+:BASE_W];
      q_provider_hot[tail_reg]   <= up_provider_hot[0+:TABLES];
      q_provider_entry[tail_reg] <= up_provider_entry[0+:ENTRY_W];
      q_alloc_entry[tail_reg]    <= up_alloc_entry[0+:ENTRY_W];
    end
    if (push2) begin
      q_bank[tail2]           <= in_bank[1];
      q_row[tail2]            <= in_row[TABLES*ROW_W+:TABLES*ROW_W];
      q_base_row[tail2]       <= in_base_row[BASE_ROW_W+:BASE_ROW_W];
      q_entry_we[tail2]       <= up_entry_we[TABLES+:TABLES];
      q_useful_we[tail2]      <= up_useful_we[TABLES+:TABLES];
      q_useful_data[tail2]    <= up_useful_data[TABLES+:TABLES];
      q_base_we[tail2]        <= up_base_we[1];
      q_base_data[tail2]      <= up_base_next[BASE_W+:BASE_W];
      q_provider_hot[tail2]   <= up_provider_hot[TABLES+:TABLES];
      q_provider_entry[tail2] <= up_provider_entry[ENTRY_W+:ENTRY_W];
      q_alloc_entry[tail2]    <= up_alloc_entry[ENTRY_W+:ENTRY_W];
    end
  end

  // ALLOCATION STEP
  always @(posedge clk) begin
    if (!rst_n) begin
      lfsr_reg <= LFSR_SEED;
    end else if (trn_valid) begin
      lfsr_reg <= trn2_valid ? lfsr_two : lfsr_one;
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
