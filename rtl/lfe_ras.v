// Return-address stack: commit stack, speculative push buffer and per-block checkpoints.
`include "lfe_defs.vh"

module lfe_ras (
    input wire clk,
    input wire rst_n,

    // speculative top
    output wire [       `LFE_VA_W-1:0] top_addr,
    output wire [`LFE_RAS_DEPTH_W-1:0] top_depth,
    output wire [ `LFE_RAS_CKPT_W-1:0] ckpt,
    output wire [ `LFE_RAS_CKPT_W-1:0] commit_ckpt, // committed state after this cycle's commit

    // repair, then the action of the block
    input wire                       restore_valid,
    input wire [`LFE_RAS_CKPT_W-1:0] restore_ckpt,
    input wire                       act_valid,
    input wire [                1:0] act_op,
    /* verilator lint_off UNUSEDSIGNAL */
    // bit 0 of a return address is always zero and is not stored
    input wire [      `LFE_VA_W-1:0] act_addr,
    /* verilator lint_on UNUSEDSIGNAL */

    // committed action
    input wire                 commit_valid,
    input wire [          1:0] commit_op,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`LFE_VA_W-1:0] commit_addr
    /* verilator lint_on UNUSEDSIGNAL */
);

  // WIDTHS
  localparam integer VA_W = `LFE_VA_W;
  localparam integer ADDR_W = VA_W - 1;  // VA[63:1]
  localparam integer DEPTH_W = `LFE_RAS_DEPTH_W;
  localparam integer STACK = 32;
  localparam integer SLOT_W = 5;
  localparam integer ENTRIES = 64;
  localparam integer IDX_W = 6;
  localparam integer PTR_W = IDX_W + 1;  // index and generation

  localparam [DEPTH_W-1:0] DEPTH_ONE = {{(DEPTH_W - 1) {1'b0}}, 1'b1};
  localparam [DEPTH_W-1:0] DEPTH_MAX = {DEPTH_W{1'b1}};
  localparam [DEPTH_W-1:0] DEPTH_ZERO = {DEPTH_W{1'b0}};
  localparam [PTR_W-1:0] PTR_ONE = {{(PTR_W - 1) {1'b0}}, 1'b1};
  localparam [SLOT_W-1:0] SLOT_ONE = {{(SLOT_W - 1) {1'b0}}, 1'b1};
  localparam [SLOT_W-1:0] SLOT_TWO = {{(SLOT_W - 2) {1'b0}}, 2'b10};

  // checkpoint fields
  localparam integer CKPT_DEPTH_LSB = 0;
  localparam integer CKPT_PTR_LSB = DEPTH_W;

  // actions
  localparam [1:0] OP_PUSH = 2'd1;
  localparam [1:0] OP_POP = 2'd2;
  localparam [1:0] OP_POP_PUSH = 2'd3;

  // STATE
  reg [DEPTH_W-1:0] depth_reg;  // speculative depth
  reg [PTR_W-1:0] alloc_ptr_reg;  // next buffer entry to allocate
  reg [ADDR_W-1:0] top_reg;
  reg [DEPTH_W-1:0] commit_depth_reg;
  reg [PTR_W-1:0] commit_ptr_reg;  // oldest buffer entry not yet committed

  reg [ADDR_W-1:0] buf_addr_reg[0:ENTRIES-1];
  reg [SLOT_W-1:0] buf_slot_reg[0:ENTRIES-1];
  reg [ADDR_W-1:0] stack_reg[0:STACK-1];

  // COMMITTED ACTION
  wire commit_push = commit_valid && (commit_op == OP_PUSH || commit_op == OP_POP_PUSH);
  wire commit_pop = commit_valid && (commit_op == OP_POP || commit_op == OP_POP_PUSH);
  wire [DEPTH_W-1:0] commit_popped = (commit_pop && commit_depth_reg != DEPTH_ZERO) ?
                                     commit_depth_reg - DEPTH_ONE : commit_depth_reg;
  wire [DEPTH_W-1:0] commit_depth_next = (commit_push && commit_popped != DEPTH_MAX) ?
                                         commit_popped + DEPTH_ONE : commit_popped;
  wire [SLOT_W-1:0] commit_slot = commit_popped[SLOT_W-1:0];
  wire [PTR_W-1:0] commit_ptr_next = commit_push ? commit_ptr_reg + PTR_ONE : commit_ptr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_depth_reg <= DEPTH_ZERO;
      commit_ptr_reg   <= {PTR_W{1'b0}};
    end else begin
      commit_depth_reg <= commit_depth_next;
      commit_ptr_reg   <= commit_ptr_next;
    end
  end

  // A commit stack slot is read only after a push has written it since reset.
  always @(posedge clk) begin
    if (commit_push) begin
      stack_reg[commit_slot] <= commit_addr[VA_W-1:1];
    end
  end

  assign commit_ckpt[CKPT_DEPTH_LSB+:DEPTH_W] = commit_depth_next;
  assign commit_ckpt[CKPT_PTR_LSB+:PTR_W] = commit_ptr_next;

  // RESTORED STATE
  // The override that drives restore_valid settles late in P1, so the restored and the
  // current state are searched side by side and restore_valid and the action only select.
  wire [DEPTH_W-1:0] rst_depth = restore_ckpt[CKPT_DEPTH_LSB+:DEPTH_W];
  wire [PTR_W-1:0] rst_ptr = restore_ckpt[CKPT_PTR_LSB+:PTR_W];
  wire [DEPTH_W-1:0] base_depth = restore_valid ? rst_depth : depth_reg;
  wire [PTR_W-1:0] base_ptr = restore_valid ? rst_ptr : alloc_ptr_reg;

  // LIVE BUFFER ENTRIES
  // The live range runs from the commit pointer up to the allocation pointer of the state.
  // An entry that the commit frees in this cycle stays in the range, because the commit stack
  // is written only at the edge.
  wire [IDX_W-1:0] live_lo = commit_ptr_reg[IDX_W-1:0];
  wire [IDX_W-1:0] cur_hi = alloc_ptr_reg[IDX_W-1:0];
  wire [IDX_W-1:0] rst_hi = rst_ptr[IDX_W-1:0];
  wire cur_wrap = alloc_ptr_reg[IDX_W] != commit_ptr_reg[IDX_W];
  wire rst_wrap = rst_ptr[IDX_W] != commit_ptr_reg[IDX_W];

  reg [ENTRIES-1:0] cur_live;
  reg [ENTRIES-1:0] cur_below;
  reg [ENTRIES-1:0] rst_live;
  reg [ENTRIES-1:0] rst_below;
  integer i;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      cur_below[i] = i < cur_hi;
      rst_below[i] = i < rst_hi;
      if (cur_wrap) cur_live[i] = (i >= live_lo) || (i < cur_hi);
      else cur_live[i] = (i >= live_lo) && (i < cur_hi);
      if (rst_wrap) rst_live[i] = (i >= live_lo) || (i < rst_hi);
      else rst_live[i] = (i >= live_lo) && (i < rst_hi);
    end
  end

  reg [ENTRIES*SLOT_W-1:0] entry_slot;
  reg [ENTRIES*ADDR_W-1:0] entry_addr;
  integer e;

  always @* begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      entry_slot[e*SLOT_W+:SLOT_W] = buf_slot_reg[e];
      entry_addr[e*ADDR_W+:ADDR_W] = buf_addr_reg[e];
    end
  end

  // SLOT SEARCH
  // keep: the top slot of a state; popped: the slot below it. The current state's top is
  // top_reg itself, so it needs no search.
  wire [SLOT_W-1:0] cur_popped_slot = depth_reg[SLOT_W-1:0] - SLOT_TWO;
  wire [SLOT_W-1:0] rst_keep_slot = rst_depth[SLOT_W-1:0] - SLOT_ONE;
  wire [SLOT_W-1:0] rst_popped_slot = rst_depth[SLOT_W-1:0] - SLOT_TWO;
  wire              cur_popped_found;
  wire              rst_keep_found;
  wire              rst_popped_found;
  wire [ADDR_W-1:0] cur_popped_buf;
  wire [ADDR_W-1:0] rst_keep_buf;
  wire [ADDR_W-1:0] rst_popped_buf;

  lfe_ras_find #(
      .ENTRIES(ENTRIES),
      .SLOT_W (SLOT_W),
      .ADDR_W (ADDR_W)
  ) u_find_cur_popped (
      .slot       (cur_popped_slot),
      .live       (cur_live),
      .below_alloc(cur_below),
      .entry_slot (entry_slot),
      .entry_addr (entry_addr),
      .found      (cur_popped_found),
      .addr       (cur_popped_buf)
  );

  lfe_ras_find #(
      .ENTRIES(ENTRIES),
      .SLOT_W (SLOT_W),
      .ADDR_W (ADDR_W)
  ) u_find_rst_keep (
      .slot       (rst_keep_slot),
      .live       (rst_live),
      .below_alloc(rst_below),
      .entry_slot (entry_slot),
      .entry_addr (entry_addr),
      .found      (rst_keep_found),
      .addr       (rst_keep_buf)
  );

  lfe_ras_find #(
      .ENTRIES(ENTRIES),
      .SLOT_W (SLOT_W),
      .ADDR_W (ADDR_W)
  ) u_find_rst_popped (
      .slot       (rst_popped_slot),
      .live       (rst_live),
      .below_alloc(rst_below),
      .entry_slot (entry_slot),
      .entry_addr (entry_addr),
      .found      (rst_popped_found),
      .addr       (rst_popped_buf)
  );

  // Without a live writer the slot holds the commit stack's value.
  wire [ADDR_W-1:0] cur_popped_addr = cur_popped_found ? cur_popped_buf :
                                      stack_reg[cur_popped_slot];
  wire [ADDR_W-1:0] rst_keep_addr = rst_keep_found ? rst_keep_buf : stack_reg[rst_keep_slot];
  wire [ADDR_W-1:0] rst_popped_addr = rst_popped_found ? rst_popped_buf :
                                      stack_reg[rst_popped_slot];

  // RESULTS PER STATE
  // An empty stack and a stack of one pop to a zero top. A push at depth 63 writes slot 31
  // and leaves the top at slot 30.
  wire cur_empty = depth_reg == DEPTH_ZERO;
  wire cur_single = depth_reg == DEPTH_ONE;
  wire cur_full = depth_reg == DEPTH_MAX;
  wire rst_empty = rst_depth == DEPTH_ZERO;
  wire rst_single = rst_depth == DEPTH_ONE;
  wire rst_full = rst_depth == DEPTH_MAX;

  wire [DEPTH_W-1:0] cur_depth_dec = cur_empty ? DEPTH_ZERO : depth_reg - DEPTH_ONE;
  wire [DEPTH_W-1:0] cur_depth_inc = cur_full ? DEPTH_MAX : depth_reg + DEPTH_ONE;
  wire [DEPTH_W-1:0] cur_depth_swap = cur_empty ? DEPTH_ONE : depth_reg;
  wire [DEPTH_W-1:0] rst_depth_dec = rst_empty ? DEPTH_ZERO : rst_depth - DEPTH_ONE;
  wire [DEPTH_W-1:0] rst_depth_inc = rst_full ? DEPTH_MAX : rst_depth + DEPTH_ONE;
  wire [DEPTH_W-1:0] rst_depth_swap = rst_empty ? DEPTH_ONE : rst_depth;

  wire [ADDR_W-1:0] rst_keep_top = rst_empty ? {ADDR_W{1'b0}} : rst_keep_addr;
  wire [ADDR_W-1:0] cur_pop_top = (cur_empty || cur_single) ? {ADDR_W{1'b0}} : cur_popped_addr;
  wire [ADDR_W-1:0] rst_pop_top = (rst_empty || rst_single) ? {ADDR_W{1'b0}} : rst_popped_addr;

  wire [PTR_W-1:0] cur_ptr_inc = alloc_ptr_reg + PTR_ONE;
  wire [PTR_W-1:0] rst_ptr_inc = rst_ptr + PTR_ONE;

  // LATE SELECT
  wire act_push = act_valid && (act_op == OP_PUSH || act_op == OP_POP_PUSH);
  wire act_pop = act_valid && (act_op == OP_POP || act_op == OP_POP_PUSH);
  wire base_full = restore_valid ? rst_full : cur_full;
  wire push_moves = act_push && (act_pop || !base_full);

  reg [DEPTH_W-1:0] depth_next;
  reg [ADDR_W-1:0] top_next;
  reg [SLOT_W-1:0] push_slot;  // depth before the push, after the pop

  always @* begin
    if (act_push && act_pop) begin
      depth_next = restore_valid ? rst_depth_swap : cur_depth_swap;
      push_slot  = restore_valid ? rst_depth_dec[SLOT_W-1:0] : cur_depth_dec[SLOT_W-1:0];
    end else if (act_push) begin
      depth_next = restore_valid ? rst_depth_inc : cur_depth_inc;
      push_slot  = base_depth[SLOT_W-1:0];
    end else if (act_pop) begin
      depth_next = restore_valid ? rst_depth_dec : cur_depth_dec;
      push_slot  = base_depth[SLOT_W-1:0];
    end else begin
      depth_next = base_depth;
      push_slot  = base_depth[SLOT_W-1:0];
    end
  end

  always @* begin
    if (push_moves) top_next = act_addr[VA_W-1:1];
    else if (act_pop) top_next = restore_valid ? rst_pop_top : cur_pop_top;
    else top_next = restore_valid ? rst_keep_top : top_reg;
  end

  wire [PTR_W-1:0] alloc_ptr_next = act_push ? (restore_valid ? rst_ptr_inc : cur_ptr_inc) :
                                    base_ptr;

  always @(posedge clk) begin
    if (!rst_n) begin
      depth_reg     <= DEPTH_ZERO;
      alloc_ptr_reg <= {PTR_W{1'b0}};
      top_reg       <= {ADDR_W{1'b0}};
    end else begin
      depth_reg     <= depth_next;
      alloc_ptr_reg <= alloc_ptr_next;
      top_reg       <= top_next;
    end
  end

  // Buffer entries are read only inside the live range, so they are not reset.
  always @(posedge clk) begin
    if (act_push) begin
      buf_addr_reg[base_ptr[IDX_W-1:0]] <= act_addr[VA_W-1:1];
      buf_slot_reg[base_ptr[IDX_W-1:0]] <= push_slot;
    end
  end

  // OUTPUTS
  assign top_addr = {top_reg, 1'b0};
  assign top_depth = depth_reg;
  assign ckpt[CKPT_DEPTH_LSB+:DEPTH_W] = depth_reg;
  assign ckpt[CKPT_PTR_LSB+:PTR_W] = alloc_ptr_reg;

endmodule
