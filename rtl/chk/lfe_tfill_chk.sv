// Assertions for the trace fill unit, bound into lfe_tfill.
`include "lfe_defs.vh"

module lfe_tfill_chk #(
    parameter int QUEUE_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input logic tc_disable,
    input logic fence_clear,

    input logic [           `LFE_LANES-1:0] fl_valid,
    input logic [`LFE_LANES*`LFE_UOP_W-1:0] fl_uop,

    input logic                      rep_valid,
    input logic                      rep_none,
    input logic [`LFE_FTQ_IDX_W-1:0] rep_idx,
    input logic [   `LFE_SLOT_W-1:0] rep_slot,
    input logic                      be_flush,

    input logic                     kill_valid,
    input logic [`LFE_IC_SET_W-1:0] kill_set,
    input logic [`LFE_IC_WAY_W-1:0] kill_way,

    input logic                  wr_valid,
    input logic                  wr_ready,
    input logic [`LFE_TFL_W-1:0] wr_line,
    input logic                  drop_event,

    // internal state
    input logic [           `LFE_LANES-1:0] grp_valid_reg,
    input logic [           `LFE_LANES-1:0] grp_exc_reg,
    input logic                             grp_seen,
    input logic                             be_rep_reg,
    input logic                             line_valid_reg,
    input logic                             line_done_reg,
    input logic [       `LFE_FTQ_IDX_W-1:0] line_idx_reg,
    input logic [          `LFE_SLOT_W-1:0] line_slot_reg,
    input logic [         `LFE_FTQ_DEPTH-1:0] trace_after_reg,
    input logic                             push_valid,
    input logic [           `LFE_TFL_W-1:0] push_line,
    input logic                             queue_spill,
    input logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count
);

  // CHECK ENABLE
  // The checks are off until rst_n has also been high at a falling edge. The edge that ends a
  // reset samples the reset cycle, and a simulator that reads rst_n after that edge finds it high.
  logic live_reg = 1'b0;
  logic live;

  always @(negedge clk) live_reg <= rst_n;

  assign live = rst_n && live_reg;

  localparam int LANES = `LFE_LANES;
  localparam int UOP_W = `LFE_UOP_W;
  localparam int PC_W = `LFE_VA_W - 1;
  localparam int UOPS = `LFE_TC_UOPS;
  localparam int XRECS = `LFE_XRECS;
  localparam int SRCS = `LFE_TC_SRCS;
  localparam int TCU_W = `LFE_TCU_W;
  localparam int TXR_W = `LFE_TXR_W;
  localparam int SRC_W = `LFE_TC_SRC_W;
  localparam int TFL_W = `LFE_TFL_W;

  // LINE SHAPE
  // A written line is one path through the code: each micro-op starts where its predecessor's
  // recorded exit leads, and every transfer record agrees with its micro-op.
  function automatic int shape_error(input logic [TFL_W-1:0] line);
    logic [PC_W-1:0] pc[UOPS];
    logic [PC_W-1:0] fall[UOPS];
    logic [TCU_W-1:0] uop[UOPS];
    logic [TXR_W-1:0] txr;
    logic [SRC_W-1:0] src;
    logic [SRC_W-1:0] other;
    logic [PC_W-1:0] target;
    logic [PC_W-1:0] next;
    logic [`LFE_XFER_W-1:0] kind;
    logic [`LFE_TC_PATH_W-1:0] path;
    logic [1:0] dirs;
    logic [3:0] end_half;
    int len;
    int slot;
    int prev_slot;
    int records;
    int embedded;
    logic xrec_at[UOPS];
    logic [PC_W-1:0] xrec_next[UOPS];
    logic rest_invalid;

    len = int'(line[`LFE_TFL_LEN_LSB+:`LFE_TC_LEN_W]);
    if (len < 1 || len > UOPS) return 1;

    for (int i = 0; i < UOPS; i++) begin
      uop[i] = line[`LFE_TFL_UOP_LSB+i*TCU_W+:TCU_W];
      pc[i] = uop[i][`LFE_TCU_PC_LSB+:PC_W];
      fall[i] = pc[i] + (uop[i][`LFE_TCU_RVC_BIT] ? PC_W'(1) : PC_W'(2));
      xrec_at[i] = 1'b0;
      xrec_next[i] = '0;
      if (i >= len && uop[i] != '0) return 2;
    end
    if (line[`LFE_TFL_NAME_LSB+:PC_W] != pc[0]) return 3;
    if (line[`LFE_TFL_NEXT_LSB+:PC_W] != fall[len-1]) return 4;

    // transfer records
    prev_slot = -1;
    records = 0;
    embedded = 0;
    dirs = '0;
    rest_invalid = 1'b0;
    for (int r = 0; r < XRECS; r++) begin
      txr = line[`LFE_TFL_XR_LSB+r*TXR_W+:TXR_W];
      if (!txr[`LFE_TXR_VALID_BIT]) begin
        rest_invalid = 1'b1;
        if (txr != '0) return 5;
        continue;
      end
      if (rest_invalid) return 6;
      records++;
      slot = int'(txr[`LFE_TXR_SLOT_LSB+:`LFE_TC_SLOT_W]);
      kind = txr[`LFE_TXR_KIND_LSB+:`LFE_XFER_W];
      target = txr[`LFE_TXR_TARGET_LSB+:PC_W];
      end_half = txr[`LFE_TXR_END_LSB+:4];
      if (slot <= prev_slot || slot >= len) return 7;
      if (kind == `LFE_XFER_NONE) return 8;
      if (txr[`LFE_TXR_FALL_LSB+:PC_W] != fall[slot]) return 9;
      if (end_half != fall[slot][3:0]) return 10;
      if (txr[`LFE_TXR_HBITS_LSB+:2] != (end_half[1:0] ^ end_half[3:2] ^ target[1:0] ^ target[3:2]))
        return 11;
      if (kind[2] && slot != len - 1) return 12;
      if (kind != `LFE_XFER_COND && !txr[`LFE_TXR_TAKEN_BIT]) return 13;
      if (kind == `LFE_XFER_COND && slot != len - 1) begin
        if (embedded < 2) dirs[embedded] = txr[`LFE_TXR_TAKEN_BIT];
        embedded++;
      end
      xrec_at[slot] = 1'b1;
      xrec_next[slot] = txr[`LFE_TXR_TAKEN_BIT] ? target : fall[slot];
      prev_slot = slot;
    end
    if (records == XRECS && prev_slot != len - 1) return 14;

    // path
    path = line[`LFE_TFL_NAME_LSB+PC_W+:`LFE_TC_PATH_W];
    if (embedded > 2) return 15;
    if (int'(path[3:2]) != embedded || path[1:0] != dirs) return 16;

    // continuity
    for (int i = 0; i + 1 < len; i++) begin
      next = xrec_at[i] ? xrec_next[i] : fall[i];
      if (pc[i+1] != next) return 17;
    end

    // sources, packed from the first and distinct
    rest_invalid = 1'b0;
    for (int s = 0; s < SRCS; s++) begin
      src = line[`LFE_TFL_SRC_LSB+s*SRC_W+:SRC_W];
      if (!src[0]) begin
        rest_invalid = 1'b1;
        if (s == 0) return 18;
        continue;
      end
      if (rest_invalid) return 19;
      for (int t = 0; t < s; t++) begin
        other = line[`LFE_TFL_SRC_LSB+t*SRC_W+:SRC_W];
        if (other == src) return 20;
      end
    end
    return 0;
  endfunction

  // The location comes in as arguments, because an assertion samples a function's arguments
  // but a simulator may read the signals named in its body after the clock edge.
  function automatic logic records_source(input logic [TFL_W-1:0] line,
                                          input logic [`LFE_IC_SET_W-1:0] set,
                                          input logic [`LFE_IC_WAY_W-1:0] way);
    logic [SRC_W-1:0] src;
    records_source = 1'b0;
    for (int s = 0; s < SRCS; s++) begin
      src = line[`LFE_TFL_SRC_LSB+s*SRC_W+:SRC_W];
      if (src[0] && src[1+:`LFE_IC_SET_W] == set && src[1+`LFE_IC_SET_W+:`LFE_IC_WAY_W] == way)
        records_source = 1'b1;
    end
  endfunction

  int   push_error;
  int   wr_error;
  logic lanes_follow;

  always_comb begin
    push_error = shape_error(push_line);
    wr_error   = shape_error(wr_line);
  end

  // Lanes of one group are consecutive instructions of one block.
  always_comb begin
    logic [`LFE_VA_W-1:0] pc;
    logic [`LFE_VA_W-1:0] prev_next;
    logic [`LFE_FTQ_IDX_W-1:0] idx;
    logic [`LFE_FTQ_IDX_W-1:0] prev_idx;
    logic [`LFE_SLOT_W-1:0] slot;
    logic [`LFE_SLOT_W-1:0] prev_slot;
    lanes_follow = 1'b1;
    prev_next = '0;
    prev_idx = '0;
    prev_slot = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      pc   = fl_uop[lane*UOP_W+`LFE_PDI_PC_LSB+:`LFE_VA_W];
      idx  = fl_uop[lane*UOP_W+`LFE_PDI_FTQ_LSB+:`LFE_FTQ_IDX_W];
      slot = fl_uop[lane*UOP_W+`LFE_PDI_SLOT_LSB+:`LFE_SLOT_W];
      if (lane > 0 && fl_valid[lane]) begin
        lanes_follow &= pc == prev_next && idx == prev_idx && slot == prev_slot + 1'b1;
      end
      prev_next = fl_uop[lane*UOP_W+`LFE_PDI_PTARGET_LSB+:`LFE_VA_W];
      prev_idx  = idx;
      prev_slot = slot;
    end
  end

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !wr_valid)
  else $error("trace write offered right after reset");

  // STREAM ASSUMPTIONS
  a_fl_packed :
  assert property (@(posedge clk) disable iff (!live) (fl_valid & (fl_valid + 1'b1)) == '0)
  else $error("fill group not packed from lane 0");

  a_fl_follow :
  assert property (@(posedge clk) disable iff (!live) fl_valid[0] |-> lanes_follow)
  else $error("fill group lanes do not follow each other");

  a_fl_after_flush :
  assert property (@(posedge clk) disable iff (!live) be_flush |=> fl_valid == '0)
  else $error("fill group right after a back-end redirect");

  a_be_repair_alone :
  assert property (@(posedge clk) disable iff (!live) be_rep_reg && rep_valid |-> grp_valid_reg == '0)
  else $error("back-end repair meets a group in the scan");

  // LINES
  a_push_shape :
  assert property (@(posedge clk) disable iff (!live) push_valid |-> push_error == 0)
  else $error("closed trace line malformed (rule %0d)", push_error);

  a_wr_shape :
  assert property (@(posedge clk) disable iff (!live) wr_valid |-> wr_error == 0)
  else $error("written trace line malformed (rule %0d)", wr_error);

  a_no_push_in_flush :
  assert property (@(posedge clk) disable iff (!live) be_flush |-> !push_valid)
  else $error("line closed in a back-end redirect cycle");

  // The line waits through the repair cycle and is dropped in the cycle after it.
  a_be_repair_drop :
  assert property (@(posedge clk) disable iff (!live)
      be_rep_reg && rep_valid && line_valid_reg &&
      (rep_none || ((rep_idx != line_idx_reg || rep_slot <= line_slot_reg) &&
      !trace_after_reg[rep_idx])) |-> !push_valid ##1 !push_valid ##1 !line_valid_reg)
  else $error("open line survives a repair at or before its last micro-op");

  // A decode or trace repair names the newest micro-op, so it drops the line that ends there.
  logic                      dec_seen;
  logic [`LFE_FTQ_IDX_W-1:0] dec_idx;
  logic [   `LFE_SLOT_W-1:0] dec_slot;

  always_ff @(posedge clk) begin
    dec_seen <= rst_n && rep_valid && !be_rep_reg && !rep_none;
    dec_idx  <= rep_idx;
    dec_slot <= rep_slot;
  end

  wire dec_names_last = dec_seen && line_valid_reg && !line_done_reg &&
      line_idx_reg == dec_idx && line_slot_reg >= dec_slot && !trace_after_reg[dec_idx];

  a_decode_repair_drop :
  assert property (@(posedge clk) disable iff (!live) dec_names_last |-> !push_valid && drop_event)
  else $error("open line survives a decode or trace repair at its last micro-op");

  // A group with an exception lane leaves no line open, and a line that ended inside its own
  // group is queued in the next cycle unless a back-end redirect holds it or it is dropped.
  a_exception_closes :
  assert property (@(posedge clk) disable iff (!live)
      grp_seen && |(grp_valid_reg & grp_exc_reg) |=> !line_valid_reg || line_done_reg)
  else $error("line left open across an exception lane");

  a_done_line_queued :
  assert property (@(posedge clk) disable iff (!live)
      line_done_reg && !be_flush && !be_rep_reg |-> push_valid || drop_event)
  else $error("ended line not queued in the next cycle");

  // CLEARS
  a_clear_empties :
  assert property (@(posedge clk) disable iff (!live)
      fence_clear || tc_disable |-> !push_valid && !wr_valid ##1 !line_valid_reg && queue_count == '0)
  else $error("trace clear left a line");

  a_killed_not_written :
  assert property (@(posedge clk) disable iff (!live) wr_valid && kill_valid |-> !records_source(
      wr_line, kill_set, kill_way
  ))
  else $error("killed trace line offered for writing");

  // WRITE HANDSHAKE
  // The head may be withdrawn only by a kill, a clear or a push into a full queue.
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!live)
      wr_valid && !wr_ready && !push_valid
      |=> (wr_valid || kill_valid || fence_clear || tc_disable) && $stable(
      wr_line
  ))
  else $error("trace write withdrawn or changed");

  // A push drops the oldest line only when every queued line stays, so a killed line never
  // holds a place.
  a_spill_full :
  assert property (@(posedge clk) disable iff (!live)
      queue_spill |-> int'(queue_count) == QUEUE_DEPTH ##1 int'(queue_count) == QUEUE_DEPTH)
  else $error("line pushed out of a queue with room");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!live) int'(queue_count) <= QUEUE_DEPTH)
  else $error("write queue overflow");

endmodule
