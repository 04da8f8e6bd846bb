// Formal harness for trace fill lines after fence.i, clears and I-cache kills.
`include "lfe_defs.vh"

module tfill_kill #(
    parameter integer QUEUE_DEPTH = 2
) (
    input wire clk,
    input wire rst_n,

    input wire                  tc_disable,
    input wire                  fence_clear,
    input wire [`LFE_CTX_W-1:0] ctx,

    input wire [            `LFE_LANES-1:0] fl_valid,
    input wire [`LFE_LANES*`LFE_UOP_W-1:0] fl_uop,
    input wire                              fl_src_valid,
    input wire [        `LFE_IC_SET_W-1:0] fl_src_set,
    input wire [        `LFE_IC_WAY_W-1:0] fl_src_way,
    input wire                              fl_unfit,
    input wire                              fl_gap,

    input wire                      tr_valid,
    input wire [`LFE_FTQ_IDX_W-1:0] tr_idx,
    input wire                      tr2_valid,
    input wire [`LFE_FTQ_IDX_W-1:0] tr2_idx,

    input wire                      rep_valid,
    input wire                      rep_none,
    input wire [`LFE_FTQ_IDX_W-1:0] rep_idx,
    input wire [   `LFE_SLOT_W-1:0] rep_slot,
    input wire                      rep_at,
    input wire                      be_flush,

    input wire                     kill_valid,
    input wire [`LFE_IC_SET_W-1:0] kill_set,
    input wire [`LFE_IC_WAY_W-1:0] kill_way,

    input wire wr_ready,
    input wire wr_abort
);

  localparam integer LANES = `LFE_LANES;
  localparam integer UOP_W = `LFE_UOP_W;
  localparam integer UOPS = `LFE_TC_UOPS;
  localparam integer TCU_W = `LFE_TCU_W;
  localparam integer SRCS = `LFE_TC_SRCS;
  localparam integer SRC_W = `LFE_TC_SRC_W;
  // Bit 31 of the instruction is payload to the fill unit, so it marks the watched micro-ops.
  localparam integer MARK_UOP = `LFE_PDI_INSTR_LSB + `LFE_INSTR_W - 1;
  localparam integer MARK_TCU = `LFE_TCU_INSTR_LSB + `LFE_INSTR_W - 1;
  localparam integer SRCS_W = SRCS * SRC_W;

  `include "trace_marks.svh"

  wire wr_valid;
  wire [`LFE_TFL_W-1:0] wr_line;

  lfe_tfill #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .tc_disable  (tc_disable),
      .fence_clear (fence_clear),
      .ctx         (ctx),
      .fl_valid    (fl_valid),
      .fl_uop      (fl_uop),
      .fl_src_valid(fl_src_valid),
      .fl_src_set  (fl_src_set),
      .fl_src_way  (fl_src_way),
      .fl_unfit    (fl_unfit),
      .fl_gap      (fl_gap),
      .tr_valid    (tr_valid),
      .tr_idx      (tr_idx),
      .tr2_valid   (tr2_valid),
      .tr2_idx     (tr2_idx),
      .rep_valid   (rep_valid),
      .rep_none    (rep_none),
      .rep_idx     (rep_idx),
      .rep_slot    (rep_slot),
      .rep_at      (rep_at),
      .be_flush    (be_flush),
      .kill_valid  (kill_valid),
      .kill_set    (kill_set),
      .kill_way    (kill_way),
      .wr_valid    (wr_valid),
      .wr_ready    (wr_ready),
      .wr_line     (wr_line),
      .wr_abort    (wr_abort),
      .drop_event  ()
  );

  // WATCHED BYTES
  // Micro-ops decoded from one I-cache location carry the mark until the first fence, clear or
  // kill of that location. From then on no mark is sent, and none may reach the trace cache.
  // The location is held from a free start value, because read_slang keeps no anyconst.
  reg [`LFE_IC_SET_W-1:0] watch_set;
  reg [`LFE_IC_WAY_W-1:0] watch_way;

  always @(posedge clk) begin
    watch_set <= watch_set;
    watch_way <= watch_way;
  end

  reg started_reg;
  reg seen_reg;  // a marked micro-op has entered
  reg stale_reg;
  initial started_reg = 1'b0;

  reg [LANES-1:0] marked;
  integer l;
  always @* begin
    for (l = 0; l < LANES; l = l + 1) marked[l] = fl_valid[l] && fl_uop[l*UOP_W+MARK_UOP];
  end

  wire watch_kill = kill_valid && kill_set == watch_set && kill_way == watch_way;
  wire stale_event = (seen_reg || |marked) && (fence_clear || tc_disable || watch_kill);

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= 1'b1;
      seen_reg    <= 1'b0;
      stale_reg   <= 1'b0;
    end else begin
      if (|marked) seen_reg <= 1'b1;
      if (stale_event) stale_reg <= 1'b1;
    end
  end

  reg line_marked;
  reg line_records;  // the line lists the watched location as a source
  integer u;
  always @* begin
    line_marked = 1'b0;
    for (u = 0; u < UOPS; u = u + 1) begin
      if (wr_line[`LFE_TFL_UOP_LSB+u*TCU_W+MARK_TCU]) line_marked = 1'b1;
    end
    line_records = srcs_record(wr_line[`LFE_TFL_SRC_LSB+:SRCS_W], watch_set, watch_way);
  end

  // INPUT RULES
  always @* begin
    if (!started_reg) assume (!rst_n);

    // groups are packed from lane 0
    for (l = 1; l < LANES; l = l + 1) if (fl_valid[l]) assume (fl_valid[l-1]);

    // marks come only in fit groups from the watched location, and only until it goes stale
    if (|marked) begin
      assume (!stale_reg && !fl_unfit);
      assume (fl_src_valid && fl_src_set == watch_set && fl_src_way == watch_way);
    end
  end

  // PROPERTIES
  // A line offered in the cycle of the fence, clear or kill itself is dropped by the trace
  // cache, so the first check starts in the next cycle. The second lets the trace cache find
  // the line by its sources.
  always @* begin
    if (rst_n && started_reg && stale_reg) assert (!(wr_valid && line_marked));
    if (rst_n && started_reg && wr_valid && line_marked) assert (line_records);
  end

  // INVARIANTS
  // These make the properties inductive. They cover the registered group, the open line and
  // every queue slot.
  localparam integer INSTR_TOP = `LFE_INSTR_W - 1;

  logic grp_marked;
  logic open_marked;
  logic [SRCS_W-1:0] open_srcs;
  logic [QUEUE_DEPTH-1:0] slot_marked;
  logic [QUEUE_DEPTH-1:0] slot_records;

  always_comb begin
    grp_marked = 1'b0;
    for (int i = 0; i < LANES; i++) begin
      if (dut.grp_valid_reg[i] && dut.grp_instr_reg[i][INSTR_TOP]) grp_marked = 1'b1;
    end
    open_marked = 1'b0;
    for (int i = 0; i < UOPS; i++) if (dut.line_uop_reg[i][MARK_TCU]) open_marked = 1'b1;
    for (int i = 0; i < SRCS; i++) open_srcs[i*SRC_W+:SRC_W] = dut.line_src_reg[i];
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      slot_marked[e] = uops_marked(dut.u_queue.line_reg[e][`LFE_TFL_UOP_LSB+:UOPS*TCU_W]);
      slot_records[e] =
          srcs_record(dut.u_queue.line_reg[e][`LFE_TFL_SRC_LSB+:SRCS_W], watch_set, watch_way);
    end
  end

  always @* begin
    if (rst_n && started_reg) begin
      // a fit marked group comes from the location, and none is fit once it is stale
      if (grp_marked && dut.grp_fit_reg)
        assert (dut.grp_set_reg == watch_set && dut.grp_way_reg == watch_way);
      if (grp_marked && stale_reg) assert (!dut.grp_fit_reg);

      // the open line, with its sources packed from the first
      for (int i = 0; i < SRCS; i++) begin
        if (dut.line_valid_reg) assert (dut.line_src_reg[i][0] == (i < int'(dut.line_srcs_reg)));
      end
      if (dut.line_valid_reg && open_marked) assert (srcs_record(open_srcs, watch_set, watch_way));
      if (dut.line_valid_reg && stale_reg) assert (!open_marked);

      // queued lines
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (dut.u_queue.live_reg[e] && slot_marked[e]) assert (slot_records[e]);
        if (dut.u_queue.live_reg[e] && stale_reg) assert (!slot_marked[e]);
      end
    end
  end

endmodule
