// Trace fill unit: cuts the decoded I-cache stream into trace lines for the trace cache.
`include "lfe_defs.vh"

module lfe_tfill #(
    parameter integer QUEUE_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                  tc_disable,
    input wire                  fence_clear,
    input wire [`LFE_CTX_W-1:0] ctx,

    // decoded group entering the micro-op queue
    input wire [`LFE_LANES-1:0] fl_valid,
    // Only the fields that a trace line records are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`LFE_LANES*`LFE_UOP_W-1:0] fl_uop,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire fl_src_valid,
    input wire [`LFE_IC_SET_W-1:0] fl_src_set,
    input wire [`LFE_IC_WAY_W-1:0] fl_src_way,
    input wire fl_unfit,
    input wire fl_gap,

    // trace blocks entering the micro-op queue, the second behind the first
    input wire                      tr_valid,
    input wire [`LFE_FTQ_IDX_W-1:0] tr_idx,
    input wire                      tr2_valid,
    input wire [`LFE_FTQ_IDX_W-1:0] tr2_idx,

    // repairs
    input wire                      rep_valid,
    input wire                      rep_none,
    input wire [`LFE_FTQ_IDX_W-1:0] rep_idx,
    input wire [   `LFE_SLOT_W-1:0] rep_slot,
    // Branch, After and At all drop a line that holds the named slot, so the kind is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                      rep_at,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                      be_flush,

    // I-cache kill broadcast
    input wire                     kill_valid,
    input wire [`LFE_IC_SET_W-1:0] kill_set,
    input wire [`LFE_IC_WAY_W-1:0] kill_way,

    // trace-cache write
    output wire                  wr_valid,
    input  wire                  wr_ready,
    output wire [`LFE_TFL_W-1:0] wr_line,
    input  wire                  wr_abort,

    output wire drop_event
);

  // WIDTHS
  localparam integer LANES = `LFE_LANES;
  localparam integer UOP_W = `LFE_UOP_W;
  localparam integer PC_W = `LFE_VA_W - 1;  // VA[63:1]
  localparam integer IDX_W = `LFE_FTQ_IDX_W;
  localparam integer ENTRIES = `LFE_FTQ_DEPTH;
  localparam integer SLOT_W = `LFE_SLOT_W;
  localparam integer INSTR_W = `LFE_INSTR_W;
  localparam integer IMM_W = `LFE_IMM_W;
  localparam integer XFER_W = `LFE_XFER_W;
  localparam integer CTX_W = `LFE_CTX_W;
  localparam integer SET_W = `LFE_IC_SET_W;
  localparam integer WAY_W = `LFE_IC_WAY_W;
  localparam integer UOPS = `LFE_TC_UOPS;
  localparam integer XRECS = `LFE_XRECS;
  localparam integer SRCS = `LFE_TC_SRCS;
  localparam integer LEN_W = `LFE_TC_LEN_W;
  localparam integer POS_W = `LFE_TC_SLOT_W;
  localparam integer PATH_W = `LFE_TC_PATH_W;
  localparam integer TCU_W = `LFE_TCU_W;
  localparam integer TXR_W = `LFE_TXR_W;
  localparam integer SRC_W = `LFE_TC_SRC_W;
  localparam integer TFL_W = `LFE_TFL_W;
  localparam integer SRC_SET_LSB = 1;
  localparam integer SRC_WAY_LSB = SRC_SET_LSB + SET_W;
  localparam integer CNT_W = 4;  // lane and micro-op counts, 0 to 8
  localparam integer NUM_W = 2;  // transfers, conditionals or sources of a line, 0 to 3
  localparam integer DIRS = XRECS;  // one outcome per conditional
  localparam integer PATH_DIRS_W = PATH_W - NUM_W;  // outcomes named by the path
  localparam integer HELD_CASES = 4;  // transfers an open line can hold, 0 to 3

  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0] LINE_UOPS = UOPS[CNT_W-1:0];
  localparam [NUM_W-1:0] NUM_ONE = {{(NUM_W - 1) {1'b0}}, 1'b1};
  localparam [NUM_W-1:0] SRC_ROOM = SRCS[NUM_W-1:0];
  localparam [NUM_W-1:0] PATH_TWO = 2'd2;

  function src_is;
    input [SRC_W-1:0] src;
    input [SET_W-1:0] set;
    input [WAY_W-1:0] way;
    begin
      src_is = src[0] && (src[SRC_SET_LSB+:SET_W] == set) && (src[SRC_WAY_LSB+:WAY_W] == way);
    end
  endfunction

  wire clear = fence_clear || tc_disable;

  // The group in the scan during be_flush entered the queue too late to be named by the
  // redirect, so it is dropped. No line is queued in that cycle or the next, and the repair in
  // the next cycle decides whether the open line is dropped.
  reg be_rep_reg;  // rep_valid in this cycle is the back-end repair
  wire hold = be_flush || be_rep_reg;

  // GROUP REGISTER
  // The decoded group arrives late in F3, so it is registered before the lane scan. A group
  // in F3 during be_flush never enters the micro-op queue and is not taken.
  reg [LANES-1:0] grp_valid_reg;
  reg grp_fit_reg;  // installed source, not unfit, not killed
  reg grp_gap_reg;
  reg [SET_W-1:0] grp_set_reg;
  reg [WAY_W-1:0] grp_way_reg;
  reg [PC_W-1:0] grp_pc_reg[0:LANES-1];
  reg [IDX_W-1:0] grp_idx_reg[0:LANES-1];
  reg [SLOT_W-1:0] grp_slot_reg[0:LANES-1];
  reg [INSTR_W-1:0] grp_instr_reg[0:LANES-1];
  reg [PC_W-1:0] grp_next_reg[0:LANES-1];  // predicted next PC
  reg [XFER_W-1:0] grp_kind_reg[0:LANES-1];
  reg [PC_W-1:0] grp_target_reg[0:LANES-1];
  reg [PC_W-1:0] grp_fall_reg[0:LANES-1];
  reg [PC_W-1:0] fl_target[0:LANES-1];  // lane addresses of the arriving group
  wire [PC_W-1:0] fl_fall[0:LANES-1];
  reg [LANES-1:0] grp_rvc_reg;
  reg [LANES-1:0] grp_taken_reg;
  reg [LANES-1:0] grp_exc_reg;
  reg [CNT_W-1:0] grp_xfer_pre_reg[0:LANES];  // transfers in the lanes below
  reg [CNT_W-1:0] grp_cond_pre_reg[0:LANES];
  reg [LANES-1:0] grp_old_end_reg[0:HELD_CASES-1];  // lanes that end an open line
  reg [LANES-1:0] grp_old_before_reg[0:HELD_CASES-1];  // a lane below ends it
  reg [LANES-1:0] grp_new_span_reg[0:LANES-1];  // lanes a new line from each start scans
  reg [LANES-1:0] grp_new_end_reg[0:LANES-1];  // lane that ends it

  // GROUP PLAN
  // The line rules read only the transfer kinds of the group, so every case that the scan can
  // meet is worked out here and registered with the group: the counts below each lane, the
  // lanes that end an open line already holding 0 to 3 transfers, and the lanes that a new
  // line scans from each start. The scan then only picks among them.
  reg [CNT_W-1:0] fl_xfer_pre[0:LANES];
  reg [CNT_W-1:0] fl_cond_pre[0:LANES];
  reg [LANES-1:0] fl_old_end[0:HELD_CASES-1];
  reg [LANES-1:0] fl_old_before[0:HELD_CASES-1];
  reg [LANES-1:0] fl_new_span[0:LANES-1];
  reg [LANES-1:0] fl_new_end[0:LANES-1];

  // Set bits of a lane mask, as flags for at least one, two and three, summed in a tree.
  function [2:0] at_least;
    input [LANES-1:0] bits;
    reg [LANES-1:0] one;
    reg [LANES-1:0] two;
    reg [LANES-1:0] three;
    integer span;
    integer i;
    begin
      one   = bits;
      two   = {LANES{1'b0}};
      three = {LANES{1'b0}};
      for (span = 1; span < LANES; span = span + span) begin
        for (i = 0; i + span < LANES; i = i + span + span) begin
          three[i] = three[i] || three[i+span] || (two[i] && one[i+span]) ||
              (one[i] && two[i+span]);
          two[i] = two[i] || two[i+span] || (one[i] && one[i+span]);
          one[i] = one[i] || one[i+span];
        end
      end
      at_least = {three[0], two[0], one[0]};
    end
  endfunction

  always @* begin : group_plan
    integer k;
    integer s;
    integer h;
    reg [XFER_W-1:0] kind;
    reg [LANES-1:0] xfer;
    reg [LANES-1:0] ends;
    reg [LANES-1:0] upto;  // lanes 0 to k
    reg [LANES-1:0] from;  // lanes s to k
    reg [3:0] held_at_least;  // at least 0 to 3 transfers up to lane k
    reg [2:0] new_tally;
    reg ended;

    fl_xfer_pre[0] = {CNT_W{1'b0}};
    fl_cond_pre[0] = {CNT_W{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      kind = fl_uop[k*UOP_W+`LFE_UOP_XFER_LSB+:XFER_W];
      xfer[k] = kind != `LFE_XFER_NONE;
      ends[k] = kind[2];  // JALR, ICALL, RET, CORET
      fl_xfer_pre[k+1] = fl_xfer_pre[k] + {{(CNT_W - 1) {1'b0}}, xfer[k]};
      fl_cond_pre[k+1] = fl_cond_pre[k] + {{(CNT_W - 1) {1'b0}}, kind == `LFE_XFER_COND};
    end

    // An open line holding h transfers ends at the lane that brings it to three.
    for (k = 0; k < LANES; k = k + 1) begin
      upto = {LANES{1'b1}} >> (LANES - 1 - k);
      held_at_least = {at_least(xfer & upto), 1'b1};
      for (h = 0; h < HELD_CASES; h = h + 1) begin
        fl_old_end[h][k] = ends[k] || held_at_least[XRECS-h];
      end
    end
    for (h = 0; h < HELD_CASES; h = h + 1) begin
      ended = 1'b0;
      for (k = 0; k < LANES; k = k + 1) begin
        fl_old_before[h][k] = ended;
        ended = ended || fl_old_end[h][k];
      end
    end

    for (s = 0; s < LANES; s = s + 1) begin
      ended = 1'b0;
      for (k = 0; k < LANES; k = k + 1) begin
        from = ({LANES{1'b1}} >> (LANES - 1 - k)) & ({LANES{1'b1}} << s);
        new_tally = at_least(xfer & from);
        fl_new_span[s][k] = (k >= s) && !ended;
        fl_new_end[s][k] = fl_new_span[s][k] &&
            ((k + 1 - s >= UOPS) || new_tally[XRECS-1] || ends[k]);
        ended = ended || fl_new_end[s][k];
      end
    end
  end

  wire fl_kill = kill_valid && (fl_src_set == kill_set) && (fl_src_way == kill_way);

  always @(posedge clk) begin
    if (!rst_n) begin
      grp_valid_reg <= {LANES{1'b0}};
      grp_fit_reg   <= 1'b0;
      grp_gap_reg   <= 1'b0;
    end else begin
      grp_valid_reg <= be_flush ? {LANES{1'b0}} : fl_valid;
      grp_fit_reg   <= fl_src_valid && !fl_unfit && !fl_kill && !clear;
      grp_gap_reg   <= fl_gap;
    end
  end

  always @(posedge clk) begin : grp_payload
    integer l;
    integer base;
    if (fl_valid[0]) begin
      grp_set_reg <= fl_src_set;
      grp_way_reg <= fl_src_way;
      for (l = 0; l < LANES; l = l + 1) begin
        base = l * UOP_W;
        grp_pc_reg[l]     <= fl_uop[base+`LFE_PDI_PC_LSB+1+:PC_W];
        grp_idx_reg[l]    <= fl_uop[base+`LFE_PDI_FTQ_LSB+:IDX_W];
        grp_slot_reg[l]   <= fl_uop[base+`LFE_PDI_SLOT_LSB+:SLOT_W];
        grp_instr_reg[l]  <= fl_uop[base+`LFE_PDI_INSTR_LSB+:INSTR_W];
        grp_rvc_reg[l]    <= fl_uop[base+`LFE_PDI_RVC_BIT];
        grp_taken_reg[l]  <= fl_uop[base+`LFE_PDI_PTAKEN_BIT];
        grp_next_reg[l]   <= fl_uop[base+`LFE_PDI_PTARGET_LSB+1+:PC_W];
        grp_exc_reg[l]    <= fl_uop[base+`LFE_PDI_EXC_LSB+:`LFE_EXC_W] != `LFE_EXC_NONE;
        grp_kind_reg[l]   <= fl_uop[base+`LFE_UOP_XFER_LSB+:XFER_W];
        grp_target_reg[l] <= fl_target[l];
        grp_fall_reg[l]   <= fl_fall[l];
      end
      for (l = 0; l <= LANES; l = l + 1) begin
        grp_xfer_pre_reg[l] <= fl_xfer_pre[l];
        grp_cond_pre_reg[l] <= fl_cond_pre[l];
      end
      for (l = 0; l < HELD_CASES; l = l + 1) begin
        grp_old_end_reg[l]    <= fl_old_end[l];
        grp_old_before_reg[l] <= fl_old_before[l];
      end
      for (l = 0; l < LANES; l = l + 1) begin
        grp_new_span_reg[l] <= fl_new_span[l];
        grp_new_end_reg[l]  <= fl_new_end[l];
      end
    end
  end

  // LANE RECORDS
  // Every lane forms its stored micro-op and its transfer record in parallel with the scan.
  wire [TCU_W-1:0] lane_tcu[0:LANES-1];
  wire [TXR_W-1:0] lane_txr[0:LANES-1];  // slot left zero
  wire [LANES-1:0] lane_xfer;
  wire [LANES-1:0] lane_cond;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : gen_lane
      lfe_tfill_lane u_lane (
          .pc    (grp_pc_reg[lane]),
          .instr (grp_instr_reg[lane]),
          .rvc   (grp_rvc_reg[lane]),
          .taken (grp_taken_reg[lane]),
          .kind  (grp_kind_reg[lane]),
          .target(grp_target_reg[lane]),
          .fall  (grp_fall_reg[lane]),
          .tcu   (lane_tcu[lane]),
          .txr   (lane_txr[lane]),
          .xfer  (lane_xfer[lane]),
          .cond  (lane_cond[lane])
      );
    end
  endgenerate

  // OPEN LINE
  reg line_valid_reg;
  reg line_done_reg;  // ended by a rule, written in the next cycle
  reg [CNT_W-1:0] line_count_reg;
  reg [NUM_W-1:0] line_xfers_reg;
  reg [NUM_W-1:0] line_conds_reg;
  reg [DIRS-1:0] line_dirs_reg;  // outcome of each conditional, first in bit 0
  reg line_last_cond_reg;  // last micro-op is a conditional
  reg [PC_W-1:0] line_start_reg;
  reg [PC_W-1:0] line_fall_reg;  // after the last micro-op
  reg [CTX_W-1:0] line_ctx_reg;
  reg [IDX_W-1:0] line_idx_reg;  // FTQ index and slot of the last micro-op
  reg [SLOT_W-1:0] line_slot_reg;
  reg [ENTRIES-1:0] line_entry_reg;  // FTQ entries the line holds micro-ops of
  reg [NUM_W-1:0] line_srcs_reg;
  reg [SRC_W-1:0] line_src_reg[0:SRCS-1];
  reg [TCU_W-1:0] line_uop_reg[0:UOPS-1];
  reg [TXR_W-1:0] line_txr_reg[0:XRECS-1];

  // STREAM CHAIN
  // The last micro-op of the stream went into a line, and a micro-op at its predicted next PC
  // may carry on from it.
  reg chain_valid_reg;
  reg [PC_W-1:0] chain_next_reg;

  reg rep_drop_reg;  // the back-end repair named a point at or before the last micro-op

  // LINE FATE
  // The scan works from registers only. Kills, the context, clears and the repair act on its
  // result, so a line dropped in the cycle of a group loses the lanes it would have taken.
  wire grp_any = grp_valid_reg[0];
  wire grp_seen = grp_any && !hold && !clear;
  wire grp_kill = kill_valid && (grp_set_reg == kill_set) && (grp_way_reg == kill_way);
  wire grp_use = grp_seen && grp_fit_reg && !grp_kill;

  reg line_kill;
  reg src_hit;

  always @* begin : src_match
    integer s;
    line_kill = 1'b0;
    src_hit   = 1'b0;
    for (s = 0; s < SRCS; s = s + 1) begin
      line_kill = line_kill || src_is(line_src_reg[s], kill_set, kill_way);
      src_hit   = src_hit || src_is(line_src_reg[s], grp_set_reg, grp_way_reg);
    end
    line_kill = line_kill && kill_valid;
  end

  // TRACE DELIVERIES
  // Entries delivered from the trace cache after the last micro-op taken into the line. No
  // group joins the line after one of them, so the set only grows until the line is reloaded.
  // An index in the set names the newest entry of that index, which lies after the line.
  reg               trace_valid_reg;
  reg [  IDX_W-1:0] trace_idx_reg;
  reg               trace2_valid_reg;
  reg [  IDX_W-1:0] trace2_idx_reg;
  reg [ENTRIES-1:0] trace_after_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      trace_valid_reg  <= 1'b0;
      trace2_valid_reg <= 1'b0;
    end else begin
      trace_valid_reg  <= tr_valid && !be_flush;
      trace2_valid_reg <= tr2_valid && !be_flush;
    end
  end

  always @(posedge clk) begin
    if (tr_valid) trace_idx_reg <= tr_idx;
    if (tr2_valid) trace2_idx_reg <= tr2_idx;
  end

  reg [ENTRIES-1:0] trace_entry;

  always @* begin : trace_entry_decode
    integer e;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      trace_entry[e] = (trace_valid_reg && (trace_idx_reg == e[IDX_W-1:0])) ||
          (trace2_valid_reg && (trace2_idx_reg == e[IDX_W-1:0]));
    end
  end

  reg rep_traced;
  reg dec_traced;

  // A back-end repair names a micro-op delivered before the group in the scan. A later slot of
  // the last micro-op's entry and an entry delivered from the trace cache after the line lie
  // after it. Every other entry is taken as older and drops the line.
  wire rep_keep = !rep_none &&
      (((rep_idx == line_idx_reg) && (rep_slot > line_slot_reg)) || rep_traced);

  always @(posedge clk) begin
    if (!rst_n) rep_drop_reg <= 1'b0;
    else rep_drop_reg <= rep_valid && be_rep_reg && !rep_keep;
  end

  // DECODE AND TRACE REPAIRS
  // These name the youngest micro-op delivered so far, or a younger one, so an entry the line
  // does not hold lies after it. The repair is registered and compared in the next cycle with
  // the line as the scan of the repair cycle left it. A line queued in the repair cycle or
  // ended inside its own group is kept, because it ends at or before the named micro-op.
  reg dec_rep_reg;  // decode or trace repair in the last cycle
  reg dec_none_reg;
  reg [IDX_W-1:0] dec_idx_reg;
  reg [SLOT_W-1:0] dec_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) dec_rep_reg <= 1'b0;
    else dec_rep_reg <= rep_valid && !be_rep_reg;
  end

  always @(posedge clk) begin
    if (rep_valid) begin
      dec_none_reg <= rep_none;
      dec_idx_reg  <= rep_idx;
      dec_slot_reg <= rep_slot;
    end
  end

  reg dec_in_line;

  always @* begin : dec_entry
    integer e;
    dec_in_line = 1'b0;
    rep_traced  = 1'b0;
    dec_traced  = 1'b0;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (line_entry_reg[e] && (dec_idx_reg == e[IDX_W-1:0])) dec_in_line = 1'b1;
      if (trace_after_reg[e] && (rep_idx == e[IDX_W-1:0])) rep_traced = 1'b1;
      if (trace_after_reg[e] && (dec_idx_reg == e[IDX_W-1:0])) dec_traced = 1'b1;
    end
  end

  wire dec_after = ((dec_idx_reg == line_idx_reg) && (dec_slot_reg > line_slot_reg)) ||
      dec_traced;
  wire dec_drop = dec_rep_reg && !line_done_reg && (dec_none_reg || (dec_in_line && !dec_after));

  wire ctx_mix = !line_done_reg && grp_seen && (ctx != line_ctx_reg);
  wire line_drop = line_valid_reg && (clear || line_kill || rep_drop_reg || dec_drop || ctx_mix);
  wire line_keep = line_valid_reg && !line_drop;

  wire grp_follows = chain_valid_reg && !grp_gap_reg && (grp_pc_reg[0] == chain_next_reg);
  wire old_ok = line_valid_reg && !line_done_reg && grp_any && grp_fit_reg && grp_follows &&
      (src_hit || (line_srcs_reg != SRC_ROOM));
  wire new_ok = grp_any && grp_fit_reg && ((grp_slot_reg[0] == {SLOT_W{1'b0}}) || grp_follows);

  // LANE SCAN
  // The open line takes lanes from lane 0 until a rule ends it. A new line starts at lane 0
  // when the open line cannot take it, or right after the lane that ended the open line.
  // When the new line also ends inside the group, the lanes after it start no line.
  // The rules come from the group plan, picked by the open line's transfer count, so no
  // count is added in this cycle.
  reg [LANES-1:0] lane_ok;  // valid, and no exception up to here
  reg [LANES-1:0] full_at;  // the open line is full after this lane
  reg [LANES-1:0] full_before;

  always @* begin : lane_limits
    integer k;
    reg run;
    reg full;
    reg [CNT_W-1:0] old_len;
    run  = 1'b1;
    full = 1'b0;
    for (k = 0; k < LANES; k = k + 1) begin
      run = run && grp_valid_reg[k] && !grp_exc_reg[k];
      lane_ok[k] = run;
      old_len = line_count_reg + k[CNT_W-1:0] + CNT_ONE;
      full_before[k] = full;
      full_at[k] = old_len >= LINE_UOPS;
      full = full || full_at[k];
    end
  end

  wire [LANES-1:0] old_rule = full_at | grp_old_end_reg[line_xfers_reg];
  wire [LANES-1:0] old_stop = full_before | grp_old_before_reg[line_xfers_reg];
  wire [LANES-1:0] scan_old = lane_ok & ~old_stop & {LANES{old_ok}};
  wire [LANES-1:0] old_end_at = scan_old & old_rule;
  wire [LANES-1:0] new_first = old_ok ? {old_end_at[LANES-2:0], 1'b0} :
      {{(LANES - 1) {1'b0}}, new_ok};

  wire old_ended = |old_end_at;
  wire exc_cut = |(grp_valid_reg & ~lane_ok);  // exception lane
  wire old_cut = old_ok && !old_ended && exc_cut;
  wire old_close = line_keep && !hold && (line_done_reg || (grp_seen && (!old_ok || !grp_use ||
      old_ended || old_cut)));
  wire [LANES-1:0] take_old = scan_old & {LANES{grp_use && line_keep}};
  wire start_new = grp_use && |(new_first & lane_ok);

  // The line register takes the group's lanes even when a kill or a repair drops the line or
  // the group in this cycle, because the line is then invalid in the next cycle and its payload
  // is not read. This keeps the late kill compares off the wide load. The queued line still
  // takes only the lanes that the line keeps.
  wire grp_load = grp_seen && grp_fit_reg;
  wire [LANES-1:0] take_line = scan_old & {LANES{grp_load}};
  wire start_load = grp_load && |(new_first & lane_ok);
  wire [LANES-1:0] old_last_at = take_old & ~(take_old >> 1);
  wire [LANES-1:0] grp_last_at = grp_valid_reg & ~(grp_valid_reg >> 1);

  // OPEN LINE WITH ITS NEW LANES
  reg [TCU_W-1:0] old_uop[0:UOPS-1];
  reg [TXR_W-1:0] old_txr[0:XRECS-1];
  reg [TCU_W-1:0] load_uop[0:UOPS-1];  // as the line register takes them
  reg [TXR_W-1:0] load_txr[0:XRECS-1];
  reg [SRC_W-1:0] old_src[0:SRCS-1];
  reg [CNT_W-1:0] old_count;
  reg [NUM_W-1:0] old_xfers;
  reg [NUM_W-1:0] old_conds;
  reg [NUM_W-1:0] old_srcs;
  reg [DIRS-1:0] old_dirs;
  reg old_last_cond;
  reg [PC_W-1:0] old_fall;
  reg [IDX_W-1:0] old_idx;
  reg [SLOT_W-1:0] old_slot;

  // A slot or record is filled from the lane that the open line's counts place there, and
  // only whether that lane is taken arrives late.
  always @* begin : merge_old
    integer u;
    integer x;
    integer k;
    reg hit;
    reg load_hit;
    reg [TCU_W-1:0] tcu_acc;
    reg [TXR_W-1:0] txr_acc;
    reg [CNT_W-1:0] pos;
    reg [CNT_W-1:0] count_add;
    reg [CNT_W-1:0] xfer_add;
    reg [CNT_W-1:0] cond_add;
    reg take_any;
    reg last_cond;
    reg [PC_W-1:0] last_fall;
    reg [IDX_W-1:0] last_idx;
    reg [SLOT_W-1:0] last_slot;
    reg add_src;

    take_any = |take_old;

    for (u = 0; u < UOPS; u = u + 1) begin
      hit = 1'b0;
      load_hit = 1'b0;
      tcu_acc = {TCU_W{1'b0}};
      for (k = 0; k < LANES; k = k + 1) begin
        pos = line_count_reg + k[CNT_W-1:0];
        if (pos == u[CNT_W-1:0]) begin
          hit = hit || take_old[k];
          load_hit = load_hit || take_line[k];
          tcu_acc = tcu_acc | lane_tcu[k];
        end
      end
      old_uop[u]  = hit ? tcu_acc : line_uop_reg[u];
      load_uop[u] = load_hit ? tcu_acc : line_uop_reg[u];
    end

    for (x = 0; x < XRECS; x = x + 1) begin
      hit = 1'b0;
      load_hit = 1'b0;
      txr_acc = {TXR_W{1'b0}};
      for (k = 0; k < LANES; k = k + 1) begin
        pos = line_count_reg + k[CNT_W-1:0];
        if (lane_xfer[k] &&
            ({{(CNT_W - NUM_W) {1'b0}}, line_xfers_reg} + grp_xfer_pre_reg[k] == x[CNT_W-1:0]))
        begin
          hit = hit || take_old[k];
          load_hit = load_hit || take_line[k];
          txr_acc = txr_acc | lane_txr[k];
          txr_acc[`LFE_TXR_SLOT_LSB+:POS_W] = txr_acc[`LFE_TXR_SLOT_LSB+:POS_W] | pos[POS_W-1:0];
        end
      end
      old_txr[x]  = hit ? txr_acc : line_txr_reg[x];
      load_txr[x] = load_hit ? txr_acc : line_txr_reg[x];
    end

    old_dirs = line_dirs_reg;
    for (k = 0; k < LANES; k = k + 1) begin
      for (x = 0; x < DIRS; x = x + 1) begin
        if (take_old[k] && lane_cond[k] && grp_taken_reg[k] &&
            ({{(CNT_W - NUM_W) {1'b0}}, line_conds_reg} + grp_cond_pre_reg[k] == x[CNT_W-1:0]))
        begin
          old_dirs[x] = 1'b1;
        end
      end
    end

    // last lane taken
    count_add = {CNT_W{1'b0}};
    xfer_add  = {CNT_W{1'b0}};
    cond_add  = {CNT_W{1'b0}};
    last_cond = 1'b0;
    last_fall = {PC_W{1'b0}};
    last_idx  = {IDX_W{1'b0}};
    last_slot = {SLOT_W{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      if (old_last_at[k]) begin
        count_add = count_add | (k[CNT_W-1:0] + CNT_ONE);
        xfer_add  = xfer_add | grp_xfer_pre_reg[k+1];
        cond_add  = cond_add | grp_cond_pre_reg[k+1];
        last_cond = last_cond | lane_cond[k];
        last_fall = last_fall | grp_fall_reg[k];
        last_idx  = last_idx | grp_idx_reg[k];
        last_slot = last_slot | grp_slot_reg[k];
      end
    end
    old_last_cond = take_any ? last_cond : line_last_cond_reg;
    old_fall = take_any ? last_fall : line_fall_reg;
    old_idx = take_any ? last_idx : line_idx_reg;
    old_slot = take_any ? last_slot : line_slot_reg;
    old_count = line_count_reg + count_add;
    old_xfers = line_xfers_reg + xfer_add[NUM_W-1:0];
    old_conds = line_conds_reg + cond_add[NUM_W-1:0];

    // a group from a new I-cache line adds its source
    add_src = take_any && !src_hit;
    old_srcs = line_srcs_reg + (add_src ? NUM_ONE : {NUM_W{1'b0}});
    for (x = 0; x < SRCS; x = x + 1) begin
      old_src[x] = line_src_reg[x];
      if (add_src && (line_srcs_reg == x[NUM_W-1:0])) begin
        old_src[x] = {grp_way_reg, grp_set_reg, 1'b1};
      end
    end
  end

  // NEW LINE FROM EACH START
  reg [LANES-1:0] from_take[0:LANES-1];  // lanes that a new line from this start takes
  reg [LANES-1:0] from_last[0:LANES-1];
  reg [LANES-1:0] from_ended;
  reg [LANES-1:0] from_last_cond;
  reg [LANES-1:0] from_xrec[0:LANES*XRECS-1];  // lane of each transfer record
  reg [POS_W-1:0] from_xrec_pos[0:LANES*XRECS-1];
  reg [DIRS-1:0] from_dirs[0:LANES-1];
  reg [CNT_W-1:0] from_count[0:LANES-1];
  reg [NUM_W-1:0] from_xfers[0:LANES-1];
  reg [NUM_W-1:0] from_conds[0:LANES-1];

  always @* begin : new_starts
    integer s;
    integer x;
    integer k;
    reg [LANES-1:0] take;
    reg [CNT_W-1:0] pos;
    reg [CNT_W-1:0] xfer_num;
    reg [CNT_W-1:0] cond_num;
    reg [CNT_W-1:0] count_acc;
    reg [CNT_W-1:0] xfer_acc;
    reg [CNT_W-1:0] cond_acc;

    for (s = 0; s < LANES; s = s + 1) begin
      take = grp_new_span_reg[s] & lane_ok;
      from_take[s] = take;
      from_last[s] = take & ~(take >> 1);
      from_ended[s] = |(grp_new_end_reg[s] & lane_ok);
      from_last_cond[s] = |(from_last[s] & lane_cond);
      from_dirs[s] = {DIRS{1'b0}};
      for (x = 0; x < XRECS; x = x + 1) begin
        from_xrec[s*XRECS+x] = {LANES{1'b0}};
        from_xrec_pos[s*XRECS+x] = {POS_W{1'b0}};
      end

      count_acc = {CNT_W{1'b0}};
      xfer_acc  = {CNT_W{1'b0}};
      cond_acc  = {CNT_W{1'b0}};
      for (k = s; k < LANES; k = k + 1) begin
        pos = k[CNT_W-1:0] - s[CNT_W-1:0];
        xfer_num = grp_xfer_pre_reg[k] - grp_xfer_pre_reg[s];
        cond_num = grp_cond_pre_reg[k] - grp_cond_pre_reg[s];
        for (x = 0; x < XRECS; x = x + 1) begin
          if (take[k] && lane_xfer[k] && (xfer_num == x[CNT_W-1:0])) begin
            from_xrec[s*XRECS+x][k]  = 1'b1;
            from_xrec_pos[s*XRECS+x] = from_xrec_pos[s*XRECS+x] | pos[POS_W-1:0];
          end
        end
        for (x = 0; x < DIRS; x = x + 1) begin
          if (take[k] && lane_cond[k] && grp_taken_reg[k] && (cond_num == x[CNT_W-1:0])) begin
            from_dirs[s][x] = 1'b1;
          end
        end
        if (from_last[s][k]) begin
          count_acc = count_acc | (pos + CNT_ONE);
          xfer_acc  = xfer_acc | (grp_xfer_pre_reg[k+1] - grp_xfer_pre_reg[s]);
          cond_acc  = cond_acc | (grp_cond_pre_reg[k+1] - grp_cond_pre_reg[s]);
        end
      end
      from_count[s] = count_acc;
      from_xfers[s] = xfer_acc[NUM_W-1:0];
      from_conds[s] = cond_acc[NUM_W-1:0];
    end
  end

  // NEW LINE
  // The first lane of the new line picks among the starts above.
  reg [TCU_W-1:0] new_uop[0:UOPS-1];
  reg [TXR_W-1:0] new_txr[0:XRECS-1];
  reg [LANES-1:0] take_new;
  reg [LANES-1:0] new_last_at;
  reg new_ended;
  reg [CNT_W-1:0] new_count;
  reg [NUM_W-1:0] new_xfers;
  reg [NUM_W-1:0] new_conds;
  reg [DIRS-1:0] new_dirs;
  reg new_last_cond;
  reg [PC_W-1:0] new_start;
  reg [PC_W-1:0] new_fall;
  reg [IDX_W-1:0] new_idx;
  reg [SLOT_W-1:0] new_slot;

  always @* begin : build_new
    integer u;
    integer x;
    integer k;
    integer s;
    reg [TCU_W-1:0] tcu_acc;
    reg [TXR_W-1:0] txr_acc;
    reg [LANES-1:0] pick;
    reg [POS_W-1:0] pos;

    take_new = {LANES{1'b0}};
    new_last_at = {LANES{1'b0}};
    new_ended = 1'b0;
    new_count = {CNT_W{1'b0}};
    new_xfers = {NUM_W{1'b0}};
    new_conds = {NUM_W{1'b0}};
    new_dirs = {DIRS{1'b0}};
    new_last_cond = 1'b0;
    new_start = {PC_W{1'b0}};
    for (s = 0; s < LANES; s = s + 1) begin
      if (new_first[s]) begin
        take_new = take_new | from_take[s];
        new_last_at = new_last_at | from_last[s];
        new_ended = new_ended | from_ended[s];
        new_count = new_count | from_count[s];
        new_xfers = new_xfers | from_xfers[s];
        new_conds = new_conds | from_conds[s];
        new_dirs = new_dirs | from_dirs[s];
        new_last_cond = new_last_cond | from_last_cond[s];
        new_start = new_start | grp_pc_reg[s];
      end
    end
    take_new = take_new & {LANES{grp_use}};

    for (u = 0; u < UOPS; u = u + 1) begin
      tcu_acc = {TCU_W{1'b0}};
      for (s = 0; s + u < LANES; s = s + 1) begin
        if (new_first[s] && from_take[s][s+u]) tcu_acc = tcu_acc | lane_tcu[s+u];
      end
      new_uop[u] = tcu_acc;
    end

    for (x = 0; x < XRECS; x = x + 1) begin
      pick = {LANES{1'b0}};
      pos  = {POS_W{1'b0}};
      for (s = 0; s < LANES; s = s + 1) begin
        if (new_first[s]) begin
          pick = pick | from_xrec[s*XRECS+x];
          pos  = pos | from_xrec_pos[s*XRECS+x];
        end
      end
      txr_acc = {TXR_W{1'b0}};
      for (k = 0; k < LANES; k = k + 1) begin
        if (pick[k]) txr_acc = txr_acc | lane_txr[k];
      end
      txr_acc[`LFE_TXR_SLOT_LSB+:POS_W] = pos;
      new_txr[x] = txr_acc;
    end

    new_fall = {PC_W{1'b0}};
    new_idx  = {IDX_W{1'b0}};
    new_slot = {SLOT_W{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      if (new_last_at[k]) begin
        new_fall = new_fall | grp_fall_reg[k];
        new_idx  = new_idx | grp_idx_reg[k];
        new_slot = new_slot | grp_slot_reg[k];
      end
    end
  end

  wire new_cut = !new_ended && exc_cut;  // a new line stops before the exception lane

  // CLOSED LINE
  // A conditional that is the last micro-op stores both exits and is left out of the name.
  wire [NUM_W-1:0] path_conds = old_conds - {{(NUM_W - 1) {1'b0}}, old_last_cond};
  wire [PATH_DIRS_W-1:0] path_mask = (path_conds == PATH_TWO) ? 2'b11 :
                                     (path_conds == NUM_ONE) ? 2'b01 : 2'b00;
  wire [PATH_DIRS_W-1:0] path_dirs = old_dirs[PATH_DIRS_W-1:0] & path_mask;

  reg [TFL_W-1:0] push_line;

  always @* begin : pack
    integer i;
    push_line = {TFL_W{1'b0}};
    push_line[`LFE_TFL_NAME_LSB+:PC_W] = line_start_reg;
    push_line[`LFE_TFL_NAME_LSB+PC_W+:PATH_W] = {path_conds, path_dirs};
    push_line[`LFE_TFL_CTX_LSB+:CTX_W] = line_ctx_reg;
    push_line[`LFE_TFL_LEN_LSB+:LEN_W] = old_count;
    push_line[`LFE_TFL_NEXT_LSB+:PC_W] = old_fall;
    for (i = 0; i < XRECS; i = i + 1) push_line[`LFE_TFL_XR_LSB+i*TXR_W+:TXR_W] = old_txr[i];
    for (i = 0; i < SRCS; i = i + 1) push_line[`LFE_TFL_SRC_LSB+i*SRC_W+:SRC_W] = old_src[i];
    for (i = 0; i < UOPS; i = i + 1) push_line[`LFE_TFL_UOP_LSB+i*TCU_W+:TCU_W] = old_uop[i];
  end

  wire push_valid = old_close;

  // LINE REGISTER
  wire keep_old = line_keep && !old_close;
  wire line_load = start_load || (|take_line);

  always @(posedge clk) begin
    if (!rst_n) begin
      line_valid_reg <= 1'b0;
      line_done_reg  <= 1'b0;
    end else begin
      line_valid_reg <= start_new || keep_old;
      line_done_reg  <= start_new ? new_ended || new_cut : line_done_reg && keep_old;
    end
  end

  // Line payload is read only while line_valid_reg is set, and every line starts through the
  // new-line path, which writes all of it.
  always @(posedge clk) begin : line_payload
    integer i;
    if (line_load) begin
      line_count_reg     <= start_load ? new_count : old_count;
      line_xfers_reg     <= start_load ? new_xfers : old_xfers;
      line_conds_reg     <= start_load ? new_conds : old_conds;
      line_dirs_reg      <= start_load ? new_dirs : old_dirs;
      line_last_cond_reg <= start_load ? new_last_cond : old_last_cond;
      line_fall_reg      <= start_load ? new_fall : old_fall;
      line_idx_reg       <= start_load ? new_idx : old_idx;
      line_slot_reg      <= start_load ? new_slot : old_slot;
      line_srcs_reg      <= start_load ? NUM_ONE : old_srcs;
      for (i = 0; i < UOPS; i = i + 1) line_uop_reg[i] <= start_load ? new_uop[i] : load_uop[i];
      for (i = 0; i < XRECS; i = i + 1) line_txr_reg[i] <= start_load ? new_txr[i] : load_txr[i];
      for (i = 0; i < SRCS; i = i + 1) begin
        if (!start_load) line_src_reg[i] <= old_src[i];
        else if (i == 0) line_src_reg[i] <= {grp_way_reg, grp_set_reg, 1'b1};
        else line_src_reg[i] <= {SRC_W{1'b0}};
      end
    end
    if (start_load) begin
      line_start_reg <= new_start;
      line_ctx_reg   <= ctx;
    end
  end

  // Every lane of a group belongs to the same FTQ entry.
  reg [ENTRIES-1:0] grp_entry;

  always @* begin : grp_entry_decode
    integer e;
    for (e = 0; e < ENTRIES; e = e + 1) grp_entry[e] = grp_idx_reg[0] == e[IDX_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) line_entry_reg <= {ENTRIES{1'b0}};
    else if (start_new) line_entry_reg <= grp_entry;
    else if (|take_old) line_entry_reg <= line_entry_reg | grp_entry;
  end

  always @(posedge clk) begin
    if (!rst_n) trace_after_reg <= {ENTRIES{1'b0}};
    else if (line_load) trace_after_reg <= trace_entry;
    else trace_after_reg <= trace_after_reg | trace_entry;
  end

  // CHAIN AND REPAIR SOURCE
  reg chain_hit;
  reg [PC_W-1:0] chain_next;

  always @* begin : chain_end
    integer k;
    chain_hit  = 1'b0;
    chain_next = {PC_W{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      if (grp_last_at[k]) begin
        chain_hit  = take_old[k] || take_new[k];
        chain_next = grp_next_reg[k];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      chain_valid_reg <= 1'b0;
      be_rep_reg      <= 1'b0;
    end else begin
      if (hold || clear) chain_valid_reg <= 1'b0;
      else if (grp_seen) chain_valid_reg <= chain_hit;
      else if (line_drop) chain_valid_reg <= 1'b0;
      be_rep_reg <= be_flush;
    end
  end

  always @(posedge clk) begin
    if (grp_seen) chain_next_reg <= chain_next;
  end

  // LANE ADDRESSES
  // Targets and fall-through addresses are added before the group register, so that the scan
  // cycle, which ends in the write-queue push, carries no adder.
  // The target of a jalr kind is the predicted one, every other target is the static one.

  // The static target is summed by a prefix adder written out here, because synthesis built
  // this add as a ripple chain that missed the clock behind the late offset from decode.
  function [PC_W-1:0] prefix_add;
    input [PC_W-1:0] left;
    input [PC_W-1:0] right;
    reg [PC_W-1:0] generate_bits;
    reg [PC_W-1:0] propagate_bits;
    reg [PC_W-1:0] generate_next;
    reg [PC_W-1:0] propagate_next;
    integer span;
    integer bit_index;
    begin
      generate_bits  = left & right;
      propagate_bits = left ^ right;
      for (span = 1; span < PC_W; span = span + span) begin
        generate_next  = generate_bits;
        propagate_next = propagate_bits;
        for (bit_index = span; bit_index < PC_W; bit_index = bit_index + 1) begin
          generate_next[bit_index] = generate_bits[bit_index] |
              (propagate_bits[bit_index] & generate_bits[bit_index-span]);
          propagate_next[bit_index] = propagate_bits[bit_index] & propagate_bits[bit_index-span];
        end
        generate_bits  = generate_next;
        propagate_bits = propagate_next;
      end
      prefix_add = left ^ right ^ {generate_bits[PC_W-2:0], 1'b0};
    end
  endfunction

  // The fall-through address is stepped by a prefix tree of AND gates written out here.
  // Synthesis built the add as a carry chain across all 63 bits, which left the group register
  // with little margin. A 16-bit instruction steps by one half-word, any other by two.
  function [PC_W-1:0] step_pc;
    input [PC_W-1:0] pc;
    input rvc;
    reg [PC_W-1:0] ones;  // bits from the step up to this one are all set
    reg [PC_W-1:0] ones_next;
    integer span;
    integer bit_index;
    begin
      ones = {pc[PC_W-1:1], pc[0] || !rvc};
      for (span = 1; span < PC_W; span = span + span) begin
        ones_next = ones;
        for (bit_index = span; bit_index < PC_W; bit_index = bit_index + 1) begin
          ones_next[bit_index] = ones[bit_index] && ones[bit_index-span];
        end
        ones = ones_next;
      end
      step_pc = pc ^ {ones[PC_W-2:0], rvc};
    end
  endfunction

  always @* begin : lane_addresses
    integer l;
    integer base;
    reg [PC_W-1:0] pc;
    reg [IMM_W-2:0] half;  // branch and jump offsets are even
    for (l = 0; l < LANES; l = l + 1) begin
      base = l * UOP_W;
      pc   = fl_uop[base+`LFE_PDI_PC_LSB+1+:PC_W];
      half = fl_uop[base+`LFE_UOP_IMM_LSB+1+:IMM_W-1];
      if (fl_uop[base+`LFE_UOP_XFER_LSB+2])
        fl_target[l] = fl_uop[base+`LFE_PDI_PTARGET_LSB+1+:PC_W];
      else fl_target[l] = prefix_add(pc, {{(PC_W - IMM_W + 1) {half[IMM_W-2]}}, half});
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : gen_fall
      assign fl_fall[lane] = step_pc(
          fl_uop[lane*UOP_W+`LFE_PDI_PC_LSB+1+:PC_W], fl_uop[lane*UOP_W+`LFE_PDI_RVC_BIT]
      );
    end
  endgenerate

  // WRITE QUEUE
  wire queue_drop;
  // Only the bound checker reads the spill.
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_spill;
  /* verilator lint_on UNUSEDSIGNAL */

  lfe_tfill_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .kill_valid(kill_valid),
      .kill_set  (kill_set),
      .kill_way  (kill_way),
      .push_valid(push_valid),
      .push_line (push_line),
      .wr_valid  (wr_valid),
      .wr_ready  (wr_ready),
      .wr_line   (wr_line),
      .drop      (queue_drop),
      .spill     (queue_spill)
  );

  assign drop_event = line_drop || queue_drop || wr_abort;

endmodule
