// One block's return-stack actions applied to the top of a stack state.
`include "lfe_defs.vh"

module lfe_ras_apply #(
    parameter integer ADDR_W = 63
) (
    input wire [`LFE_RAS_DEPTH_W-1:0] base_depth,
    input wire [          ADDR_W-1:0] base_top,    // slot depth - 1
    input wire [          ADDR_W-1:0] base_below,  // slot depth - 2
    input wire [          ADDR_W-1:0] base_deep,   // slot depth - 3

    input wire [       `LFE_RAS_PCNT_W-1:0] pcnt,
    input wire [`LFE_RAS_PUSHES*ADDR_W-1:0] push_addr,  // embedded pushes in order
    input wire [         `LFE_RAS_OP_W-1:0] exit_op,
    input wire [                ADDR_W-1:0] exit_addr,

    output reg  [      `LFE_RAS_DEPTH_W-1:0] depth,
    output wire [                ADDR_W-1:0] top,
    output wire [                ADDR_W-1:0] below,
    output wire                              below_deep,  // below is base_deep
    output wire                              below_own,   // below is a push of the block
    output wire [                ADDR_W-1:0] deep,        // slot depth - 3
    output wire                              deep_base,   // deep is base_deep or below it
    output reg  [       `LFE_RAS_PCNT_W-1:0] len,         // pushes written
    output reg  [     `LFE_RAS_PUSHES*5-1:0] slots,
    output wire [`LFE_RAS_PUSHES*ADDR_W-1:0] addrs
);

  localparam integer DEPTH_W = `LFE_RAS_DEPTH_W;
  localparam integer PUSHES = `LFE_RAS_PUSHES;
  localparam integer STEPS = PUSHES + 2;
  localparam integer SRCS = 8;
  localparam [DEPTH_W-1:0] DEPTH_ONE = {{(DEPTH_W - 1) {1'b0}}, 1'b1};
  localparam [DEPTH_W-1:0] DEPTH_MAX = {DEPTH_W{1'b1}};
  localparam [DEPTH_W-1:0] DEPTH_ZERO = {DEPTH_W{1'b0}};
  localparam [`LFE_RAS_PCNT_W-1:0] LEN_MAX = 2'd3;

  // value sources, one-hot
  localparam [SRCS-1:0] SRC_TOP = 8'b0000_0001;
  localparam [SRCS-1:0] SRC_BELOW = 8'b0000_0010;
  localparam [SRCS-1:0] SRC_DEEP = 8'b0000_0100;
  localparam [SRCS-1:0] SRC_PUSH0 = 8'b0000_1000;
  localparam [SRCS-1:0] SRC_EXIT = 8'b0100_0000;
  localparam [SRCS-1:0] SRC_ZERO = 8'b1000_0000;
  localparam [SRCS-1:0] SRC_OWN = 8'b0111_1000;

  // ACTIONS IN ORDER
  // Steps 0 to 2 are the embedded pushes, step 3 the exit's push or pop, and step 4 the push of
  // a CORET. A push at depth 63 writes slot 31 and moves nothing. A pop can only be the exit's,
  // so the slot three below the top is never needed after it. Only the sources of the values
  // are tracked through the steps, so each value passes a single select.
  reg                       do_push;
  reg                       do_pop;
  reg     [       SRCS-1:0] step_src;
  reg     [       SRCS-1:0] top_src;
  reg     [       SRCS-1:0] below_src;
  reg     [       SRCS-1:0] deep_src;
  reg     [PUSHES*SRCS-1:0] push_src;
  integer                   k;

  always @* begin
    depth     = base_depth;
    top_src   = SRC_TOP;
    below_src = SRC_BELOW;
    deep_src  = SRC_DEEP;
    len       = {`LFE_RAS_PCNT_W{1'b0}};
    slots     = {PUSHES * 5{1'b0}};
    push_src  = {PUSHES * SRCS{1'b0}};
    for (k = 0; k < STEPS; k = k + 1) begin
      if (k < PUSHES) begin
        do_push  = k < pcnt;
        do_pop   = 1'b0;
        step_src = SRC_PUSH0 << k;
      end else if (k == PUSHES) begin
        do_push  = exit_op == `LFE_RAS_PUSH;
        do_pop   = (exit_op == `LFE_RAS_POP) || (exit_op == `LFE_RAS_POP_PUSH);
        step_src = SRC_EXIT;
      end else begin
        do_push  = exit_op == `LFE_RAS_POP_PUSH;
        do_pop   = 1'b0;
        step_src = SRC_EXIT;
      end

      if (do_push && (len != LEN_MAX)) begin
        slots[len*5+:5] = depth[4:0];
        push_src[len*SRCS+:SRCS] = step_src;
        len = len + 1'b1;
        if (depth != DEPTH_MAX) begin
          deep_src  = below_src;
          below_src = top_src;
          top_src   = step_src;
          depth     = depth + DEPTH_ONE;
        end
      end else if (do_pop && (depth != DEPTH_ZERO)) begin
        depth     = depth - DEPTH_ONE;
        top_src   = (depth == DEPTH_ZERO) ? SRC_ZERO : below_src;
        below_src = deep_src;
        deep_src  = SRC_ZERO;
      end
    end
  end

  // VALUE SELECT
  wire [SRCS*ADDR_W-1:0] values = {
    {ADDR_W{1'b0}},
    exit_addr,
    push_addr[2*ADDR_W+:ADDR_W],
    push_addr[ADDR_W+:ADDR_W],
    push_addr[0+:ADDR_W],
    base_deep,
    base_below,
    base_top
  };

  function [ADDR_W-1:0] pick;
    input [SRCS-1:0] src;
    input [SRCS*ADDR_W-1:0] from;
    integer s;
    begin
      pick = {ADDR_W{1'b0}};
      for (s = 0; s < SRCS; s = s + 1) begin
        pick = pick | ({ADDR_W{src[s]}} & from[s*ADDR_W+:ADDR_W]);
      end
    end
  endfunction

  assign top = pick(top_src, values);
  assign below = pick(below_src, values);
  assign deep = pick(deep_src, values);
  assign below_deep = below_src[2];
  assign below_own = |(below_src & SRC_OWN);
  assign deep_base = deep_src[2] || deep_src[7];

  genvar g;
  generate
    for (g = 0; g < PUSHES; g = g + 1) begin : gen_addr
      assign addrs[g*ADDR_W+:ADDR_W] = pick(push_src[g*SRCS+:SRCS], values);
    end
  endgenerate

endmodule
