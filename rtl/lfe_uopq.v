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

    // trace group of up to two blocks in FTQ order, never in the same cycle as a decoded group
    input wire [           `LFE_UOPQ_IN-1:0] trace_valid,
    input wire [`LFE_UOPQ_IN*`LFE_UOP_W-1:0] trace_uop,

    // rename
    output wire [           `LFE_LANES-1:0] m_uop_valid,
    input  wire                             m_uop_ready,
    output wire [`LFE_LANES*`LFE_UOP_W-1:0] m_uop_lane,

    // events
    output wire [$clog2(`LFE_LANES+1)-1:0] uop_count
);

  localparam integer LANES = `LFE_LANES;
  localparam integer IN_LANES = `LFE_UOPQ_IN;
  localparam integer UOP_W = `LFE_UOP_W;
  localparam integer DEPTH = `LFE_UOPQ_DEPTH;
  localparam integer CNT_W = `LFE_UOPQ_CNT_W;
  localparam integer BANKS = IN_LANES;
  localparam integer ROWS = DEPTH / BANKS;  // entries per bank
  localparam integer BANK_W = $clog2(BANKS);
  localparam integer ROW_W = $clog2(ROWS);
  localparam integer LANE_W = $clog2(LANES);
  localparam integer NUM_W = LANE_W + 1;  // 0 to LANES
  localparam integer IN_NUM_W = BANK_W + 1;  // 0 to IN_LANES
  localparam [NUM_W-1:0] LANES_NUM = LANES[NUM_W-1:0];
  localparam [CNT_W-1:0] DEPTH_NUM = DEPTH[CNT_W-1:0];
  localparam integer ROW_MAX = ROWS - 1;
  localparam [ROW_W-1:0] ROW_LAST = ROW_MAX[ROW_W-1:0];

  // A position is a row and a bank. The depth need not be a power of two, so the row wraps at
  // ROWS and the occupancy is kept in its own counter.
  function [ROW_W-1:0] row_inc;
    input [ROW_W-1:0] row;
    begin
      row_inc = (row == ROW_LAST) ? {ROW_W{1'b0}} : row + {{(ROW_W - 1) {1'b0}}, 1'b1};
    end
  endfunction

  function [ROW_W+BANK_W-1:0] advance;
    input [ROW_W+BANK_W-1:0] pos;
    input [IN_NUM_W-1:0] step;
    reg [BANK_W:0] sum;
    begin
      sum = {1'b0, pos[BANK_W-1:0]} + step;
      advance = {sum[BANK_W] ? row_inc(pos[BANK_W+:ROW_W]) : pos[BANK_W+:ROW_W], sum[BANK_W-1:0]};
    end
  endfunction

  // STATE
  reg  [ROW_W+BANK_W-1:0] wr_pos_reg;
  reg  [ROW_W+BANK_W-1:0] rd_pos_reg;  // first micro-op of the output register
  reg  [       CNT_W-1:0] occupancy_reg;
  reg  [       LANES-1:0] out_valid_reg;
  reg  [       NUM_W-1:0] out_count_reg;
  reg  [ LANES*UOP_W-1:0] out_lane_reg;

  // INPUT SELECT
  // The two sources are never valid together. The decoded group's valid comes from a register,
  // so each lane's own valid bit selects that lane's source, and the late trace valid drives
  // only the counts. A lane with neither valid bit is never written, so no single select needs
  // to fan out to every lane.
  wire [    IN_LANES-1:0] group_valid = {{(IN_LANES - LANES) {1'b0}}, in_valid} | trace_valid;
  reg  [IN_LANES*UOP_W-1:0] group_uop;

  always @* begin : select_proc
    integer lane;
    group_uop = trace_uop;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (in_valid[lane]) group_uop[lane*UOP_W+:UOP_W] = in_uop[lane*UOP_W+:UOP_W];
    end
  end

  // INPUT COUNT
  reg [IN_NUM_W-1:0] in_count;
  always @* begin : count_proc
    integer lane;
    in_count = {IN_NUM_W{1'b0}};
    for (lane = 0; lane < IN_LANES; lane = lane + 1) begin
      in_count = in_count + {{BANK_W{1'b0}}, group_valid[lane]};
    end
  end

  // OCCUPANCY
  // The output register holds copies of the oldest entries, which stay in the banks until
  // they transfer, so the occupancy counts them.
  wire fire = m_uop_valid[0] & m_uop_ready;
  wire load = ~out_valid_reg[0] | m_uop_ready;
  wire [NUM_W-1:0] leave = fire ? out_count_reg : {NUM_W{1'b0}};

  assign free_count = DEPTH_NUM - occupancy_reg;

  // HEAD AFTER TRANSFER
  // out_count_reg is zero while the output is empty, so head_pos is also the head then.
  wire [ROW_W+BANK_W-1:0] head_pos = advance(rd_pos_reg, {{(IN_NUM_W - NUM_W) {1'b0}}, out_count_reg});
  wire [CNT_W-1:0] stored = occupancy_reg - {{(CNT_W - NUM_W) {1'b0}}, out_count_reg};
  wire [NUM_W-1:0] avail = (stored >= {{(CNT_W - NUM_W) {1'b0}}, LANES_NUM}) ?
                           LANES_NUM : stored[NUM_W-1:0];
  wire [IN_NUM_W:0] total = {{(IN_NUM_W + 1 - NUM_W) {1'b0}}, avail} + {1'b0, in_count};
  wire [NUM_W-1:0] next_count = (total >= {{(IN_NUM_W + 1 - NUM_W) {1'b0}}, LANES_NUM}) ?
                                LANES_NUM : total[NUM_W-1:0];

  // BANKS
  // Position p lives in bank p % BANKS, so one group of up to BANKS consecutive micro-ops
  // touches every bank at most once, for writing and for reading.
  wire [BANKS*UOP_W-1:0] bank_q;
  wire [BANK_W-1:0] wr_base = wr_pos_reg[BANK_W-1:0];
  wire [ROW_W-1:0] wr_row = wr_pos_reg[BANK_W+:ROW_W];
  wire [BANK_W-1:0] rd_base = head_pos[BANK_W-1:0];
  wire [ROW_W-1:0] rd_row = head_pos[BANK_W+:ROW_W];

  // banks below the base are one row further on
  wire [BANKS-1:0] wr_wrap = ~({BANKS{1'b1}} << wr_base);
  wire [BANKS-1:0] rd_wrap = ~({BANKS{1'b1}} << rd_base);

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : gen_bank
      localparam [BANK_W-1:0] BANK_ID = bank;
      reg [UOP_W-1:0] row_reg[0:ROWS-1];
      wire [BANK_W-1:0] src_lane = BANK_ID - wr_base;
      wire [ROW_W-1:0] bank_wr_row = wr_wrap[bank] ? row_inc(wr_row) : wr_row;
      wire [ROW_W-1:0] bank_rd_row = rd_wrap[bank] ? row_inc(rd_row) : rd_row;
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
    reg [BANK_W-1:0] bank_sel;
    reg [LANE_W-1:0] in_sel;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      bank_sel = rd_base + lane[BANK_W-1:0];
      in_sel   = lane[LANE_W-1:0] - avail[LANE_W-1:0];
      if (lane[NUM_W-1:0] < avail) next_lane[lane*UOP_W+:UOP_W] = bank_q[bank_sel*UOP_W+:UOP_W];
      else next_lane[lane*UOP_W+:UOP_W] = group_uop[in_sel*UOP_W+:UOP_W];
      next_valid[lane] = lane[NUM_W-1:0] < next_count;
    end
  end

  // CONTROL REGISTERS
  always @(posedge clk) begin
    if (!rst_n || be_flush) begin
      wr_pos_reg    <= {(ROW_W + BANK_W) {1'b0}};
      rd_pos_reg    <= {(ROW_W + BANK_W) {1'b0}};
      occupancy_reg <= {CNT_W{1'b0}};
      out_valid_reg <= {LANES{1'b0}};
      out_count_reg <= {NUM_W{1'b0}};
    end else begin
      wr_pos_reg    <= advance(wr_pos_reg, in_count);
      occupancy_reg <= occupancy_reg + {{(CNT_W - IN_NUM_W) {1'b0}}, in_count} -
          {{(CNT_W - NUM_W) {1'b0}}, leave};
      if (load) begin
        rd_pos_reg    <= head_pos;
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
  assign uop_count   = leave;

endmodule
