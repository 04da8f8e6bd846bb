// Assertions for the trace cache, bound into lfe_tcache.
`include "lfe_defs.vh"
`include "lfe_tcache_desc.vh"

module lfe_tcache_chk (
    input logic clk,
    input logic rst_n,

    input logic [`LFE_CTX_W-1:0] ctx,
    input logic                  tc_disable,
    input logic                  fence_clear,

    // lookup
    input logic                              lk_valid,
    input logic                              lk_prio,
    input logic                              adv,
    input logic [             `LFE_VA_W-1:0] lk_pc,
    input logic                              lk_ready,
    input logic [       `LFE_TAGE_SLOTS-1:0] p1_pred,
    input logic                              p1_hit,
    input logic                              p1_partial,
    input logic [         `LFE_TC_WAY_W-1:0] p1_way,
    input logic [         `LFE_TC_SET_W-1:0] p1_set,
    input logic [         `LFE_TC_LEN_W-1:0] p1_len,
    input logic [        `LFE_TC_PATH_W-1:0] p1_path,
    input logic [`LFE_XRECS*`LFE_XREC_W-1:0] p1_xrec,
    input logic [           `LFE_XFER_W-1:0] p1_exit_kind,
    input logic                              p1_exit_taken,
    input logic [             `LFE_VA_W-1:0] p1_exit_next,

    // second lookup
    input logic                              lkb_valid,
    input logic                              advb,
    input logic [             `LFE_VA_W-1:0] lkb_pc,
    input logic [       `LFE_TAGE_SLOTS-1:0] p1b_pred,
    input logic                              p1b_hit,
    input logic                              p1b_partial,
    input logic [         `LFE_TC_WAY_W-1:0] p1b_way,
    input logic [         `LFE_TC_SET_W-1:0] p1b_set,
    input logic [         `LFE_TC_LEN_W-1:0] p1b_len,
    input logic [        `LFE_TC_PATH_W-1:0] p1b_path,
    input logic [`LFE_XRECS*`LFE_XREC_W-1:0] p1b_xrec,
    input logic [           `LFE_XFER_W-1:0] p1b_exit_kind,
    input logic                              p1b_exit_taken,
    input logic [             `LFE_VA_W-1:0] p1b_exit_next,

    // fetch read
    input logic                     rd_valid,
    input logic [`LFE_TC_SET_W-1:0] rd_set,
    input logic [`LFE_TC_WAY_W-1:0] rd_way,
    input logic                     rd_ok,

    // second fetch read
    input logic                     rdb_valid,
    input logic [`LFE_TC_SET_W-1:0] rdb_set,
    input logic [`LFE_TC_WAY_W-1:0] rdb_way,
    input logic                     rdb_ok,
    input logic                     rd_conflict_event,

    // fill lines
    input logic                  wr_valid,
    input logic                  wr_ready,
    input logic [`LFE_TFL_W-1:0] wr_line,
    input logic                  wr_abort,

    // kills and changes
    input logic                     kill_valid,
    input logic [`LFE_IC_SET_W-1:0] kill_set,
    input logic [`LFE_IC_WAY_W-1:0] kill_way,
    input logic [`LFE_TC_LINES-1:0] chg_vec,
    input logic                     fill_event,
    input logic                     kill_event,

    // internal state
    input logic [                           `LFE_TC_LINES-1:0] valid_reg,
    input logic [`LFE_TC_LINES*`LFE_TC_SRCS*`LFE_TC_SRC_W-1:0] src_reg,
    input logic                                                clear_now,
    input logic                                                tag_we,
    input logic [                          `LFE_TC_LINE_W-1:0] tag_line,
    input logic                                                data_we,
    input logic                                                data_commit,
    input logic [                          `LFE_TC_LINE_W-1:0] data_line,
    input logic [                           `LFE_TC_LINES-1:0] killed,
    input logic                                                tag_hold,
    input logic [                                         1:0] hold_state_reg,
    input logic                                                p1_first,
    input logic                                                touch_valid_reg,
    input logic                                                touchb_valid_reg,
    input logic                                                p1b_first,

    // inside the writer and the lookup, connected by name in the bind
    input logic [             1:0] write_state,
    input logic [  `LFE_TFL_W-1:0] write_line,
    input logic                    p0_fresh,
    input logic [`LFE_TC_WAYS-1:0] p0_match,
    input logic [`LFE_TC_WAYS-1:0] p0_pick,
    input logic                    p0_prio,

    // I-cache valid bits, {set, way}
    input logic [`LFE_IC_SETS*`LFE_IC_WAYS-1:0] ic_valid
);

  // CHECK ENABLE
  // The checks are off until rst_n has also been high at a falling edge. The edge that ends a
  // reset samples the reset cycle, and a simulator that reads rst_n after that edge finds it high.
  logic live_reg = 1'b0;
  logic live;

  always @(negedge clk) live_reg <= rst_n;

  assign live = rst_n && live_reg;

  localparam int LINES = `LFE_TC_LINES;
  localparam int WAYS = `LFE_TC_WAYS;
  localparam int SRCS = `LFE_TC_SRCS;
  localparam int SRC_W = `LFE_TC_SRC_W;
  localparam int SRCS_W = SRCS * SRC_W;
  localparam int RECS = `LFE_XRECS;
  localparam int TXR_W = `LFE_TXR_W;
  localparam int PC_W = `LFE_VA_W - 1;
  localparam int SET_W = `LFE_TC_SET_W;
  localparam int IC_SET_W = `LFE_IC_SET_W;
  localparam int IC_WAY_W = `LFE_IC_WAY_W;

  // HANDSHAKES
  a_prio_ready :
  assert property (@(posedge clk) disable iff (!live) lk_prio |-> lk_ready);

  a_lookup_ready :
  assert property (@(posedge clk) disable iff (!live) lk_valid |-> lk_ready);

  // the writer keeps off the tag port on lk_prio alone
  a_prio_with_lookup :
  assert property (@(posedge clk) disable iff (!live) lk_prio |-> lk_valid);

  a_lookup_never_refused :
  assert property (@(posedge clk) disable iff (!live) lk_ready)
  else $error("trace lookup refused");

  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !lk_ready && !wr_ready);

  a_disable_drains :
  assert property (@(posedge clk) disable iff (!live) tc_disable |-> wr_ready && !fill_event);

  a_abort_in_progress :
  assert property (@(posedge clk) disable iff (!live) wr_abort |-> write_state != 2'd0);

  // A tag write keeps off the first lookup after a repair.
  a_write_yields_prio :
  assert property (@(posedge clk) disable iff (!live) lk_valid && lk_prio |-> !tag_we)
  else $error("tag write beside a prioritised lookup");

  a_fetch_wins_data :
  assert property (@(posedge clk) disable iff (!live) !(rd_valid && data_we));

  a_second_read_wins_data :
  assert property (@(posedge clk) disable iff (!live) !(rdb_valid && data_we));

  // fills write both data copies without delaying a read
  a_no_read_conflict :
  assert property (@(posedge clk) disable iff (!live) !rd_conflict_event);

  // WRITE HOLD
  // Eight held cycles without a new prioritised lookup end the hold.
  a_hold_keeps_port :
  assert property (@(posedge clk) disable iff (!live) tag_hold |-> !tag_we);

  a_hold_bounded :
  assert property (@(posedge clk) disable iff (!live)
      (tag_hold && !(lk_valid && lk_prio)) [* 8] |=> !tag_hold);

  // CHANGE VECTOR
  // A stale candidate leaves the vector at the next advance, so that only this cycle's kills,
  // clears and tag write remain. A line held longer marks every entry written for it and fails
  // every read of it, and fetch then loops on that line.
  logic [LINES-1:0] chg_now;

  assign chg_now = killed | (clear_now ? valid_reg : '0) |
      (tag_we ? LINES'(1) << tag_line : '0);

  a_stale_ends_at_advance :
  assert property (@(posedge clk) disable iff (!live) adv |=> chg_vec == chg_now)
  else $error("stale trace line kept in the change vector past an advance");

  // FILL LINE SHAPE
  // The fill unit's lines must have the shape the descriptor builder relies on: one to eight
  // micro-ops, records in slot order inside the line, at most two embedded branches, and the
  // path naming exactly the embedded branches with their stored directions.
  logic line_ok;

  always_comb begin
    logic [`LFE_TC_LEN_W-1:0] len;
    logic [`LFE_TC_PATH_W-1:0] path;
    logic [1:0] branches;
    logic [3:0] last_slot;
    logic seen_gap;
    logic any_src;
    len       = wr_line[`LFE_TFL_LEN_LSB+:`LFE_TC_LEN_W];
    path      = wr_line[`LFE_TFL_NAME_LSB+PC_W+:`LFE_TC_PATH_W];
    branches  = '0;
    last_slot = 4'hf;
    seen_gap  = 1'b0;
    any_src   = 1'b0;
    line_ok   = (len >= 1) && (len <= `LFE_TC_UOPS);
    for (int rec = 0; rec < RECS; rec++) begin
      logic [TXR_W-1:0] txr;
      logic [`LFE_TC_SLOT_W-1:0] slot;
      logic [`LFE_XFER_W-1:0] kind;
      txr  = wr_line[`LFE_TFL_XR_LSB+rec*TXR_W+:TXR_W];
      slot = txr[`LFE_TXR_SLOT_LSB+:`LFE_TC_SLOT_W];
      kind = txr[`LFE_TXR_KIND_LSB+:`LFE_XFER_W];
      if (!txr[`LFE_TXR_VALID_BIT]) begin
        seen_gap = 1'b1;
      end else begin
        line_ok &= !seen_gap && ({1'b0, slot} < len);
        line_ok &= (last_slot == 4'hf) || ({1'b0, slot} > last_slot);
        if ({1'b0, slot} + 4'd1 != len) begin
          line_ok &= (kind == `LFE_XFER_COND) || (kind == `LFE_XFER_JAL) ||
              (kind == `LFE_XFER_CALL);
          if (kind == `LFE_XFER_COND) begin
            line_ok &= (branches < 2'd2) && (txr[`LFE_TXR_TAKEN_BIT] == path[branches]);
            branches = branches + 2'd1;
          end
        end
        last_slot = {1'b0, slot};
      end
    end
    line_ok &= (path[3:2] == branches);
    for (int src = 0; src < SRCS; src++) begin
      any_src |= wr_line[`LFE_TFL_SRC_LSB+src*SRC_W];
    end
    line_ok &= any_src;
  end

  a_fill_line_shape :
  assert property (@(posedge clk) disable iff (!live) wr_valid && wr_ready |-> line_ok);

  // VALID BITS AND CHANGES
  a_fall_is_changed :
  assert property (@(posedge clk) disable iff (!live) $past(
      rst_n
  ) |-> ($past(
      valid_reg
  ) & ~valid_reg & ~$past(
      chg_vec
  )) == '0);

  a_rise_is_fill :
  assert property (@(posedge clk) disable iff (!live) $past(
      rst_n
  ) |-> ($past(
      ~valid_reg
  ) & valid_reg) == ($past(
      data_commit
  ) ? (LINES'(1) << $past(
      data_line
  )) : '0));

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!live) clear_now |=> valid_reg == '0);

  a_kill_event :
  assert property (@(posedge clk) disable iff (!live) kill_event == (|killed));

  a_no_fill_in_kill :
  assert property (@(posedge clk) disable iff (!live) data_commit |-> !kill_valid && !clear_now);

  // A line whose source was killed, or that met a clear, after it was taken never becomes
  // valid.
  logic write_doomed;
  logic own_kill;

  always_comb begin
    own_kill = 1'b0;
    for (int src = 0; src < SRCS; src++) begin
      logic [SRC_W-1:0] rec;
      rec = write_line[`LFE_TFL_SRC_LSB+src*SRC_W+:SRC_W];
      own_kill |= kill_valid && rec[0] && (rec[1+:IC_SET_W] == kill_set) &&
          (rec[1+IC_SET_W+:IC_WAY_W] == kill_way);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || write_state == 2'd0) write_doomed <= 1'b0;
    else if (own_kill || clear_now) write_doomed <= 1'b1;
  end

  a_no_fill_after_kill :
  assert property (@(posedge clk) disable iff (!live) data_commit |-> !write_doomed && !own_kill)
  else $error("trace line written after a kill of its source or a clear");

  // LOOKUP
  a_two_paths :
  assert property (@(posedge clk) disable iff (!live) p0_fresh |-> $countones(p0_match) <= 2);

  // a miss run leaves out every matching line or none, and never a prioritised lookup's
  a_run_whole_start :
  assert property (@(posedge clk) disable iff (!live)
      p0_fresh |-> (p0_pick == p0_match) || (p0_pick == '0));

  a_prio_never_left_out :
  assert property (@(posedge clk) disable iff (!live)
      p0_fresh && p0_prio |-> p0_pick == p0_match);

  a_hit_length :
  assert property (@(posedge clk) disable iff (!live)
      p1_hit |-> (p1_len >= 1) && (p1_len <= `LFE_TC_UOPS));

  a_partial_is_branch :
  assert property (@(posedge clk) disable iff (!live)
      p1_partial |-> p1_hit && (p1_exit_kind == `LFE_XFER_COND));

  a_hitb_length :
  assert property (@(posedge clk) disable iff (!live)
      p1b_hit |-> (p1b_len >= 1) && (p1b_len <= `LFE_TC_UOPS));

  a_partialb_is_branch :
  assert property (@(posedge clk) disable iff (!live)
      p1b_partial |-> p1b_hit && (p1b_exit_kind == `LFE_XFER_COND));

  // Results stay put while the block is in P1, once the first block has entered it.
  logic entered_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) entered_reg <= 1'b0;
    else if (adv) entered_reg <= 1'b1;
  end

  a_p1_stable :
  assert property (@(posedge clk) disable iff (!live) entered_reg && $past(
      entered_reg
  ) && !$past(
      adv
  ) && $stable(
      p1_pred
  ) |-> $stable(
      p1_hit
  ) && (!p1_hit || ($stable(
      p1_partial
  ) && $stable(
      p1_way
  ) && $stable(
      p1_set
  ) && $stable(
      p1_len
  ) && $stable(
      p1_path
  ) && $stable(
      p1_xrec
  ) && $stable(
      p1_exit_kind
  ) && $stable(
      p1_exit_taken
  ) && $stable(
      p1_exit_next
  ))));

  logic enteredb_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) enteredb_reg <= 1'b0;
    else if (advb) enteredb_reg <= 1'b1;
  end

  a_p1b_stable :
  assert property (@(posedge clk) disable iff (!live)
      enteredb_reg && $past(enteredb_reg) && !$past(advb) && $stable(p1b_pred) |->
      $stable(p1b_hit) && (!p1b_hit || ($stable(p1b_partial) && $stable(p1b_way) &&
      $stable(p1b_set) && $stable(p1b_len) && $stable(p1b_path) && $stable(p1b_xrec) &&
      $stable(p1b_exit_kind) && $stable(p1b_exit_taken) && $stable(p1b_exit_next))));

  // SHADOW NAMES
  // Each line's name and context as last written, to check that a hit names the looked-up
  // start and that no two valid lines of a set share a name or three share a start.
  logic [PC_W-1:0] shadow_start[LINES];
  logic [`LFE_TC_PATH_W-1:0] shadow_path[LINES];
  logic [`LFE_CTX_W-1:0] shadow_ctx[LINES];
  logic [PC_W-1:0] p0_start_reg;
  logic [PC_W-1:0] p1_start_reg;
  logic [`LFE_CTX_W-1:0] p0_ctx_reg;
  logic [`LFE_CTX_W-1:0] p1_ctx_reg;
  logic p1_first_reg;
  logic [PC_W-1:0] p0b_start_reg;
  logic [PC_W-1:0] p1b_start_reg;
  logic [`LFE_CTX_W-1:0] p0b_ctx_reg;
  logic [`LFE_CTX_W-1:0] p1b_ctx_reg;
  logic p1b_first_reg;

  always_ff @(posedge clk) begin
    if (data_commit) begin
      shadow_start[data_line] <= write_line[`LFE_TFL_NAME_LSB+:PC_W];
      shadow_path[data_line]  <= write_line[`LFE_TFL_NAME_LSB+PC_W+:`LFE_TC_PATH_W];
      shadow_ctx[data_line]   <= write_line[`LFE_TFL_CTX_LSB+:`LFE_CTX_W];
    end
    if (lk_valid) begin
      p0_start_reg <= lk_pc[`LFE_VA_W-1:1];
      p0_ctx_reg   <= ctx;
    end
    if (adv) begin
      p1_start_reg <= p0_start_reg;
      p1_ctx_reg   <= p0_ctx_reg;
    end
    p1_first_reg <= rst_n && adv;
    if (lkb_valid) begin
      p0b_start_reg <= lkb_pc[`LFE_VA_W-1:1];
      p0b_ctx_reg   <= ctx;
    end
    if (advb) begin
      p1b_start_reg <= p0b_start_reg;
      p1b_ctx_reg   <= p0b_ctx_reg;
    end
    p1b_first_reg <= rst_n && advb;
  end

  logic [`LFE_TC_LINE_W-1:0] p1_line;
  assign p1_line = {p1_set, p1_way};

  a_hit_names_start :
  assert property (@(posedge clk) disable iff (!live)
      p1_first_reg && p1_hit && valid_reg[p1_line] && !chg_vec[p1_line] |->
      (shadow_start[p1_line] == p1_start_reg) && (shadow_ctx[p1_line] == p1_ctx_reg) &&
      (shadow_path[p1_line] == p1_path));

  logic [`LFE_TC_LINE_W-1:0] p1b_line;
  assign p1b_line = {p1b_set, p1b_way};

  a_hitb_names_start :
  assert property (@(posedge clk) disable iff (!live)
      p1b_first_reg && p1b_hit && valid_reg[p1b_line] && !chg_vec[p1b_line] |->
      (shadow_start[p1b_line] == p1b_start_reg) && (shadow_ctx[p1b_line] == p1b_ctx_reg) &&
      (shadow_path[p1b_line] == p1b_path));

  logic names_ok;

  always_comb begin
    logic [SET_W-1:0] set;
    int same_start;
    set        = data_line[`LFE_TC_LINE_W-1:`LFE_TC_WAY_W];
    names_ok   = 1'b1;
    same_start = 0;
    for (int way = 0; way < WAYS; way++) begin
      logic [`LFE_TC_LINE_W-1:0] line;
      line = {set, way[`LFE_TC_WAY_W-1:0]};
      if (valid_reg[line] && (line != data_line) &&
          (shadow_start[line] == write_line[`LFE_TFL_NAME_LSB+:PC_W]) &&
          (shadow_ctx[line] == write_line[`LFE_TFL_CTX_LSB+:`LFE_CTX_W])) begin
        same_start++;
        names_ok &= shadow_path[line] != write_line[`LFE_TFL_NAME_LSB+PC_W+:`LFE_TC_PATH_W];
      end
    end
    names_ok &= same_start <= 1;
  end

  a_names_unique :
  assert property (@(posedge clk) disable iff (!live) data_commit |-> names_ok);

  // FETCH READ
  logic [`LFE_TC_LINE_W-1:0] rd_line_reg;

  always_ff @(posedge clk) begin
    if (rd_valid) rd_line_reg <= {rd_set, rd_way};
  end

  a_read_ok_valid :
  assert property (@(posedge clk) disable iff (!live) rd_ok |-> $past(
      rst_n && rd_valid
  ) && valid_reg[rd_line_reg]);

  logic [`LFE_TC_LINE_W-1:0] rdb_line_reg;

  always_ff @(posedge clk) begin
    if (rdb_valid) rdb_line_reg <= {rdb_set, rdb_way};
  end

  a_readb_ok_valid :
  assert property (@(posedge clk) disable iff (!live)
      rdb_ok |-> $past(rst_n && rdb_valid) && valid_reg[rdb_line_reg]);

  // A line reads out only while no source that its data write recorded has been killed and no
  // clear has come since that write. A kill in the read's data cycle itself does not count.
  logic [ LINES-1:0] fresh_reg;
  logic [SRCS_W-1:0] written_src[LINES];

  always_ff @(posedge clk) begin
    if (data_commit) written_src[data_line] <= write_line[`LFE_TFL_SRC_LSB+:SRCS_W];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg <= '0;
    end else begin
      for (int line = 0; line < LINES; line++) begin
        logic hit;
        hit = 1'b0;
        for (int src = 0; src < SRCS; src++) begin
          logic [SRC_W-1:0] rec;
          rec = written_src[line][src*SRC_W+:SRC_W];
          if (rec[0] && rec[1+:IC_SET_W] == kill_set && rec[1+IC_SET_W+:IC_WAY_W] == kill_way)
            hit = 1'b1;
        end
        if (clear_now || (kill_valid && hit)) fresh_reg[line] <= 1'b0;
      end
      if (data_commit) fresh_reg[data_line] <= 1'b1;
    end
  end

  a_read_fresh :
  assert property (@(posedge clk) disable iff (!live) rd_ok |-> fresh_reg[rd_line_reg])
  else $error("trace line read out after a kill of its source or a clear");

  a_readb_fresh :
  assert property (@(posedge clk) disable iff (!live) rdb_ok |-> fresh_reg[rdb_line_reg])
  else $error("trace line read out of the second copy after a kill of its source or a clear");

  // REPLACEMENT TOUCHES
  // The replacement tree is touched only in the cycle after a hit's first P1 cycle, so a reset
  // leaves no touch pending.
  a_touch_after_hit :
  assert property (@(posedge clk) disable iff (!live)
      touch_valid_reg |-> $past(rst_n) && $past(p1_first && p1_hit))
  else $error("replacement tree touched without a hit in the cycle before");

  a_touchb_after_hit :
  assert property (@(posedge clk) disable iff (!live)
      touchb_valid_reg |-> $past(rst_n) && $past(p1b_first && p1b_hit))
  else $error("replacement tree touched without a second-lookup hit in the cycle before");

  // SOURCES VALID IN THE I-CACHE
  // Every location recorded by a valid line, or by the write in progress, holds a valid
  // I-cache line.
  logic sources_ok;

  always_comb begin
    sources_ok = 1'b1;
    for (int line = 0; line < LINES; line++) begin
      for (int src = 0; src < SRCS; src++) begin
        logic [SRC_W-1:0] rec;
        rec = src_reg[line*SRCS_W+src*SRC_W+:SRC_W];
        if (valid_reg[line] && rec[0])
          sources_ok &= ic_valid[{rec[1+:IC_SET_W], rec[1+IC_SET_W+:IC_WAY_W]}];
      end
    end
    for (int src = 0; src < SRCS; src++) begin
      logic [SRC_W-1:0] rec;
      rec = write_line[`LFE_TFL_SRC_LSB+src*SRC_W+:SRC_W];
      if ((write_state != 2'd0) && rec[0]) begin
        sources_ok &= ic_valid[{rec[1+:IC_SET_W], rec[1+IC_SET_W+:IC_WAY_W]}];
      end
    end
  end

  a_sources_valid :
  assert property (@(posedge clk) disable iff (!live) sources_ok);

  // COVER
  c_partial :
  cover property (@(posedge clk) disable iff (!live) p1_first_reg && p1_partial);
  c_two_paths :
  cover property (@(posedge clk) disable iff (!live) p0_fresh && ($countones(p0_match) == 2));
  c_miss_run :
  cover property (@(posedge clk) disable iff (!live)
      p0_fresh && (p0_match != '0) && (p0_pick == '0));
  c_prio_restart :
  cover property (@(posedge clk) disable iff (!live) lk_prio && lk_valid && write_state == 2'd1);

  c_self_pair :
  cover property (@(posedge clk) disable iff (!live)
      p1_hit && p1b_hit && (p1_line == p1b_line));
  c_two_reads_one_line :
  cover property (@(posedge clk) disable iff (!live)
      rd_valid && rdb_valid && ({rd_set, rd_way} == {rdb_set, rdb_way}));
  c_write_beside_two_lookups :
  cover property (@(posedge clk) disable iff (!live) lk_valid && lkb_valid && tag_we);

  c_write_beside_lookup :
  cover property (@(posedge clk) disable iff (!live) lk_valid && tag_we);
  c_hold_read :
  cover property (@(posedge clk) disable iff (!live)
      (hold_state_reg >= 2'd2) && rd_valid && (write_state == 2'd1));
  c_abort :
  cover property (@(posedge clk) disable iff (!live) wr_abort);
  c_stale_in_p1 :
  cover property (@(posedge clk) disable iff (!live)
      p1_hit && !p1_first_reg && chg_vec[p1_line] && $past(
      rst_n && !adv
  ));

endmodule
