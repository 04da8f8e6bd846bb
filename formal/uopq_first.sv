// Formal harness for the micro-op queue's first group after a flush.
`include "lfe_defs.vh"

module uopq_first (
    input wire clk,
    input wire rst_n,

    input wire be_flush,

    input wire [           `LFE_LANES-1:0] in_valid,
    input wire [`LFE_LANES*`LFE_UOP_W-1:0] in_uop,

    input wire [           `LFE_UOPQ_IN-1:0] trace_valid,
    input wire [`LFE_UOPQ_IN*`LFE_UOP_W-1:0] trace_uop,

    input wire m_uop_ready
);

  localparam integer LANES = `LFE_LANES;
  localparam integer UOP_W = `LFE_UOP_W;
  localparam integer IN_LANES = `LFE_UOPQ_IN;

  wire [          LANES-1:0] m_uop_valid;
  wire [    LANES*UOP_W-1:0] m_uop_lane;
  wire [`LFE_UOPQ_CNT_W-1:0] free_count;

  lfe_uopq dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .be_flush   (be_flush),
      .in_valid   (in_valid),
      .in_uop     (in_uop),
      .free_count (free_count),
      .trace_valid(trace_valid),
      .trace_uop  (trace_uop),
      .m_uop_valid(m_uop_valid),
      .m_uop_ready(m_uop_ready),
      .m_uop_lane (m_uop_lane),
      .uop_count  ()
  );

  // INPUT RULES
  // Groups are packed from lane 0, a decoded and a trace group never come together, and
  // nothing is written into a full queue.
  reg started_reg;
  initial started_reg = 1'b0;

  wire [IN_LANES-1:0] group = {{(IN_LANES - LANES) {1'b0}}, in_valid} | trace_valid;

  always @* begin
    if (!started_reg) assume (!rst_n);
    assume (!(|in_valid && |trace_valid));
    assume ((group & (group + 1'b1)) == '0);
    assume ($countones(group) <= int'(free_count));
  end

  // EMPTY QUEUE
  // From a flush or reset until the first group is written, the queue holds nothing.
  reg empty_reg;
  reg first_reg;  // the first group was written in the last cycle
  reg [LANES-1:0] first_mask_reg;
  reg [UOP_W-1:0] first_uop_reg;

  wire write = |group && !be_flush;

  always @(posedge clk) begin
    if (!rst_n || be_flush) empty_reg <= 1'b1;
    else if (write) empty_reg <= 1'b0;
    started_reg <= 1'b1;
  end

  always @(posedge clk) begin
    first_reg      <= rst_n && empty_reg && write;
    first_mask_reg <= |group[IN_LANES-1:LANES] ? {LANES{1'b1}} : group[LANES-1:0];
    first_uop_reg  <= |in_valid ? in_uop[UOP_W-1:0] : trace_uop[UOP_W-1:0];
  end

  // PROPERTY
  // The first group after a flush is on the output in the next cycle, its first micro-op in
  // lane 0, so it transfers at the next edge while rename is ready.
  always @* begin
    if (rst_n && started_reg && first_reg) begin
      assert (m_uop_valid == first_mask_reg);
      assert (m_uop_lane[UOP_W-1:0] == first_uop_reg);
    end
  end

  // INVARIANT
  always @* begin
    if (rst_n && started_reg && empty_reg) begin
      assert (dut.wr_pos_reg == dut.rd_pos_reg && dut.occupancy_reg == '0);
      assert (dut.out_count_reg == '0);
      assert (dut.out_valid_reg == '0);
    end
  end

endmodule
