// Assertions for the micro-op queue, bound into lfe_uopq.
`include "lfe_defs.vh"

module lfe_uopq_chk (
    input logic clk,
    input logic rst_n,

    input logic be_flush,

    input logic [           `LFE_LANES-1:0] in_valid,
    input logic [         `LFE_UOPQ_IN-1:0] trace_valid,
    input logic [      `LFE_UOPQ_CNT_W-1:0] free_count,
    input logic [           `LFE_LANES-1:0] m_uop_valid,
    input logic                             m_uop_ready,
    input logic [`LFE_LANES*`LFE_UOP_W-1:0] m_uop_lane,
    input logic [ $clog2(`LFE_LANES+1)-1:0] uop_count,

    input logic [$clog2(`LFE_UOPQ_IN)+$clog2(`LFE_UOPQ_DEPTH/`LFE_UOPQ_IN)-1:0] wr_pos,
    input logic [$clog2(`LFE_UOPQ_IN)+$clog2(`LFE_UOPQ_DEPTH/`LFE_UOPQ_IN)-1:0] rd_pos,
    input logic [$clog2(`LFE_UOPQ_IN)+$clog2(`LFE_UOPQ_DEPTH/`LFE_UOPQ_IN)-1:0] head_pos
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
  localparam int DEPTH = `LFE_UOPQ_DEPTH;
  localparam int NUM_W = $clog2(LANES + 1);
  localparam int IN_NUM_W = $clog2(`LFE_UOPQ_IN + 1);
  localparam logic [`LFE_UOPQ_CNT_W-1:0] LANES_NUM = `LFE_UOPQ_CNT_W'(LANES);
  localparam logic [`LFE_UOPQ_CNT_W-1:0] DEPTH_NUM = `LFE_UOPQ_CNT_W'(DEPTH);
  localparam int BANK_W = $clog2(`LFE_UOPQ_IN);
  localparam int ROWS = DEPTH / `LFE_UOPQ_IN;

  logic                       fire;
  logic [       IN_NUM_W-1:0] in_count;
  logic [          NUM_W-1:0] out_count;
  logic [`LFE_UOPQ_CNT_W-1:0] occupancy;
  logic [`LFE_UOPQ_CNT_W-1:0] expect_count;
  logic [    LANES*UOP_W-1:0] valid_lanes;

  assign fire      = m_uop_valid[0] & m_uop_ready;
  assign in_count  = IN_NUM_W'($countones({{(`LFE_UOPQ_IN - LANES) {1'b0}}, in_valid} | trace_valid));
  assign out_count = NUM_W'($countones(m_uop_valid));
  assign occupancy = DEPTH_NUM - free_count;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++)
    valid_lanes[lane*UOP_W+:UOP_W] = m_uop_lane[lane*UOP_W+:UOP_W] & {UOP_W{m_uop_valid[lane]}};
  end

  // ORDER ON THE OUTPUT
  // A block's micro-ops leave with slots 0, 1, 2 and so on, and the next block has the next
  // FTQ index and starts again at slot 0.
  logic                      prev_valid_reg;
  logic [`LFE_FTQ_IDX_W-1:0] prev_idx_reg;
  logic [   `LFE_SLOT_W-1:0] prev_slot_reg;
  logic                      chain_valid;
  logic [`LFE_FTQ_IDX_W-1:0] chain_idx;
  logic [   `LFE_SLOT_W-1:0] chain_slot;
  logic                      order_ok;

  always_comb begin
    logic [`LFE_FTQ_IDX_W-1:0] idx;
    logic [   `LFE_SLOT_W-1:0] slot;
    idx         = '0;
    slot        = '0;
    chain_valid = prev_valid_reg;
    chain_idx   = prev_idx_reg;
    chain_slot  = prev_slot_reg;
    order_ok    = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (m_uop_valid[lane]) begin
        idx  = m_uop_lane[lane*UOP_W+`LFE_PDI_FTQ_LSB+:`LFE_FTQ_IDX_W];
        slot = m_uop_lane[lane*UOP_W+`LFE_PDI_SLOT_LSB+:`LFE_SLOT_W];
        if (!chain_valid) order_ok &= slot == '0;
        else if (idx == chain_idx) order_ok &= slot == chain_slot + 1'b1;
        else
          order_ok &= slot == '0 &&
              idx == ((chain_idx == `LFE_FTQ_DEPTH - 1) ? '0 : chain_idx + 1'b1);
        chain_valid = 1'b1;
        chain_idx   = idx;
        chain_slot  = slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || be_flush) begin
      prev_valid_reg <= 1'b0;
      prev_idx_reg   <= '0;
      prev_slot_reg  <= '0;
    end else if (fire) begin
      prev_valid_reg <= chain_valid;
      prev_idx_reg   <= chain_idx;
      prev_slot_reg  <= chain_slot;
    end
  end

  // group held by a stall
  logic                   stall_reg;
  logic [      LANES-1:0] stall_valid_reg;
  logic [LANES*UOP_W-1:0] stall_lanes_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) stall_reg <= 1'b0;
    else stall_reg <= m_uop_valid[0] && !m_uop_ready && !be_flush;
    stall_valid_reg <= m_uop_valid;
    stall_lanes_reg <= valid_lanes;
  end

  // expected output count after a load
  assign expect_count = (occupancy > LANES_NUM) ? LANES_NUM : occupancy;

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> m_uop_valid == '0)
  else $error("micro-op valid during reset");

  // PACKED MASKS
  a_in_packed :
  assert property (@(posedge clk) disable iff (!live) (in_valid & (in_valid + 1'b1)) == '0)
  else $error("input valid mask not packed from lane 0");

  a_trace_packed :
  assert property (@(posedge clk) disable iff (!live) (trace_valid & (trace_valid + 1'b1)) == '0)
  else $error("trace valid mask not packed from lane 0");

  a_one_source :
  assert property (@(posedge clk) disable iff (!live) in_valid == '0 || trace_valid == '0)
  else $error("decoded and trace groups in the same cycle");

  a_out_packed :
  assert property (@(posedge clk) disable iff (!live) (m_uop_valid & (m_uop_valid + 1'b1)) == '0)
  else $error("output valid mask not packed from lane 0");

  // CAPACITY
  a_free_range :
  assert property (@(posedge clk) disable iff (!live) free_count <= DEPTH_NUM)
  else $error("free count out of range");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!live) `LFE_UOPQ_CNT_W'(in_count) <= free_count)
  else $error("micro-op queue overflow");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!live)
      fire |-> `LFE_UOPQ_CNT_W'(out_count) <= occupancy)
  else $error("micro-op queue underflow");

  // ROW RANGE
  // A bank holds ROWS rows behind a wider row index, so a position past the last row would
  // read a row that does not exist.
  a_row_range :
  assert property (@(posedge clk) disable iff (!live)
      int'(wr_pos[BANK_W+:$bits(wr_pos)-BANK_W]) < ROWS &&
      int'(rd_pos[BANK_W+:$bits(rd_pos)-BANK_W]) < ROWS &&
      int'(head_pos[BANK_W+:$bits(head_pos)-BANK_W]) < ROWS)
  else $error("queue position past the last row");

  // RENAME HANDSHAKE
  a_out_stable :
  assert property (@(posedge clk) disable iff (!live)
      stall_reg |-> m_uop_valid == stall_valid_reg && valid_lanes == stall_lanes_reg)
  else $error("output group changed while stalled");

  a_out_present :
  assert property (@(posedge clk) disable iff (!live) m_uop_valid[0] == (occupancy != 0))
  else $error("output empty while the queue holds micro-ops");

  a_out_fill :
  assert property (@(posedge clk) disable iff (!live)
      (!m_uop_valid[0] || m_uop_ready) && !be_flush |=> `LFE_UOPQ_CNT_W'(out_count) == expect_count)
  else $error("output group not filled from the queue");

  a_flush :
  assert property (@(posedge clk) disable iff (!live) be_flush |=> m_uop_valid == '0)
  else $error("output valid after a flush");

  a_order :
  assert property (@(posedge clk) disable iff (!live) fire |-> order_ok)
  else $error("micro-ops leave out of block and slot order");

  // EVENTS
  a_uop_count :
  assert property (@(posedge clk) disable iff (!live) uop_count == (fire ? out_count : '0))
  else $error("transfer count wrong");

endmodule
