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
  // Bit 31 of the instruction is payload to the fill unit, so it marks the watched micro-ops.
  localparam integer MARK_UOP = `LFE_PDI_INSTR_LSB + `LFE_INSTR_W - 1;
  localparam integer MARK_TCU = `LFE_TCU_INSTR_LSB + `LFE_INSTR_W - 1;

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
  (* anyconst *) reg [`LFE_IC_SET_W-1:0] watch_set;
  (* anyconst *) reg [`LFE_IC_WAY_W-1:0] watch_way;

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
  integer u;
  always @* begin
    line_marked = 1'b0;
    for (u = 0; u < UOPS; u = u + 1) begin
      if (wr_line[`LFE_TFL_UOP_LSB+u*TCU_W+MARK_TCU]) line_marked = 1'b1;
    end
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

  // PROPERTY
  // A line offered in the cycle of the fence, clear or kill itself is dropped by the trace
  // cache, so the check starts in the next cycle.
  always @* begin
    if (rst_n && started_reg && stale_reg) assert (!(wr_valid && line_marked));
  end

endmodule
