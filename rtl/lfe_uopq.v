// Micro-op queue and rename interface.
`include "lfe_defs.vh"

module lfe_uopq (
    input wire clk,
    input wire rst_n,

    input wire be_flush,

    // decoded group
    input  wire [           `LFE_LANES-1:0] in_valid,
    input  wire [`LFE_LANES*`LFE_UOP_W-1:0] in_uop,
    output wire [      `LFE_UOPQ_CNT_W-1:0] free_count,

    // trace group, never in the same cycle as a decoded group
    input wire [           `LFE_LANES-1:0] trace_valid,
    input wire [`LFE_LANES*`LFE_UOP_W-1:0] trace_uop,

    // rename
    output wire [           `LFE_LANES-1:0] m_uop_valid,
    input  wire                             m_uop_ready,
    output wire [`LFE_LANES*`LFE_UOP_W-1:0] m_uop_lane,

    // events
    output wire [$clog2(`LFE_LANES+1)-1:0] uop_count
);

  localparam integer LANES = `LFE_LANES;
  localparam integer UOP_W = `LFE_UOP_W;
  localparam integer DEPTH = `LFE_UOPQ_DEPTH;
  localparam integer ROWS = DEPTH / LANES;  // entries per bank
  localparam integer LANE_W = $clog2(LANES);
  localparam integer ROW_W = $clog2(ROWS);
  localparam integer PTR_W = LANE_W + ROW_W + 1;  // sequence number with wrap bit
  localparam integer NUM_W = LANE_W + 1;  // 0 to LANES
  localparam [NUM_W-1:0] LANES_NUM = LANES[NUM_W-1:0];
  localparam [PTR_W-1:0] DEPTH_NUM = DEPTH[PTR_W-1:0];

  // STATE
  reg  [      PTR_W-1:0] wr_ptr_reg;
  reg  [      PTR_W-1:0] rd_ptr_reg;  // first micro-op of the output register
  reg  [      LANES-1:0] out_valid_reg;
  reg  [      NUM_W-1:0] out_count_reg;
  reg  [LANES*UOP_W-1:0] out_lane_reg;

  // INPUT SELECT
  // The two sources are never valid together. The decoded group's valid comes from a register,
  // so each lane's own valid bit selects that lane's source, and the late trace valid drives
  // only the counts. A lane with neither valid bit is never written, so no single select needs
  // to fan out to every lane.
  wire [      LANES-1:0] group_valid = in_valid | trace_valid;
  reg  [LANES*UOP_W-1:0] group_uop;

  always @* begin : select_proc
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      group_uop[lane*UOP_W+:UOP_W] = in_valid[lane] ? in_uop[lane*UOP_W+:UOP_W] :
          trace_uop[lane*UOP_W+:UOP_W];
    end
  end

  // INPUT COUNT
  reg [NUM_W-1:0] in_count;
  always @* begin : count_proc
    integer lane;
    in_count = {NUM_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      in_count = in_count + {{LANE_W{1'b0}}, group_valid[lane]};
    end
  end

  // OCCUPANCY
  // The output register holds copies of the oldest entries, which stay in the banks until
  // they transfer, so the occupancy counts them.
  wire [PTR_W-1:0] occupancy = wr_ptr_reg - rd_ptr_reg;
  assign free_count = DEPTH_NUM - occupancy;

  // HEAD AFTER TRANSFER
  // out_count_reg is zero while the output is empty, so head_ptr is also the head then.
  wire [PTR_W-1:0] head_ptr = rd_ptr_reg + {{(PTR_W - NUM_W) {1'b0}}, out_count_reg};
  wire [PTR_W-1:0] stored = wr_ptr_reg - head_ptr;
  wire [        NUM_W-1:0] avail = (stored >= {{(PTR_W - NUM_W) {1'b0}}, LANES_NUM}) ?
                                   LANES_NUM : stored[NUM_W-1:0];
  wire [NUM_W:0] total = {1'b0, avail} + {1'b0, in_count};
  wire [NUM_W-1:0] next_count = (total >= {1'b0, LANES_NUM}) ? LANES_NUM : total[NUM_W-1:0];

  wire load = ~out_valid_reg[0] | m_uop_ready;
  wire fire = m_uop_valid[0] & m_uop_ready;

  // BANKS
  // Sequence number s lives in bank s % LANES, so one group of up to LANES consecutive
  // micro-ops touches every bank at most once, for writing and for reading.
  wire [LANES*UOP_W-1:0] bank_q;
  wire [LANE_W-1:0] wr_base = wr_ptr_reg[LANE_W-1:0];
  wire [ROW_W-1:0] wr_row = wr_ptr_reg[LANE_W+:ROW_W];
  wire [LANE_W-1:0] rd_base = head_ptr[LANE_W-1:0];
  wire [ROW_W-1:0] rd_row = head_ptr[LANE_W+:ROW_W];

  // banks below the base are one row further on
  wire [LANES-1:0] wr_wrap = ~({LANES{1'b1}} << wr_base);
  wire [LANES-1:0] rd_wrap = ~({LANES{1'b1}} << rd_base);

  genvar bank;
  generate
    for (bank = 0; bank < LANES; bank = bank + 1) begin : gen_bank
      localparam [LANE_W-1:0] BANK_ID = bank;
      reg [UOP_W-1:0] row_reg[0:ROWS-1];
      wire [LANE_W-1:0] src_lane = BANK_ID - wr_base;
      wire [ROW_W-1:0] bank_wr_row = wr_row + {{(ROW_W - 1) {1'b0}}, wr_wrap[bank]};
      wire [ROW_W-1:0] bank_rd_row = rd_row + {{(ROW_W - 1) {1'b0}}, rd_wrap[bank]};
      wire write = ~be_flush & group_valid[src_lane];

      always @(posedge clk) begin
        if (write) row_reg[bank_wr_row] <= group_uop[src_lane*UOP_W+:UOP_W];
      end

      assign bank_q[bank*UOP_W+:UOP_W] = row_reg[bank_rd_row];
    end
  endgenerate

  // NEXT OUTPUT GROUP
  // Stored micro-ops first, then the incoming group fills the lanes behind them.
  reg [LANES*UOP_W-1:0] next_lane;
  reg [LANES-1:0] next_valid;
  always @* begin : merge_proc
    integer lane;
    reg [LANE_W-1:0] bank_sel;
    reg [LANE_W-1:0] in_sel;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      bank_sel = rd_base + lane[LANE_W-1:0];
      in_sel   = lane[LANE_W-1:0] - avail[LANE_W-1:0];
      if (lane[NUM_W-1:0] < avail) next_lane[lane*UOP_W+:UOP_W] = bank_q[bank_sel*UOP_W+:UOP_W];
      else next_lane[lane*UOP_W+:UOP_W] = group_uop[in_sel*UOP_W+:UOP_W];
      next_valid[lane] = lane[NUM_W-1:0] < next_count;
    end
  end

  // CONTROL REGISTERS
  always @(posedge clk) begin
    if (!rst_n || be_flush) begin
      wr_ptr_reg    <= {PTR_W{1'b0}};
      rd_ptr_reg    <= {PTR_W{1'b0}};
      out_valid_reg <= {LANES{1'b0}};
      out_count_reg <= {NUM_W{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_reg + {{(PTR_W - NUM_W) {1'b0}}, in_count};
      if (load) begin
        rd_ptr_reg    <= head_ptr;
        out_valid_reg <= next_valid;
        out_count_reg <= next_count;
      end
    end
  end

  // OUTPUT LANES
  always @(posedge clk) begin : out_lane_proc
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (load && next_valid[lane]) out_lane_reg[lane*UOP_W+:UOP_W] <= next_lane[lane*UOP_W+:UOP_W];
    end
  end

  // Valid is forced low while in reset, before the first reset edge has cleared the register.
  assign m_uop_valid = out_valid_reg & {LANES{rst_n}};
  assign m_uop_lane  = out_lane_reg;
  assign uop_count   = fire ? out_count_reg : {NUM_W{1'b0}};

endmodule
