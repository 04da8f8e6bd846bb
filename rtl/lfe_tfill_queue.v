// Trace fill write queue: completed lines waiting for the trace cache, oldest dropped when full.
`include "lfe_defs.vh"

module lfe_tfill_queue #(
    parameter integer DEPTH = 4
) (
    input wire clk,
    input wire rst_n,

    // fence.i, sfence.vma or the chicken bit
    input wire clear,

    // I-cache kill broadcast
    input wire                     kill_valid,
    input wire [`LFE_IC_SET_W-1:0] kill_set,
    input wire [`LFE_IC_WAY_W-1:0] kill_way,

    // completed line from the builder
    input wire                  push_valid,
    input wire [`LFE_TFL_W-1:0] push_line,

    // trace-cache write
    output wire                  wr_valid,
    input  wire                  wr_ready,
    output wire [`LFE_TFL_W-1:0] wr_line,

    output wire drop  // a queued line was cleared, killed or pushed out
);

  localparam integer TFL_W = `LFE_TFL_W;
  localparam integer SRCS = `LFE_TC_SRCS;
  localparam integer SRC_W = `LFE_TC_SRC_W;
  localparam integer SET_W = `LFE_IC_SET_W;
  localparam integer WAY_W = `LFE_IC_WAY_W;
  localparam integer SRC_SET_LSB = 1;
  localparam integer SRC_WAY_LSB = SRC_SET_LSB + SET_W;
  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_INT = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_PTR = LAST_INT[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE = {{(PTR_W - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0] FULL_CNT = DEPTH[CNT_W-1:0];

  function [PTR_W-1:0] ptr_inc;
    input [PTR_W-1:0] ptr;
    begin
      ptr_inc = (ptr == LAST_PTR) ? {PTR_W{1'b0}} : ptr + PTR_ONE;
    end
  endfunction

  // STATE
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;
  reg [CNT_W-1:0] count_reg;
  reg [DEPTH-1:0] live_reg;  // slot still holds a line to write
  reg [TFL_W-1:0] line_reg[0:DEPTH-1];

  // KILL AND CLEAR
  reg [DEPTH-1:0] killed;

  always @* begin : kill_match
    integer e;
    integer s;
    reg [SRC_W-1:0] src;
    for (e = 0; e < DEPTH; e = e + 1) begin
      killed[e] = 1'b0;
      for (s = 0; s < SRCS; s = s + 1) begin
        src = line_reg[e][`LFE_TFL_SRC_LSB+s*SRC_W+:SRC_W];
        if (src[0] && (src[SRC_SET_LSB+:SET_W] == kill_set) &&
            (src[SRC_WAY_LSB+:WAY_W] == kill_way)) begin
          killed[e] = 1'b1;
        end
      end
    end
  end

  wire [DEPTH-1:0] cut = clear ? live_reg : live_reg & killed & {DEPTH{kill_valid}};

  // HEAD
  // A line is never offered in the cycle that kills or clears it, so the trace cache does not
  // accept a line it would have to cancel at once.
  wire             empty = count_reg == {CNT_W{1'b0}};
  wire             full = count_reg == FULL_CNT;
  wire             head_live = live_reg[head_reg];

  assign wr_valid = !empty && head_live && !cut[head_reg];
  assign wr_line  = line_reg[head_reg];

  wire send = wr_valid && wr_ready;
  wire skip = !empty && !head_live;  // a killed line leaves without a write
  wire pop = send || skip;
  wire push = push_valid && !clear;
  wire spill = push && full && !pop;  // oldest line dropped for the new one
  wire advance = pop || spill;

  assign drop = (|cut) || spill;

  // POINTERS
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {CNT_W{1'b0}};
    end else begin
      if (advance) head_reg <= ptr_inc(head_reg);
      if (push) tail_reg <= ptr_inc(tail_reg);
      if (push && !advance) count_reg <= count_reg + CNT_ONE;
      else if (!push && advance) count_reg <= count_reg - CNT_ONE;
    end
  end

  // A spill leaves the head and tail on the same slot, so the push is applied last.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      live_reg <= {DEPTH{1'b0}};
    end else begin : live_update
      reg [DEPTH-1:0] live;
      live = live_reg & ~cut;
      if (advance) live[head_reg] = 1'b0;
      if (push) live[tail_reg] = 1'b1;
      live_reg <= live;
    end
  end

  // Line payload is read only while its live bit is set, so it is not reset.
  always @(posedge clk) begin
    if (push) line_reg[tail_reg] <= push_line;
  end

endmodule
