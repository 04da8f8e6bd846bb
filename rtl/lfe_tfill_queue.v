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

    output wire drop,  // a queued line was cleared, killed or pushed out
    output wire spill  // a push into a full queue pushed out the oldest line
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
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};

  // STATE
  // Lines stay in the slot they were pushed into, and an age matrix orders them. A killed line
  // then frees its slot at once instead of holding a place until it reaches the head.
  reg [DEPTH-1:0] live_reg;  // slot holds a line to write
  reg [DEPTH-1:0] older_reg[0:DEPTH-1];  // [i][j]: slot i was pushed before slot j
  // Only the bound checker reads the count.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CNT_W-1:0] count_reg;  // live lines
  /* verilator lint_on UNUSEDSIGNAL */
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
  reg  [DEPTH-1:0] head_sel;
  reg  [PTR_W-1:0] head_ptr;

  always @* begin : head_find
    integer i;
    integer j;
    reg [DEPTH-1:0] ahead;
    head_ptr = {PTR_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      for (j = 0; j < DEPTH; j = j + 1) ahead[j] = older_reg[j][i];
      head_sel[i] = live_reg[i] && !(|(ahead & live_reg));
      if (head_sel[i]) head_ptr = head_ptr | i[PTR_W-1:0];
    end
  end

  assign wr_valid = |(head_sel & ~cut);
  assign wr_line  = line_reg[head_ptr];

  // PUSH
  // A push takes the lowest free slot. Only when every line stays does it push out the oldest.
  wire send = wr_valid && wr_ready;
  wire [DEPTH-1:0] remain = live_reg & ~cut & ~(head_sel &{DEPTH{send}});
  wire push = push_valid && !clear;
  assign spill = push && (&remain);

  reg [DEPTH-1:0] push_sel;

  always @* begin : slot_pick
    integer i;
    reg found;
    push_sel = {DEPTH{1'b0}};
    found = 1'b0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (!remain[i] && !found) begin
        push_sel[i] = 1'b1;
        found = 1'b1;
      end
    end
    if (spill) push_sel = head_sel;
  end

  wire [DEPTH-1:0] live_next = remain | (push_sel & {DEPTH{push}});

  assign drop = (|cut) || spill;

  // ORDER
  reg [CNT_W-1:0] count_next;

  always @* begin : live_count
    integer i;
    count_next = {CNT_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      count_next = count_next + (live_next[i] ? CNT_ONE : {CNT_W{1'b0}});
    end
  end

  always @(posedge clk) begin : order_update
    integer i;
    if (!rst_n) begin
      live_reg  <= {DEPTH{1'b0}};
      count_reg <= {CNT_W{1'b0}};
      for (i = 0; i < DEPTH; i = i + 1) older_reg[i] <= {DEPTH{1'b0}};
    end else begin
      live_reg  <= live_next;
      count_reg <= count_next;
      if (push) begin
        for (i = 0; i < DEPTH; i = i + 1) begin
          older_reg[i] <= push_sel[i] ? {DEPTH{1'b0}} : older_reg[i] | push_sel;
        end
      end
    end
  end

  // Line payload is read only while its live bit is set, so it is not reset.
  always @(posedge clk) begin : line_write
    integer i;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (push && push_sel[i]) line_reg[i] <= push_line;
    end
  end

endmodule
