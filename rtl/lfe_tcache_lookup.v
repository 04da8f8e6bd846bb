// Trace lookup: P0 compare of the eight ways, the two candidates held to P1, and their changes.
`include "lfe_defs.vh"
`include "lfe_tcache_desc.vh"

module lfe_tcache_lookup #(
    parameter RUN_CARRY = 1  // a full count starts a run of later misses
) (
    input wire clk,
    input wire rst_n,

    input wire [`LFE_CTX_W-1:0] ctx,
    input wire                  tc_disable,

    // lookup in cycle N, compare in P0, candidates in P1
    input  wire                     lk_valid,
    input  wire                     lk_prio,
    /* verilator lint_off UNUSEDSIGNAL */
    // bit 0 of a block start is always zero
    input  wire [    `LFE_VA_W-1:0] lk_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     adv,
    output wire [`LFE_TC_SET_W-1:0] lk_set,
    output wire [`LFE_TC_SET_W-1:0] p0_set,

    // array and state of the P0 set
    input wire [                         `LFE_TCD_ROW_W-1:0] tag_rdata,
    input wire [                           `LFE_TC_WAYS-1:0] p0_valid,
    input wire [                           `LFE_TC_WAYS-1:0] p0_skip,
    input wire [                           `LFE_TC_WAYS-1:0] p0_blind,
    input wire [`LFE_TC_WAYS*`LFE_TC_SRCS*`LFE_TC_SRC_W-1:0] p0_src,

    // changes of this cycle
    input wire                      clear_now,
    input wire                      kill_valid,
    input wire [ `LFE_IC_SET_W-1:0] kill_set,
    input wire [ `LFE_IC_WAY_W-1:0] kill_way,
    input wire                      tag_write,
    input wire [`LFE_TC_LINE_W-1:0] tag_line,

    // P1
    output wire [   `LFE_TCC_W-1:0] p1_cand_0,
    output wire [   `LFE_TCC_W-1:0] p1_cand_1,
    output wire [              3:0] p1_better,
    output wire [`LFE_TC_SET_W-1:0] p1_set,
    output wire                     p1_first,
    output wire [              1:0] p1_stale,

    // matching ways whose disagreement count started a miss run in this compare
    output wire                     p0_fresh,
    output wire [ `LFE_TC_WAYS-1:0] p0_dropped
);

  // WIDTHS
  localparam integer WAYS = `LFE_TC_WAYS;
  localparam integer WAY_W = `LFE_TC_WAY_W;
  localparam integer SET_W = `LFE_TC_SET_W;
  localparam integer TAG_W = `LFE_TC_TAG_W;
  localparam integer CTX_W = `LFE_CTX_W;
  localparam integer DESC_W = `LFE_TCD_W;
  localparam integer PAY_W = DESC_W - `LFE_TCD_PATH_LSB;  // descriptor from the path up
  localparam integer SRCS_W = `LFE_TC_SRCS * `LFE_TC_SRC_W;
  localparam integer IC_SET_W = `LFE_IC_SET_W;
  localparam integer IC_WAY_W = `LFE_IC_WAY_W;
  localparam integer TAG_LSB = 1 + SET_W;  // VA[63:7]

  // LOOKUP ADDRESS
  assign lk_set = lk_pc[SET_W:1] ^ lk_pc[2*SET_W:SET_W+1];

  reg             p0_fresh_reg;  // tag data of this lookup is on the array output
  reg             p0_prio_reg;  // first lookup after a repair, which never leaves a line out
  reg [SET_W-1:0] p0_set_reg;
  reg [TAG_W-1:0] p0_tag_reg;
  reg [CTX_W-1:0] p0_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p0_fresh_reg <= 1'b0;
      p0_prio_reg  <= 1'b0;
      p0_set_reg   <= {SET_W{1'b0}};
    end else begin
      p0_fresh_reg <= lk_valid;
      if (lk_valid) begin
        p0_prio_reg <= lk_prio;
        p0_set_reg  <= lk_set;
      end
    end
  end

  always @(posedge clk) begin
    if (lk_valid) begin
      p0_tag_reg <= lk_pc[`LFE_VA_W-1:TAG_LSB];
      p0_ctx_reg <= ctx;
    end
  end

  assign p0_set = p0_set_reg;

  // MISS RUN
  // A matching line whose disagreement count is full makes its block and the next
  // MISS_RUN - 1 blocks miss, whatever their start. A loop whose body is one or two blocks
  // then goes through the I-cache for long enough that the fill unit builds the predicted
  // path across the back edge, and the line that starts after it. Only blocks that advance
  // to P1 are counted, because a lookup replaced in P0 delivers nothing to the fill unit. A
  // lookup with lk_prio never misses for this and ends the run. Without RUN_CARRY only the
  // matching start misses, and the run is left to the other lookup.
  localparam integer RUN_W = 2;
  localparam [RUN_W-1:0] MISS_RUN = 2'd3;
  localparam [RUN_W-1:0] RUN_ONE = 2'd1;

  reg [RUN_W-1:0] run_left_reg;  // blocks that still miss, the one in P0 included
  reg p0_run_reg;  // the block in P0 misses for the run
  wire run_start;
  wire run_miss = p0_fresh_reg && !p0_prio_reg && (run_start || (run_left_reg != {RUN_W{1'b0}}));
  wire run_adv = adv && (p0_fresh_reg ? run_miss : p0_run_reg);
  wire [RUN_W-1:0] run_base = (p0_fresh_reg && !p0_prio_reg && run_start) ? MISS_RUN :
      run_left_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_left_reg <= {RUN_W{1'b0}};
      p0_run_reg   <= 1'b0;
    end else begin
      if ((RUN_CARRY == 0) || (p0_fresh_reg && p0_prio_reg)) run_left_reg <= {RUN_W{1'b0}};
      else if (run_adv && (run_base != {RUN_W{1'b0}})) run_left_reg <= run_base - RUN_ONE;
      else run_left_reg <= run_base;
      if (p0_fresh_reg) p0_run_reg <= run_miss;
    end
  end

  // P0 COMPARE
  // At most two ways hold a start under one context. The lowest and the highest matching way
  // become the two candidates.
  reg     [  WAYS-1:0] match;
  reg     [  WAYS-1:0] pick;
  reg     [  WAYS-1:0] match_low;
  reg     [  WAYS-1:0] match_high;
  reg     [ PAY_W-1:0] fresh_pay_0;
  reg     [ PAY_W-1:0] fresh_pay_1;
  reg     [ WAY_W-1:0] fresh_way_0;
  reg     [ WAY_W-1:0] fresh_way_1;
  reg     [SRCS_W-1:0] fresh_src_0;
  reg     [SRCS_W-1:0] fresh_src_1;
  reg                  seen_low;
  reg                  seen_high;
  integer              way_index;

  always @* begin
    for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
      match[way_index] = p0_valid[way_index] && !p0_blind[way_index] && !tc_disable &&
          (tag_rdata[way_index*DESC_W+`LFE_TCD_TAG_LSB+:TAG_W] == p0_tag_reg) &&
          (tag_rdata[way_index*DESC_W+`LFE_TCD_CTX_LSB+:CTX_W] == p0_ctx_reg);
    end
  end

  assign run_start = |(match & p0_skip);

  always @* begin
    pick = match & {WAYS{!run_miss}};

    seen_low  = 1'b0;
    seen_high = 1'b0;
    for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
      match_low[way_index] = pick[way_index] && !seen_low;
      seen_low = seen_low || pick[way_index];
      match_high[WAYS-1-way_index] = pick[WAYS-1-way_index] && !seen_high;
      seen_high = seen_high || pick[WAYS-1-way_index];
    end

    fresh_pay_0 = {PAY_W{1'b0}};
    fresh_pay_1 = {PAY_W{1'b0}};
    fresh_way_0 = {WAY_W{1'b0}};
    fresh_way_1 = {WAY_W{1'b0}};
    fresh_src_0 = {SRCS_W{1'b0}};
    fresh_src_1 = {SRCS_W{1'b0}};
    for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
      fresh_pay_0 = fresh_pay_0 |
          ({PAY_W{match_low[way_index]}} & tag_rdata[way_index*DESC_W+`LFE_TCD_PATH_LSB+:PAY_W]);
      fresh_pay_1 = fresh_pay_1 |
          ({PAY_W{match_high[way_index]}} & tag_rdata[way_index*DESC_W+`LFE_TCD_PATH_LSB+:PAY_W]);
      fresh_way_0 = fresh_way_0 | ({WAY_W{match_low[way_index]}} & way_index[WAY_W-1:0]);
      fresh_way_1 = fresh_way_1 | ({WAY_W{match_high[way_index]}} & way_index[WAY_W-1:0]);
      fresh_src_0 = fresh_src_0 |
          ({SRCS_W{match_low[way_index]}} & p0_src[way_index*SRCS_W+:SRCS_W]);
      fresh_src_1 = fresh_src_1 |
          ({SRCS_W{match_high[way_index]}} & p0_src[way_index*SRCS_W+:SRCS_W]);
    end
  end

  wire fresh_valid_0 = |pick;
  wire fresh_valid_1 = |(pick & ~match_low);

  assign p0_fresh   = p0_fresh_reg;
  assign p0_dropped = match & p0_skip & {WAYS{!p0_prio_reg}};

  // CHANGES
  // A candidate is changed when its line is cleared, killed or has its tag rewritten in this
  // cycle. The kill is compared with the candidate's own copy of its sources.
  function cand_changed;
    input [SET_W-1:0] set;
    input [WAY_W-1:0] way;
    input [SRCS_W-1:0] srcs;
    input clear;
    input kill;
    input [IC_SET_W-1:0] kill_set_in;
    input [IC_WAY_W-1:0] kill_way_in;
    input write;
    input [`LFE_TC_LINE_W-1:0] write_line;
    integer src_index;
    begin
      cand_changed = clear || (write && (write_line == {set, way}));
      for (src_index = 0; src_index < `LFE_TC_SRCS; src_index = src_index + 1) begin
        if (kill && srcs[src_index*`LFE_TC_SRC_W] &&
            (srcs[src_index*`LFE_TC_SRC_W+1+:IC_SET_W] == kill_set_in) &&
            (srcs[src_index*`LFE_TC_SRC_W+1+IC_SET_W+:IC_WAY_W] == kill_way_in)) begin
          cand_changed = 1'b1;
        end
      end
    end
  endfunction

  // P0 HOLD
  // The candidates are kept from the compare cycle on, because a tag write may use the port
  // while the block waits in P0 and the array output is then lost.
  reg hold_valid_0_reg;
  reg hold_valid_1_reg;
  reg hold_changed_0_reg;
  reg hold_changed_1_reg;
  reg [PAY_W-1:0] hold_pay_0_reg;
  reg [PAY_W-1:0] hold_pay_1_reg;
  reg [WAY_W-1:0] hold_way_0_reg;
  reg [WAY_W-1:0] hold_way_1_reg;
  reg [SRCS_W-1:0] hold_src_0_reg;
  reg [SRCS_W-1:0] hold_src_1_reg;

  wire fresh_changed_0 = cand_changed(
      p0_set_reg,
      fresh_way_0,
      fresh_src_0,
      clear_now,
      kill_valid,
      kill_set,
      kill_way,
      tag_write,
      tag_line
  );
  wire fresh_changed_1 = cand_changed(
      p0_set_reg,
      fresh_way_1,
      fresh_src_1,
      clear_now,
      kill_valid,
      kill_set,
      kill_way,
      tag_write,
      tag_line
  );
  wire hold_changed_0 = cand_changed(
      p0_set_reg,
      hold_way_0_reg,
      hold_src_0_reg,
      clear_now,
      kill_valid,
      kill_set,
      kill_way,
      tag_write,
      tag_line
  );
  wire hold_changed_1 = cand_changed(
      p0_set_reg,
      hold_way_1_reg,
      hold_src_1_reg,
      clear_now,
      kill_valid,
      kill_set,
      kill_way,
      tag_write,
      tag_line
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_0_reg   <= 1'b0;
      hold_valid_1_reg   <= 1'b0;
      hold_changed_0_reg <= 1'b0;
      hold_changed_1_reg <= 1'b0;
    end else if (p0_fresh_reg) begin
      hold_valid_0_reg   <= fresh_valid_0;
      hold_valid_1_reg   <= fresh_valid_1;
      hold_changed_0_reg <= fresh_changed_0;
      hold_changed_1_reg <= fresh_changed_1;
    end else begin
      hold_changed_0_reg <= hold_changed_0_reg || hold_changed_0;
      hold_changed_1_reg <= hold_changed_1_reg || hold_changed_1;
    end
  end

  // Candidate payload is read only through its valid bit, so it is not reset.
  always @(posedge clk) begin
    if (p0_fresh_reg) begin
      hold_pay_0_reg <= fresh_pay_0;
      hold_pay_1_reg <= fresh_pay_1;
      hold_way_0_reg <= fresh_way_0;
      hold_way_1_reg <= fresh_way_1;
      hold_src_0_reg <= fresh_src_0;
      hold_src_1_reg <= fresh_src_1;
    end
  end

  // P0 RESULT
  wire              p0_valid_0 = p0_fresh_reg ? fresh_valid_0 && !fresh_changed_0 :
      hold_valid_0_reg && !hold_changed_0_reg && !hold_changed_0;
  wire              p0_valid_1 = p0_fresh_reg ? fresh_valid_1 && !fresh_changed_1 :
      hold_valid_1_reg && !hold_changed_1_reg && !hold_changed_1;
  wire [PAY_W-1:0] p0_pay_0 = p0_fresh_reg ? fresh_pay_0 : hold_pay_0_reg;
  wire [PAY_W-1:0] p0_pay_1 = p0_fresh_reg ? fresh_pay_1 : hold_pay_1_reg;
  wire [WAY_W-1:0] p0_way_0 = p0_fresh_reg ? fresh_way_0 : hold_way_0_reg;
  wire [WAY_W-1:0] p0_way_1 = p0_fresh_reg ? fresh_way_1 : hold_way_1_reg;
  wire [SRCS_W-1:0] p0_src_0 = p0_fresh_reg ? fresh_src_0 : hold_src_0_reg;
  wire [SRCS_W-1:0] p0_src_1 = p0_fresh_reg ? fresh_src_1 : hold_src_1_reg;

  // RANKING
  // Whether candidate 1 beats candidate 0 on agreement, then on delivered length, is worked out
  // here for each value of the first two predictions, so that P1 only selects.
  localparam integer PATH_AT = 0;
  localparam integer LEN_AT = `LFE_TCD_LEN_LSB - `LFE_TCD_PATH_LSB;
  localparam integer LEN0_AT = `LFE_TCD_LEN0_LSB - `LFE_TCD_PATH_LSB;
  localparam integer LEN1_AT = `LFE_TCD_LEN1_LSB - `LFE_TCD_PATH_LSB;
  localparam integer LEN_W = `LFE_TC_LEN_W;

  function [2+LEN_W-1:0] rank;  // {agreement, delivered length}
    input [`LFE_TC_PATH_W-1:0] path;
    input [LEN_W-1:0] len;
    input [LEN_W-1:0] len_0;
    input [LEN_W-1:0] len_1;
    input [1:0] guess;
    reg div_0;
    reg div_1;
    begin
      div_0 = (path[3:2] != 2'd0) && (path[0] != guess[0]);
      div_1 = !div_0 && path[3] && (path[1] != guess[1]);
      if (div_0) rank = {2'd0, len_0};
      else if (div_1) rank = {2'd1, len_1};
      else rank = {path[3:2], len};
    end
  endfunction

  reg [3:0] p0_better;
  integer guess_index;

  always @* begin
    for (guess_index = 0; guess_index < 4; guess_index = guess_index + 1) begin
      p0_better[guess_index] = rank(
        p0_pay_1[PATH_AT+:4],
        p0_pay_1[LEN_AT+:LEN_W],
        p0_pay_1[LEN0_AT+:LEN_W],
        p0_pay_1[LEN1_AT+:LEN_W],
        guess_index[1:0]
      ) > rank(
        p0_pay_0[PATH_AT+:4],
        p0_pay_0[LEN_AT+:LEN_W],
        p0_pay_0[LEN0_AT+:LEN_W],
        p0_pay_0[LEN1_AT+:LEN_W],
        guess_index[1:0]
      );
    end
  end

  // P1 CANDIDATES
  reg [3:0] p1_better_reg;
  reg p1_first_reg;
  reg p1_valid_0_reg;
  reg p1_valid_1_reg;
  reg p1_changed_0_reg;
  reg p1_changed_1_reg;
  reg [SET_W-1:0] p1_set_reg;
  reg [PAY_W-1:0] p1_pay_0_reg;
  reg [PAY_W-1:0] p1_pay_1_reg;
  reg [WAY_W-1:0] p1_way_0_reg;
  reg [WAY_W-1:0] p1_way_1_reg;
  reg [SRCS_W-1:0] p1_src_0_reg;
  reg [SRCS_W-1:0] p1_src_1_reg;

  wire p1_changed_0 = cand_changed(
      p1_set_reg,
      p1_way_0_reg,
      p1_src_0_reg,
      clear_now,
      kill_valid,
      kill_set,
      kill_way,
      tag_write,
      tag_line
  );
  wire p1_changed_1 = cand_changed(
      p1_set_reg,
      p1_way_1_reg,
      p1_src_1_reg,
      clear_now,
      kill_valid,
      kill_set,
      kill_way,
      tag_write,
      tag_line
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_first_reg     <= 1'b0;
      p1_valid_0_reg   <= 1'b0;
      p1_valid_1_reg   <= 1'b0;
      p1_changed_0_reg <= 1'b0;
      p1_changed_1_reg <= 1'b0;
      p1_set_reg       <= {SET_W{1'b0}};
    end else begin
      p1_first_reg <= adv;
      if (adv) begin
        p1_valid_0_reg   <= p0_valid_0;
        p1_valid_1_reg   <= p0_valid_1;
        p1_changed_0_reg <= 1'b0;
        p1_changed_1_reg <= 1'b0;
        p1_set_reg       <= p0_set_reg;
      end else begin
        p1_changed_0_reg <= p1_changed_0_reg || (p1_valid_0_reg && p1_changed_0);
        p1_changed_1_reg <= p1_changed_1_reg || (p1_valid_1_reg && p1_changed_1);
      end
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      p1_better_reg <= p0_better;
      p1_pay_0_reg  <= p0_pay_0;
      p1_pay_1_reg  <= p0_pay_1;
      p1_way_0_reg  <= p0_way_0;
      p1_way_1_reg  <= p0_way_1;
      p1_src_0_reg  <= p0_src_0;
      p1_src_1_reg  <= p0_src_1;
    end
  end

  assign p1_cand_0 = {p1_pay_0_reg, p1_way_0_reg, p1_valid_0_reg};
  assign p1_cand_1 = {p1_pay_1_reg, p1_way_1_reg, p1_valid_1_reg};
  assign p1_better = p1_better_reg;
  assign p1_set    = p1_set_reg;
  assign p1_first  = p1_first_reg;

  // A candidate changed while its block waits in P1 keeps its line in the change vector until
  // the next block enters P1, so the FTQ also marks the entry written for this block.
  assign p1_stale  = {p1_changed_1_reg, p1_changed_0_reg};

endmodule
