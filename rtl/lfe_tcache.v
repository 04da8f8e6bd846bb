// Trace cache: 512 lines of eight micro-ops, looked up by the BPU and read by fetch.
`include "lfe_defs.vh"
`include "lfe_tcache_desc.vh"

module lfe_tcache (
    input wire clk,
    input wire rst_n,

    // context, chicken bit and fences
    input wire [`LFE_CTX_W-1:0] ctx,
    input wire                  tc_disable,
    input wire                  fence_clear,

    // lookup from the BPU
    input  wire                              lk_valid,
    input  wire                              lk_prio,
    input  wire                              adv,
    input  wire [             `LFE_VA_W-1:0] lk_pc,
    output wire                              lk_ready,
    input  wire [       `LFE_TAGE_SLOTS-1:0] p1_pred,
    output wire                              p1_hit,
    output wire                              p1_partial,
    output wire [         `LFE_TC_WAY_W-1:0] p1_way,
    output wire [         `LFE_TC_SET_W-1:0] p1_set,
    output wire [         `LFE_TC_LEN_W-1:0] p1_len,
    output wire [        `LFE_TC_PATH_W-1:0] p1_path,
    output wire [`LFE_XRECS*`LFE_XREC_W-1:0] p1_xrec,
    output wire [ `LFE_XRECS*`LFE_VA_W-1:0] p1_xret,
    output wire [           `LFE_XFER_W-1:0] p1_exit_kind,
    output wire                              p1_exit_taken,
    output wire [             `LFE_VA_W-1:0] p1_exit_next,
    output wire [             `LFE_VA_W-1:0] p1_exit_fall,
    output wire [                       3:0] p1_exit_end,

    // second lookup, for the second block of a pair
    input  wire                              lkb_valid,
    input  wire                              advb,
    input  wire [             `LFE_VA_W-1:0] lkb_pc,
    input  wire [       `LFE_TAGE_SLOTS-1:0] p1b_pred,
    output wire                              p1b_hit,
    output wire                              p1b_partial,
    output wire [         `LFE_TC_WAY_W-1:0] p1b_way,
    output wire [         `LFE_TC_SET_W-1:0] p1b_set,
    output wire [         `LFE_TC_LEN_W-1:0] p1b_len,
    output wire [        `LFE_TC_PATH_W-1:0] p1b_path,
    output wire [`LFE_XRECS*`LFE_XREC_W-1:0] p1b_xrec,
    output wire [ `LFE_XRECS*`LFE_VA_W-1:0] p1b_xret,
    output wire [           `LFE_XFER_W-1:0] p1b_exit_kind,
    output wire                              p1b_exit_taken,
    output wire [             `LFE_VA_W-1:0] p1b_exit_next,
    output wire [             `LFE_VA_W-1:0] p1b_exit_fall,
    output wire [                       3:0] p1b_exit_end,

    // data read from fetch, result in the next cycle
    input  wire                               rd_valid,
    input  wire [          `LFE_TC_SET_W-1:0] rd_set,
    input  wire [          `LFE_TC_WAY_W-1:0] rd_way,
    input  wire [         `LFE_TC_NAME_W-1:0] rd_name,
    input  wire                               rd_mark,
    output wire                               rd_ok,
    output wire [`LFE_TC_UOPS*`LFE_TCU_W-1:0] rd_uops,

    // second data read, for the younger block of a delivered pair
    input  wire                               rdb_valid,
    input  wire [          `LFE_TC_SET_W-1:0] rdb_set,
    input  wire [          `LFE_TC_WAY_W-1:0] rdb_way,
    input  wire [         `LFE_TC_NAME_W-1:0] rdb_name,
    input  wire                               rdb_mark,
    output wire                               rdb_ok,
    output wire [`LFE_TC_UOPS*`LFE_TCU_W-1:0] rdb_uops,

    // fill lines
    input  wire                  wr_valid,
    output wire                  wr_ready,
    input  wire [`LFE_TFL_W-1:0] wr_line,

    // kills
    input  wire                     kill_valid,
    input  wire [`LFE_IC_SET_W-1:0] kill_set,
    input  wire [`LFE_IC_WAY_W-1:0] kill_way,
    output wire [`LFE_TC_LINES-1:0] chg_vec,
    output wire                     wr_abort,
    output wire                     sel_hold,  // line selected after a restart waits for its read

    // events
    output wire fill_event,
    output wire kill_event,
    output wire rd_conflict_event
);

  // WIDTHS
  localparam integer SETS = `LFE_TC_SETS;
  localparam integer WAYS = `LFE_TC_WAYS;
  localparam integer LINES = `LFE_TC_LINES;
  localparam integer SET_W = `LFE_TC_SET_W;
  localparam integer WAY_W = `LFE_TC_WAY_W;
  localparam integer LINE_W = `LFE_TC_LINE_W;
  localparam integer SRCS = `LFE_TC_SRCS;
  localparam integer SRC_W = `LFE_TC_SRC_W;
  localparam integer SRCS_W = SRCS * SRC_W;
  localparam integer IC_SET_W = `LFE_IC_SET_W;
  localparam integer IC_WAY_W = `LFE_IC_WAY_W;
  localparam integer PLRU_W = `LFE_TC_PLRU_W;
  localparam integer DESC_W = `LFE_TCD_W;
  localparam integer HASH_W = `LFE_TC_HASH_W;
  localparam integer PATH_W = `LFE_TC_PATH_W;
  localparam integer DATA_W = `LFE_TCW_W;

  localparam integer DISAGREE_W = 2;
  localparam [DISAGREE_W-1:0] DISAGREE_MAX = 2'd3;
  localparam [DISAGREE_W-1:0] DISAGREE_ONE = 2'd1;

  localparam [LINES-1:0] LINE_ONE = {{(LINES - 1) {1'b0}}, 1'b1};

  // LINE STATE
  reg  [       LINES-1:0] valid_reg;
  reg  [       LINES-1:0] valid_next;
  reg  [       LINES-1:0] young_reg;  // newer of two lines with one start and context
  reg  [LINES*SRCS_W-1:0] src_reg;
  reg  [ SETS*PLRU_W-1:0] plru_reg;
  reg  [ SETS*PLRU_W-1:0] plru_next;
  reg  [LINES*HASH_W-1:0] hash_reg;  // start fold of every line, for the writer
  reg  [LINES*PATH_W-1:0] path_reg;
  reg                     disable_reg;
  reg  [ LINES*DISAGREE_W-1:0] disagree_reg;  // first P1 selections as a partial hit in a row
  reg  [ LINES*DISAGREE_W-1:0] disagree_next;

  wire                    clear_now = fence_clear || (tc_disable && !disable_reg);

  // TAG/DESCRIPTOR ARRAY
  wire [ SET_W-1:0] p0_set;
  wire [ SET_W-1:0] p0b_set;
  wire [ SET_W-1:0] tag_set;
  wire [ WAY_W-1:0] tag_way;
  wire [  WAYS-1:0] tag_partner;
  wire              tag_we;
  wire [DESC_W-1:0] tag_wdata;
  wire [HASH_W-1:0] tag_hash;
  wire [PATH_W-1:0] tag_path;
  wire [LINE_W-1:0] tag_line = {tag_set, tag_way};

  assign lk_ready = rst_n;

  // DATA ARRAY
  wire              data_we;
  wire              data_commit;
  wire [LINE_W-1:0] data_line;
  wire [DATA_W-1:0] data_wdata;
  wire [SRCS_W-1:0] data_src;

  // LOOKUPS
  // Each lookup reads its own copy of the tag array. A tag write takes the RAMs of its way in
  // both copies, and the lookups in the same cycle read the other seven ways.
  wire [LINES-1:0] stale_lines;
  wire [LINES-1:0] staleb_lines;
  wire             touch_valid;
  wire             touch_partial;
  wire [SET_W-1:0] touch_set;
  wire [WAY_W-1:0] touch_way;
  wire             touch_cand_0;
  wire             touch_cand_1;
  wire [WAY_W-1:0] touch_way_0;
  wire [WAY_W-1:0] touch_way_1;
  wire             touchb_valid;
  wire             touchb_partial;
  wire [SET_W-1:0] touchb_set;
  wire [WAY_W-1:0] touchb_way;
  wire             touchb_cand_0;
  wire             touchb_cand_1;
  wire [WAY_W-1:0] touchb_way_0;
  wire [WAY_W-1:0] touchb_way_1;
  wire             p0_fresh;
  wire [ WAYS-1:0] p0_dropped;
  reg              p1b_live_reg;

  // A line that was selected as a partial hit DISAGREE_MAX times in a row starts a miss run
  // at the next compare of its start, so that the fill unit builds the path that the
  // predictions follow.
  function [WAYS-1:0] counts_full;
    input [WAYS*DISAGREE_W-1:0] counts;
    integer skip_index;
    begin
      for (skip_index = 0; skip_index < WAYS; skip_index = skip_index + 1) begin
        counts_full[skip_index] = counts[skip_index*DISAGREE_W+:DISAGREE_W] == DISAGREE_MAX;
      end
    end
  endfunction

  lfe_tcache_probe u_probe (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx          (ctx),
      .tc_disable   (tc_disable),
      .lk_valid     (lk_valid),
      .lk_prio      (lk_prio),
      .adv          (adv),
      .lk_pc        (lk_pc),
      .p1_pred      (p1_pred),
      .p1_hit       (p1_hit),
      .p1_partial   (p1_partial),
      .p1_way       (p1_way),
      .p1_set       (p1_set),
      .p1_len       (p1_len),
      .p1_path      (p1_path),
      .p1_xrec      (p1_xrec),
      .p1_xret      (p1_xret),
      .p1_exit_kind (p1_exit_kind),
      .p1_exit_taken(p1_exit_taken),
      .p1_exit_next (p1_exit_next),
      .p1_exit_fall (p1_exit_fall),
      .p1_exit_end  (p1_exit_end),
      .tag_we       (tag_we),
      .tag_set      (tag_set),
      .tag_way      (tag_way),
      .tag_wdata    (tag_wdata),
      .p0_set       (p0_set),
      .p0_valid     (valid_reg[p0_set*WAYS+:WAYS]),
      .p0_skip      (counts_full(disagree_reg[p0_set*WAYS*DISAGREE_W+:WAYS*DISAGREE_W])),
      .p0_src       (src_reg[p0_set*WAYS*SRCS_W+:WAYS*SRCS_W]),
      .p0_fresh     (p0_fresh),
      .p0_dropped   (p0_dropped),
      .clear_now    (clear_now),
      .kill_valid   (kill_valid),
      .kill_set     (kill_set),
      .kill_way     (kill_way),
      .stale_live   (1'b1),
      .stale_lines  (stale_lines),
      .touch_valid  (touch_valid),
      .touch_partial(touch_partial),
      .touch_set    (touch_set),
      .touch_way    (touch_way),
      .touch_cand_0 (touch_cand_0),
      .touch_cand_1 (touch_cand_1),
      .touch_way_0  (touch_way_0),
      .touch_way_1  (touch_way_1)
  );

  // The second block's lookup misses on a line whose count is full but starts no run and
  // clears no count, because the pair is then cut and the block is looked up again as a first
  // block, where the run starts.
  /* verilator lint_off UNUSEDSIGNAL */
  // only the first lookup clears the counts of a start that misses
  wire             p0b_fresh;
  wire [ WAYS-1:0] p0b_dropped;
  /* verilator lint_on UNUSEDSIGNAL */

  lfe_tcache_probe #(
      .RUN_CARRY(0)
  ) u_probe_b (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx          (ctx),
      .tc_disable   (tc_disable),
      .lk_valid     (lkb_valid),
      .lk_prio      (1'b0),
      .adv          (advb),
      .lk_pc        (lkb_pc),
      .p1_pred      (p1b_pred),
      .p1_hit       (p1b_hit),
      .p1_partial   (p1b_partial),
      .p1_way       (p1b_way),
      .p1_set       (p1b_set),
      .p1_len       (p1b_len),
      .p1_path      (p1b_path),
      .p1_xrec      (p1b_xrec),
      .p1_xret      (p1b_xret),
      .p1_exit_kind (p1b_exit_kind),
      .p1_exit_taken(p1b_exit_taken),
      .p1_exit_next (p1b_exit_next),
      .p1_exit_fall (p1b_exit_fall),
      .p1_exit_end  (p1b_exit_end),
      .tag_we       (tag_we),
      .tag_set      (tag_set),
      .tag_way      (tag_way),
      .tag_wdata    (tag_wdata),
      .p0_set       (p0b_set),
      .p0_valid     (valid_reg[p0b_set*WAYS+:WAYS]),
      .p0_skip      (counts_full(disagree_reg[p0b_set*WAYS*DISAGREE_W+:WAYS*DISAGREE_W])),
      .p0_src       (src_reg[p0b_set*WAYS*SRCS_W+:WAYS*SRCS_W]),
      .p0_fresh     (p0b_fresh),
      .p0_dropped   (p0b_dropped),
      .clear_now    (clear_now),
      .kill_valid   (kill_valid),
      .kill_set     (kill_set),
      .kill_way     (kill_way),
      .stale_live   (p1b_live_reg),
      .stale_lines  (staleb_lines),
      .touch_valid  (touchb_valid),
      .touch_partial(touchb_partial),
      .touch_set    (touchb_set),
      .touch_way    (touchb_way),
      .touch_cand_0 (touchb_cand_0),
      .touch_cand_1 (touchb_cand_1),
      .touch_way_0  (touchb_way_0),
      .touch_way_1  (touchb_way_1)
  );

  // WRITE AND INSTALL HOLD
  // After a prioritised lookup the writer keeps off the tag port, and the I-cache holds its
  // installs, until fetch has read the line selected for that block, because rewriting or
  // killing that line would fail the read and cost a name-mismatch restart. The hold ends early
  // on a miss, and after eight cycles.
  localparam [1:0] HOLD_OFF = 2'd0;
  localparam [1:0] HOLD_P0 = 2'd1;  // the block waits in P0
  localparam [1:0] HOLD_P1 = 2'd2;  // first P1 cycle of the block
  localparam [1:0] HOLD_READ = 2'd3;  // line selected, waiting for its read
  localparam integer HOLD_COUNT_W = 3;
  localparam [HOLD_COUNT_W-1:0] HOLD_LAST = {HOLD_COUNT_W{1'b1}};  // eight cycles at most
  localparam [HOLD_COUNT_W-1:0] HOLD_ONE = 1;

  reg  [             1:0] hold_state_reg;
  reg  [             1:0] hold_state_next;
  reg  [HOLD_COUNT_W-1:0] hold_count_reg;
  reg  [      LINE_W-1:0] hold_line_reg;

  wire                    hold_start = lk_valid && lk_prio;
  wire                    tag_hold = (hold_state_reg != HOLD_OFF);
  wire                    hold_read_p1 = (rd_valid && ({rd_set, rd_way} == {p1_set, p1_way})) ||
      (rdb_valid && ({rdb_set, rdb_way} == {p1_set, p1_way}));
  wire                    hold_read_line = (rd_valid && ({rd_set, rd_way} == hold_line_reg)) ||
      (rdb_valid && ({rdb_set, rdb_way} == hold_line_reg));

  always @* begin
    case (hold_state_reg)
      HOLD_P0:   hold_state_next = adv ? HOLD_P1 : HOLD_P0;
      HOLD_P1:   hold_state_next = (p1_hit && !hold_read_p1) ? HOLD_READ : HOLD_OFF;
      HOLD_READ: hold_state_next = hold_read_line ? HOLD_OFF : HOLD_READ;
      default:   hold_state_next = HOLD_OFF;
    endcase
    if (tag_hold && (hold_count_reg == {HOLD_COUNT_W{1'b0}})) begin
      hold_state_next = HOLD_OFF;
    end
    if (hold_start) begin
      hold_state_next = HOLD_P0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_state_reg <= HOLD_OFF;
      hold_count_reg <= {HOLD_COUNT_W{1'b0}};
    end else begin
      hold_state_reg <= hold_state_next;
      if (hold_start) begin
        hold_count_reg <= HOLD_LAST;
      end else if (tag_hold) begin
        hold_count_reg <= hold_count_reg - HOLD_ONE;
      end
    end
  end

  assign sel_hold = tag_hold;

  // The held line is compared only in HOLD_READ, so it is not reset.
  always @(posedge clk) begin
    if (hold_state_reg == HOLD_P1) begin
      hold_line_reg <= {p1_set, p1_way};
    end
  end

  // WRITES
  lfe_tcache_write u_write (
      .clk        (clk),
      .rst_n      (rst_n),
      .tc_disable (tc_disable),
      .clear_now  (clear_now),
      .kill_valid (kill_valid),
      .kill_set   (kill_set),
      .kill_way   (kill_way),
      .wr_valid   (wr_valid),
      .wr_ready   (wr_ready),
      .wr_line    (wr_line),
      .wr_abort   (wr_abort),
      .lk_prio    (lk_prio),
      .tag_hold   (tag_hold),
      .tag_we     (tag_we),
      .tag_set    (tag_set),
      .tag_way    (tag_way),
      .tag_partner(tag_partner),
      .tag_wdata  (tag_wdata),
      .tag_hash   (tag_hash),
      .tag_path   (tag_path),
      .set_valid  (valid_reg[tag_set*WAYS+:WAYS]),
      .set_young  (young_reg[tag_set*WAYS+:WAYS]),
      .set_plru   (plru_reg[tag_set*PLRU_W+:PLRU_W]),
      .set_hash   (hash_reg[tag_set*WAYS*HASH_W+:WAYS*HASH_W]),
      .set_path   (path_reg[tag_set*WAYS*PATH_W+:WAYS*PATH_W]),
      .rd_valid   (rd_valid || rdb_valid),
      .data_we    (data_we),
      .data_commit(data_commit),
      .data_line  (data_line),
      .data_wdata (data_wdata),
      .data_src   (data_src)
  );

  // KILLS
  reg [LINES-1:0] killed;
  integer line_index;
  integer src_index;

  always @* begin
    killed = {LINES{1'b0}};
    for (line_index = 0; line_index < LINES; line_index = line_index + 1) begin
      for (src_index = 0; src_index < SRCS; src_index = src_index + 1) begin
        if (kill_valid && valid_reg[line_index] && src_reg[line_index*SRCS_W+src_index*SRC_W] &&
            (src_reg[line_index*SRCS_W+src_index*SRC_W+1+:IC_SET_W] == kill_set) &&
            (src_reg[line_index*SRCS_W+src_index*SRC_W+1+IC_SET_W+:IC_WAY_W] == kill_way)) begin
          killed[line_index] = 1'b1;
        end
      end
    end
  end

  // CHANGE VECTOR
  wire [LINES-1:0] tag_onehot = tag_we ? (LINE_ONE << tag_line) : {LINES{1'b0}};
  wire [LINES-1:0] cleared = clear_now ? valid_reg : {LINES{1'b0}};

  // Stale lines of the second lookup stay in the vector only until the next advance, which
  // next-PC select holds back while a second block waits to be written. Pairs can stop for a
  // long time, and a line left in the vector would mark every entry written for it and fail
  // every read of it, so fetch would loop on that line.
  always @(posedge clk) begin
    if (!rst_n) p1b_live_reg <= 1'b0;
    else if (advb) p1b_live_reg <= 1'b1;
    else if (adv) p1b_live_reg <= 1'b0;
  end

  assign chg_vec = killed | cleared | tag_onehot | stale_lines | staleb_lines;

  // The fetch read tests the tag write's line apart from the rest of the vector, because the
  // writer's way choice settles late and would otherwise wait for the 512-line select.
  wire [LINES-1:0] chg_early = killed | cleared | stale_lines | staleb_lines;

  // VALID BITS
  // A tag write invalidates its way until the data write sets it again. A clear wins over
  // everything else in its cycle.
  always @* begin
    valid_next = valid_reg & ~killed;
    if (tag_we) begin
      valid_next[tag_line] = 1'b0;
    end
    if (data_commit) begin
      valid_next[data_line] = 1'b1;
    end
    if (clear_now) begin
      valid_next = {LINES{1'b0}};
    end
  end

  // REPLACEMENT STATE
  // Tree bits point at the victim: bit 0 picks the half, bits 1 and 2 the pair inside the
  // lower and upper half, bits 3 to 6 the way inside pairs 0 to 3.
  function [PLRU_W-1:0] plru_touch;
    input [PLRU_W-1:0] bits;
    input [WAY_W-1:0] used_way;
    begin
      plru_touch    = bits;
      plru_touch[0] = !used_way[2];
      if (used_way[2]) begin
        plru_touch[2] = !used_way[1];
      end else begin
        plru_touch[1] = !used_way[1];
      end
      plru_touch[3+used_way[2:1]] = !used_way[0];
    end
  endfunction

  // The second lookup's block is the older of the two in P1, so its touch is applied first.
  always @* begin
    plru_next = plru_reg;
    if (touchb_valid) begin
      plru_next[touchb_set*PLRU_W+:PLRU_W] =
          plru_touch(plru_next[touchb_set*PLRU_W+:PLRU_W], touchb_way);
    end
    if (touch_valid) begin
      plru_next[touch_set*PLRU_W+:PLRU_W] =
          plru_touch(plru_next[touch_set*PLRU_W+:PLRU_W], touch_way);
    end
    if (tag_we) begin
      plru_next[tag_set*PLRU_W+:PLRU_W] = plru_touch(plru_next[tag_set*PLRU_W+:PLRU_W], tag_way);
    end
  end

  // DISAGREEMENT COUNTS
  // A partial hit raises the count of its line. A full hit clears the counts of both
  // candidates, so that a start whose other line is selected as a partial hit at some of its
  // lookups, for example at a loop exit, never starts a miss run. A new tag or a compare that
  // started a run clears the count of its line.
  wire [ LINE_W-1:0] touch_line = {touch_set, touch_way};
  wire [ LINE_W-1:0] touch_line_0 = {touch_set, touch_way_0};
  wire [ LINE_W-1:0] touch_line_1 = {touch_set, touch_way_1};
  wire [ LINE_W-1:0] touchb_line = {touchb_set, touchb_way};
  wire [ LINE_W-1:0] touchb_line_0 = {touchb_set, touchb_way_0};
  wire [ LINE_W-1:0] touchb_line_1 = {touchb_set, touchb_way_1};
  wire [DISAGREE_W-1:0] touchb_count = disagree_reg[touchb_line*DISAGREE_W+:DISAGREE_W];
  reg  [DISAGREE_W-1:0] touch_count;
  integer drop_index;

  always @* begin
    disagree_next = disagree_reg;
    if (touchb_valid && touchb_partial) begin
      disagree_next[touchb_line*DISAGREE_W+:DISAGREE_W] =
          (touchb_count == DISAGREE_MAX) ? DISAGREE_MAX : touchb_count + DISAGREE_ONE;
    end
    if (touchb_valid && !touchb_partial && touchb_cand_0) begin
      disagree_next[touchb_line_0*DISAGREE_W+:DISAGREE_W] = {DISAGREE_W{1'b0}};
    end
    if (touchb_valid && !touchb_partial && touchb_cand_1) begin
      disagree_next[touchb_line_1*DISAGREE_W+:DISAGREE_W] = {DISAGREE_W{1'b0}};
    end
    touch_count = disagree_next[touch_line*DISAGREE_W+:DISAGREE_W];
    if (touch_valid && touch_partial) begin
      disagree_next[touch_line*DISAGREE_W+:DISAGREE_W] =
          (touch_count == DISAGREE_MAX) ? DISAGREE_MAX : touch_count + DISAGREE_ONE;
    end
    if (touch_valid && !touch_partial && touch_cand_0) begin
      disagree_next[touch_line_0*DISAGREE_W+:DISAGREE_W] = {DISAGREE_W{1'b0}};
    end
    if (touch_valid && !touch_partial && touch_cand_1) begin
      disagree_next[touch_line_1*DISAGREE_W+:DISAGREE_W] = {DISAGREE_W{1'b0}};
    end
    for (drop_index = 0; drop_index < WAYS; drop_index = drop_index + 1) begin
      if (p0_fresh && p0_dropped[drop_index]) begin
        disagree_next[(p0_set*WAYS+drop_index)*DISAGREE_W+:DISAGREE_W] = {DISAGREE_W{1'b0}};
      end
    end
    if (tag_we) begin
      disagree_next[tag_line*DISAGREE_W+:DISAGREE_W] = {DISAGREE_W{1'b0}};
    end
  end

  integer partner_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg   <= {LINES{1'b0}};
      young_reg   <= {LINES{1'b0}};
      plru_reg    <= {(SETS * PLRU_W) {1'b0}};
      disable_reg <= 1'b0;
      disagree_reg <= {(LINES * DISAGREE_W) {1'b0}};
    end else begin
      valid_reg   <= valid_next;
      plru_reg    <= plru_next;
      disable_reg <= tc_disable;
      disagree_reg <= disagree_next;
      if (tag_we) begin
        young_reg[tag_line] <= 1'b1;
        for (partner_index = 0; partner_index < WAYS; partner_index = partner_index + 1) begin
          if (tag_partner[partner_index]) begin
            young_reg[tag_set*WAYS+partner_index] <= 1'b0;
          end
        end
      end
      // A full hit makes its line the younger of the two, so the writer replaces the other.
      if (touchb_valid && !touchb_partial && touchb_cand_0 && touchb_cand_1) begin
        young_reg[touchb_line_0] <= (touchb_way_0 == touchb_way);
        young_reg[touchb_line_1] <= (touchb_way_1 == touchb_way);
      end
      if (touch_valid && !touch_partial && touch_cand_0 && touch_cand_1) begin
        young_reg[touch_line_0] <= (touch_way_0 == touch_way);
        young_reg[touch_line_1] <= (touch_way_1 == touch_way);
      end
    end
  end

  // Source records are read only behind their line's valid bit, and every data write that
  // sets the bit writes them, so they take no reset. This keeps 16,896 flops off the reset.
  always @(posedge clk) begin
    if (data_commit) begin
      src_reg[data_line*SRCS_W+:SRCS_W] <= data_src;
    end
  end

  // A line's fold and path are read only behind its valid bit, which a data write sets after
  // the tag write that stored them, so they are not reset.
  always @(posedge clk) begin
    if (tag_we) begin
      hash_reg[tag_line*HASH_W+:HASH_W] <= tag_hash;
      path_reg[tag_line*PATH_W+:PATH_W] <= tag_path;
    end
  end

  // FETCH READS
  // Both copies are written in one cycle without a read on either, so a read is never delayed.
  lfe_tcache_read u_read (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_valid  (rd_valid),
      .rd_set    (rd_set),
      .rd_way    (rd_way),
      .rd_name   (rd_name),
      .rd_mark   (rd_mark),
      .rd_ok     (rd_ok),
      .rd_uops   (rd_uops),
      .data_we   (data_we),
      .data_line (data_line),
      .data_wdata(data_wdata),
      .line_valid(valid_reg),
      .chg_early (chg_early),
      .tag_we    (tag_we),
      .tag_line  (tag_line)
  );

  lfe_tcache_read u_read_b (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_valid  (rdb_valid),
      .rd_set    (rdb_set),
      .rd_way    (rdb_way),
      .rd_name   (rdb_name),
      .rd_mark   (rdb_mark),
      .rd_ok     (rdb_ok),
      .rd_uops   (rdb_uops),
      .data_we   (data_we),
      .data_line (data_line),
      .data_wdata(data_wdata),
      .line_valid(valid_reg),
      .chg_early (chg_early),
      .tag_we    (tag_we),
      .tag_line  (tag_line)
  );

  // EVENTS
  assign fill_event = data_commit;
  assign kill_event = |killed;

  // The fill writes both data copies in a cycle without reads, so no read waits for it.
  assign rd_conflict_event = 1'b0;

endmodule
