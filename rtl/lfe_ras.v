// Return-address stack: commit stack, speculative push buffer and per-block checkpoints.
`include "lfe_defs.vh"

module lfe_ras (
    input wire clk,
    input wire rst_n,

    // speculative state
    output wire [       `LFE_VA_W-1:0] top_addr,
    output wire [`LFE_RAS_DEPTH_W-1:0] top_depth,
    output wire [ `LFE_RAS_CKPT_W-1:0] ckpt,

    // advance from P0 with the micro-BTB summary, of a pair's second block when adv_pair is set
    input wire                       adv_valid,
    input wire                       adv_pair,
    input wire [`LFE_RAS_PCNT_W-1:0] adv_pcnt,
    /* verilator lint_off UNUSEDSIGNAL */
    // bit 0 of a return address is always zero and is not stored
    input wire [      `LFE_VA_W-1:0] adv_ptop,
    input wire [  `LFE_RAS_OP_W-1:0] adv_op,
    input wire [      `LFE_VA_W-1:0] adv_addr,

    // full actions of the block in P1
    input  wire [          `LFE_RAS_PCNT_W-1:0] p1_pcnt,
    input  wire [`LFE_RAS_PUSHES*`LFE_VA_W-1:0] p1_push,
    input  wire [            `LFE_RAS_OP_W-1:0] p1_op,
    input  wire [                `LFE_VA_W-1:0] p1_addr,
    input  wire [                `LFE_VA_W-1:0] p1_ptop,
    output wire                                 p1_differs,
    input  wire                                 ovr_valid,

    // full actions of a pair's second block in P1B
    input  wire [          `LFE_RAS_PCNT_W-1:0] p1b_pcnt,
    input  wire [`LFE_RAS_PUSHES*`LFE_VA_W-1:0] p1b_push,
    input  wire [            `LFE_RAS_OP_W-1:0] p1b_op,
    input  wire [                `LFE_VA_W-1:0] p1b_addr,
    input  wire [                `LFE_VA_W-1:0] p1b_ptop,
    output wire                                 p1b_differs,
    input  wire                                 p1b_ovr_valid,

    // repair
    input wire                       rep_valid,
    input wire [`LFE_RAS_CKPT_W-1:0] rep_ckpt,
    input wire [`LFE_RAS_PCNT_W-1:0] rep_pcnt,
    input wire [  `LFE_RAS_OP_W-1:0] rep_op,
    input wire                       rep_addr_own,  // exit push from the block's own entry
    input wire [      `LFE_VA_W-1:0] rep_addr,
    /* verilator lint_on UNUSEDSIGNAL */

    // committed blocks that pushed, older and younger
    input wire commit_valid,
    input wire commit2_valid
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
  localparam integer PUSHES = `LFE_RAS_PUSHES;
  localparam integer LEN_W = `LFE_RAS_PCNT_W;

  // A stack value carries a tag naming the buffer entry and push it stands for while P0 has
  // written only a placeholder there: {pending, entry, push, address}. A known value has a
  // zero tag.
  localparam integer NUM_W = 2;
  localparam integer TAG_W = 1 + IDX_W + NUM_W;
  localparam integer VAL_W = ADDR_W + TAG_W;
  localparam integer NUM_LSB = ADDR_W;
  localparam integer IDX_LSB = ADDR_W + NUM_W;
  localparam integer PEND_BIT = VAL_W - 1;

  localparam [DEPTH_W-1:0] DEPTH_ZERO = {DEPTH_W{1'b0}};
  localparam [SLOT_W-1:0] SLOT_ONE = {{(SLOT_W - 1) {1'b0}}, 1'b1};
  localparam [SLOT_W-1:0] SLOT_TWO = {{(SLOT_W - 2) {1'b0}}, 2'b10};
  localparam [SLOT_W-1:0] SLOT_THREE = {{(SLOT_W - 2) {1'b0}}, 2'b11};
  localparam [LEN_W-1:0] LEN_ZERO = {LEN_W{1'b0}};
  localparam [TAG_W-1:0] TAG_NONE = {TAG_W{1'b0}};

  // checkpoint fields
  localparam integer CKPT_DEPTH_LSB = 0;
  localparam integer CKPT_PTR_LSB = DEPTH_W;

  // STATE
  reg [DEPTH_W-1:0] depth_reg;  // speculative depth
  reg [PTR_W-1:0] alloc_ptr_reg;  // next buffer entry to allocate
  reg [VAL_W-1:0] top_reg;  // slot depth - 1
  reg [VAL_W-1:0] below_reg;  // slot depth - 2
  reg below_hold_reg;  // the slot below the top is in hold_reg instead
  reg [VAL_W-1:0] hold_reg;  // registered search of the previous cycle
  reg [PTR_W-1:0] commit_ptr_reg;  // oldest buffer entry not yet committed
  reg [1:0] commit_count_reg;  // committed entries to move to the commit stack

  // block in P1: its start state and the summary that P0 applied
  reg p1_first_reg;
  reg p1_pair_reg;  // first block of a pair, whose summary is the second block's
  reg p1_owns_reg;  // the summary took a buffer entry
  reg [DEPTH_W-1:0] p1_depth_reg;
  reg [PTR_W-1:0] p1_ptr_reg;
  reg [VAL_W-1:0] p1_top_reg;
  reg [VAL_W-1:0] p1_below_reg;
  reg [LEN_W-1:0] p1_sum_pcnt_reg;
  reg [ADDR_W-1:0] p1_sum_ptop_reg;
  reg [1:0] p1_sum_op_reg;
  reg [ADDR_W-1:0] p1_sum_addr_reg;

  // second block of a pair in P1B, one cycle behind its first block, with the same start state
  reg p1b_first_reg;
  reg p1b_owns_reg;
  reg [DEPTH_W-1:0] p1b_depth_reg;
  reg [PTR_W-1:0] p1b_ptr_reg;
  reg [VAL_W-1:0] p1b_top_reg;
  reg [VAL_W-1:0] p1b_below_reg;
  reg [VAL_W-1:0] p1b_deep_reg;
  reg [LEN_W-1:0] p1b_sum_pcnt_reg;
  reg [ADDR_W-1:0] p1b_sum_ptop_reg;
  reg [1:0] p1b_sum_op_reg;
  reg [ADDR_W-1:0] p1b_sum_addr_reg;

  reg [LEN_W-1:0] buf_len_reg[0:ENTRIES-1];
  reg [PUSHES*SLOT_W-1:0] buf_slot_reg[0:ENTRIES-1];
  reg [PUSHES*ADDR_W-1:0] buf_addr_reg[0:ENTRIES-1];
  reg [PUSHES-1:0] buf_pend_reg[0:ENTRIES-1];  // push is a placeholder of P0
  reg [ADDR_W-1:0] stack_reg[0:STACK-1];

  // BUFFER VIEW
  reg [ENTRIES*LEN_W-1:0] entry_len;
  reg [ENTRIES*PUSHES*SLOT_W-1:0] entry_slot;
  reg [ENTRIES*PUSHES*VAL_W-1:0] entry_addr;
  integer e;
  integer g;

  always @* begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      entry_len[e*LEN_W+:LEN_W] = buf_len_reg[e];
      entry_slot[e*PUSHES*SLOT_W+:PUSHES*SLOT_W] = buf_slot_reg[e];
      for (g = 0; g < PUSHES; g = g + 1) begin
        entry_addr[(e*PUSHES+g)*VAL_W+:VAL_W] = {
          buf_pend_reg[e][g],
          e[IDX_W-1:0] & {IDX_W{buf_pend_reg[e][g]}},
          g[NUM_W-1:0] & {NUM_W{buf_pend_reg[e][g]}},
          buf_addr_reg[e][g*ADDR_W+:ADDR_W]
        };
      end
    end
  end

  function [VAL_W-1:0] known;
    input [ADDR_W-1:0] addr;
    known = {TAG_NONE, addr};
  endfunction

  // A placeholder of the given entry takes the push that its block's check writes now.
  function [VAL_W-1:0] resolve;
    input [VAL_W-1:0] value;
    input enable;
    input [IDX_W-1:0] index;
    input [PUSHES*ADDR_W-1:0] addrs;
    reg [(PUSHES+1)*ADDR_W-1:0] padded;
    begin
      padded  = {{ADDR_W{1'b0}}, addrs};
      resolve = value;
      if (enable && value[PEND_BIT] && (value[IDX_LSB+:IDX_W] == index)) begin
        resolve = known(padded[value[NUM_LSB+:NUM_W]*ADDR_W+:ADDR_W]);
      end
    end
  endfunction

  // LIVE BUFFER ENTRIES
  // The live range runs from the commit pointer up to the allocation pointer of the state.
  wire [DEPTH_W-1:0] rst_depth = rep_ckpt[CKPT_DEPTH_LSB+:DEPTH_W];
  wire [PTR_W-1:0] rst_ptr = rep_ckpt[CKPT_PTR_LSB+:PTR_W];

  // The range masks of the current state are kept in registers beside the pointers, so that
  // the search of every cycle starts from flops instead of from two pointer compares.
  reg [ENTRIES-1:0] alloc_below_reg;  // index below the allocation index
  reg [ENTRIES-1:0] commit_above_reg;  // index at or above the commit index

  wire [IDX_W-1:0] rst_hi = rst_ptr[IDX_W-1:0];
  wire cur_wrap = alloc_ptr_reg[IDX_W] != commit_ptr_reg[IDX_W];
  wire rst_wrap = rst_ptr[IDX_W] != commit_ptr_reg[IDX_W];

  reg [ENTRIES-1:0] rst_below;
  reg [ENTRIES-1:0] p1_alloc_below;
  reg [ENTRIES-1:0] p1b_alloc_below;
  integer i;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      rst_below[i] = i < rst_hi;
      p1_alloc_below[i] = i < p1_ptr_reg[IDX_W-1:0];
      p1b_alloc_below[i] = i < p1b_ptr_reg[IDX_W-1:0];
    end
  end

  wire [ENTRIES-1:0] cur_below = alloc_below_reg;
  wire [ENTRIES-1:0] cur_live = cur_wrap ? commit_above_reg | alloc_below_reg :
                                           commit_above_reg & alloc_below_reg;
  wire [ENTRIES-1:0] rst_live = rst_wrap ? commit_above_reg | rst_below :
                                           commit_above_reg & rst_below;

  // mask below an index after the index steps by one
  function [ENTRIES-1:0] below_step;
    input [ENTRIES-1:0] below;
    input [IDX_W-1:0] index;
    begin
      below_step = below | ({{(ENTRIES - 1) {1'b0}}, 1'b1} << index);
      if (&index) below_step = {ENTRIES{1'b0}};
    end
  endfunction

  // SLOT SEARCHES
  // Every cycle searches the current state for the slot that becomes the one below the top
  // after a pop. A repair searches its checkpoint for the three slots that a block's pop and
  // pushes can expose.
  wire [SLOT_W-1:0] hold_slot = depth_reg[SLOT_W-1:0] - SLOT_THREE;
  wire [SLOT_W-1:0] rst_top_slot = rst_depth[SLOT_W-1:0] - SLOT_ONE;
  wire [SLOT_W-1:0] rst_below_slot = rst_depth[SLOT_W-1:0] - SLOT_TWO;
  wire [SLOT_W-1:0] rst_deep_slot = rst_depth[SLOT_W-1:0] - SLOT_THREE;

  wire [3*SLOT_W-1:0] find_slot = {rst_deep_slot, rst_below_slot, rst_top_slot};
  wire [2:0] find_found;
  wire [3*VAL_W-1:0] find_buf;
  wire hold_found;
  wire [VAL_W-1:0] hold_buf;

  genvar f;
  generate
    for (f = 0; f < 3; f = f + 1) begin : gen_rst_find
      lfe_ras_find #(
          .ENTRIES(ENTRIES),
          .PUSHES (PUSHES),
          .LEN_W  (LEN_W),
          .SLOT_W (SLOT_W),
          .ADDR_W (VAL_W)
      ) u_find (
          .slot       (find_slot[f*SLOT_W+:SLOT_W]),
          .live       (rst_live),
          .below_alloc(rst_below),
          .entry_len  (entry_len),
          .entry_slot (entry_slot),
          .entry_addr (entry_addr),
          .found      (find_found[f]),
          .addr       (find_buf[f*VAL_W+:VAL_W])
      );
    end
  endgenerate

  lfe_ras_find #(
      .ENTRIES(ENTRIES),
      .PUSHES (PUSHES),
      .LEN_W  (LEN_W),
      .SLOT_W (SLOT_W),
      .ADDR_W (VAL_W)
  ) u_find_hold (
      .slot       (hold_slot),
      .live       (cur_live),
      .below_alloc(cur_below),
      .entry_len  (entry_len),
      .entry_slot (entry_slot),
      .entry_addr (entry_addr),
      .found      (hold_found),
      .addr       (hold_buf)
  );

  // Without a live writer the slot holds the commit stack's value.
  wire [VAL_W-1:0] hold_value = hold_found ? hold_buf : known(stack_reg[hold_slot]);
  wire [VAL_W-1:0] rst_top_found = find_found[0] ? find_buf[0+:VAL_W] :
                                   known(stack_reg[rst_top_slot]);
  wire [VAL_W-1:0] rst_top = (rst_depth == DEPTH_ZERO) ? {VAL_W{1'b0}} : rst_top_found;
  wire [VAL_W-1:0] rst_below_value = find_found[1] ? find_buf[VAL_W+:VAL_W] :
                                     known(stack_reg[rst_below_slot]);
  wire [VAL_W-1:0] rst_deep_value = find_found[2] ? find_buf[2*VAL_W+:VAL_W] :
                                    known(stack_reg[rst_deep_slot]);

  /* verilator lint_off UNUSEDSIGNAL */
  // the provenance of the slots below is needed only where the state stays in place
  wire p1_below_own;
  wire p1_below_deep;
  wire p1_deep_base;
  wire [VAL_W-1:0] p1_deep;
  wire p1b_below_own;
  wire p1b_below_deep;
  wire p1b_deep_base;
  wire [VAL_W-1:0] p1b_deep;
  wire rep_below_own;
  wire [VAL_W-1:0] adv_deep;
  wire adv_below_own;
  wire adv_deep_base;
  wire [VAL_W-1:0] rep_deep;
  wire rep_deep_base;
  wire [PUSHES*VAL_W-1:0] p1_tagged;
  wire [PUSHES*VAL_W-1:0] p1b_tagged;
  /* verilator lint_on UNUSEDSIGNAL */

  // BLOCK IN P1
  // The block's override comes only in its first P1 cycle, where hold_reg is the search of
  // its start state, so that serves as the slot three below its start.
  wire [DEPTH_W-1:0] p1_depth;
  wire [VAL_W-1:0] p1_top;
  wire [VAL_W-1:0] p1_below;
  wire [LEN_W-1:0] p1_len;
  wire [PUSHES*SLOT_W-1:0] p1_slots;
  wire [PUSHES*ADDR_W-1:0] p1_addrs;

  reg [PUSHES*VAL_W-1:0] p1_push_addr;
  reg [PUSHES*VAL_W-1:0] p1b_push_addr;
  integer p;
  always @* begin
    for (p = 0; p < PUSHES; p = p + 1) begin
      p1_push_addr[p*VAL_W+:VAL_W]  = known(p1_push[p*VA_W+1+:ADDR_W]);
      p1b_push_addr[p*VAL_W+:VAL_W] = known(p1b_push[p*VA_W+1+:ADDR_W]);
    end
  end

  lfe_ras_apply #(
      .ADDR_W(VAL_W)
  ) u_apply_p1 (
      .base_depth(p1_depth_reg),
      .base_top  (p1_top_reg),
      .base_below(p1_below_reg),
      .base_deep (hold_reg),
      .pcnt      (p1_pcnt),
      .push_addr (p1_push_addr),
      .exit_op   (p1_op),
      .exit_addr (known(p1_addr[VA_W-1:1])),
      .depth     (p1_depth),
      .top       (p1_top),
      .below     (p1_below),
      .below_deep(p1_below_deep),
      .below_own (p1_below_own),
      .deep      (p1_deep),
      .deep_base (p1_deep_base),
      .len       (p1_len),
      .slots     (p1_slots),
      .addrs     (p1_tagged)
  );

  wire [PTR_W-1:0] p1_alloc = p1_ptr_reg + {{(PTR_W - 1) {1'b0}}, p1_len != LEN_ZERO};

  // A block whose P1 summary matches the one P0 applied leaves the same depth and top, unless
  // an embedded push met depth 63 and left the top where P0 could not know it. P0 applied no
  // action for the first block of a pair.
  wire p1_exit_push = p1_op == `LFE_RAS_PUSH;
  wire [DEPTH_W:0] p1_sat_depth = {1'b0, p1_depth_reg} + {{(DEPTH_W - 1) {1'b0}}, p1_pcnt} +
                                  {{DEPTH_W{1'b0}}, p1_exit_push};
  wire p1_saturates = p1_sat_depth[DEPTH_W];
  wire p1_any_action = (p1_pcnt != LEN_ZERO) || (p1_op != `LFE_RAS_NONE);

  assign p1_differs = p1_first_reg && (p1_pair_reg ? p1_any_action :
                                       ((p1_pcnt != p1_sum_pcnt_reg) ||
                                        (p1_ptop[VA_W-1:1] != p1_sum_ptop_reg) ||
                                        (p1_saturates && (p1_pcnt != LEN_ZERO))));

  wire p1_write = p1_first_reg && !rep_valid && !p1b_ovr_valid && (p1_len != LEN_ZERO);

  // SECOND BLOCK IN P1B
  wire [DEPTH_W-1:0] p1b_depth;
  wire [VAL_W-1:0] p1b_top;
  wire [VAL_W-1:0] p1b_below;
  wire [LEN_W-1:0] p1b_len;
  wire [PUSHES*SLOT_W-1:0] p1b_slots;
  wire [PUSHES*ADDR_W-1:0] p1b_addrs;

  lfe_ras_apply #(
      .ADDR_W(VAL_W)
  ) u_apply_p1b (
      .base_depth(p1b_depth_reg),
      .base_top  (p1b_top_reg),
      .base_below(p1b_below_reg),
      .base_deep (p1b_deep_reg),
      .pcnt      (p1b_pcnt),
      .push_addr (p1b_push_addr),
      .exit_op   (p1b_op),
      .exit_addr (known(p1b_addr[VA_W-1:1])),
      .depth     (p1b_depth),
      .top       (p1b_top),
      .below     (p1b_below),
      .below_deep(p1b_below_deep),
      .below_own (p1b_below_own),
      .deep      (p1b_deep),
      .deep_base (p1b_deep_base),
      .len       (p1b_len),
      .slots     (p1b_slots),
      .addrs     (p1b_tagged)
  );

  wire [PTR_W-1:0] p1b_alloc = p1b_ptr_reg + {{(PTR_W - 1) {1'b0}}, p1b_len != LEN_ZERO};

  // The pair's summary is compared whole, exit included, because P1B is the only check of the
  // second block's return-stack actions.
  wire p1b_exit_push = p1b_op == `LFE_RAS_PUSH;
  wire p1b_any_push = p1b_exit_push || (p1b_op == `LFE_RAS_POP_PUSH);
  wire [DEPTH_W:0] p1b_sat_depth = {1'b0, p1b_depth_reg} + {{(DEPTH_W - 1) {1'b0}}, p1b_pcnt} +
                                   {{DEPTH_W{1'b0}}, p1b_exit_push};
  wire p1b_saturates = p1b_sat_depth[DEPTH_W];

  assign p1b_differs = p1b_first_reg && ((p1b_pcnt != p1b_sum_pcnt_reg) ||
                                         (p1b_ptop[VA_W-1:1] != p1b_sum_ptop_reg) ||
                                         (p1b_op != p1b_sum_op_reg) ||
                                         (p1b_any_push && (p1b_addr[VA_W-1:1] != p1b_sum_addr_reg)) ||
                                         (p1b_saturates && (p1b_pcnt != LEN_ZERO)));

  wire p1b_write = p1b_first_reg && !rep_valid && (p1b_len != LEN_ZERO);

  // PLACEHOLDER BYPASS
  // The checks of P1 and P1B write their blocks' pushes at the end of the cycle, and every
  // value read from the state in the same cycle takes them here.
  genvar q;
  generate
    for (q = 0; q < PUSHES; q = q + 1) begin : gen_written
      assign p1_addrs[q*ADDR_W+:ADDR_W]  = p1_tagged[q*VAL_W+:ADDR_W];
      assign p1b_addrs[q*ADDR_W+:ADDR_W] = p1b_tagged[q*VAL_W+:ADDR_W];
    end
  endgenerate

  // A block that took no entry leaves its index to the next block, whose placeholders must
  // wait for their own check.
  wire p1_resolves = p1_first_reg && !p1_pair_reg && p1_owns_reg;
  wire p1b_resolves = p1b_first_reg && p1b_owns_reg;
  wire [IDX_W-1:0] p1_idx = p1_ptr_reg[IDX_W-1:0];
  wire [IDX_W-1:0] p1b_idx = p1b_ptr_reg[IDX_W-1:0];

  function [VAL_W-1:0] resolve_now;
    input [VAL_W-1:0] value;
    resolve_now = resolve(resolve(value, p1_resolves, p1_idx, p1_addrs), p1b_resolves, p1b_idx,
                          p1b_addrs);
  endfunction

  wire [VAL_W-1:0] top_now = resolve_now(top_reg);
  wire [VAL_W-1:0] below_raw = below_hold_reg ? hold_reg : below_reg;
  wire [VAL_W-1:0] below_cur = resolve_now(below_raw);

  // The P1 block's own placeholders reach the top only when an embedded push met depth 63,
  // which P1 overrides, so the output takes only the P1B bypass and keeps P1 off its path.
  /* verilator lint_off UNUSEDSIGNAL */
  // the tag leaves the unit only as the zero address of a placeholder
  wire [VAL_W-1:0] top_out = resolve(top_reg, p1b_resolves, p1b_idx, p1b_addrs);
  /* verilator lint_on UNUSEDSIGNAL */

  // ADVANCE
  // P0 knows only the address that its summary leaves on top, and none when the exit pushes.
  // Every other embedded push is written as a placeholder of its entry until the block's
  // check writes the entry.
  wire [IDX_W-1:0] alloc_idx = alloc_ptr_reg[IDX_W-1:0];
  wire [LEN_W-1:0] ptop_idx = (adv_op == `LFE_RAS_POP) ? adv_pcnt - 2'd2 : adv_pcnt - 2'd1;
  wire ptop_known = (adv_op == `LFE_RAS_NONE) || (adv_op == `LFE_RAS_POP);
  reg [PUSHES*VAL_W-1:0] adv_push_addr;
  always @* begin
    for (p = 0; p < PUSHES; p = p + 1) begin
      adv_push_addr[p*VAL_W+:VAL_W] = (ptop_known && (ptop_idx == p[LEN_W-1:0])) ?
                                      known(adv_ptop[VA_W-1:1]) :
                                      {1'b1, alloc_idx, p[NUM_W-1:0], {ADDR_W{1'b0}}};
    end
  end

  wire [DEPTH_W-1:0] adv_depth;
  wire [VAL_W-1:0] adv_top;
  wire [VAL_W-1:0] adv_below;
  wire adv_below_deep;
  wire [LEN_W-1:0] adv_len;
  wire [PUSHES*SLOT_W-1:0] adv_slots;
  wire [PUSHES*VAL_W-1:0] adv_addrs;

  lfe_ras_apply #(
      .ADDR_W(VAL_W)
  ) u_apply_adv (
      .base_depth(depth_reg),
      .base_top  (top_now),
      .base_below(below_cur),
      .base_deep ({VAL_W{1'b0}}),
      .pcnt      (adv_pcnt),
      .push_addr (adv_push_addr),
      .exit_op   (adv_op),
      .exit_addr (known(adv_addr[VA_W-1:1])),
      .depth     (adv_depth),
      .top       (adv_top),
      .below     (adv_below),
      .below_deep(adv_below_deep),
      .below_own (adv_below_own),
      .deep      (adv_deep),
      .deep_base (adv_deep_base),
      .len       (adv_len),
      .slots     (adv_slots),
      .addrs     (adv_addrs)
  );

  reg [PUSHES*ADDR_W-1:0] adv_entry_addr;
  reg [PUSHES-1:0] adv_entry_pend;
  always @* begin
    for (p = 0; p < PUSHES; p = p + 1) begin
      adv_entry_addr[p*ADDR_W+:ADDR_W] = adv_addrs[p*VAL_W+:ADDR_W];
      adv_entry_pend[p] = adv_addrs[p*VAL_W+PEND_BIT];
    end
  end

  // REPAIR
  // The pushes that the repair applies again come from the block's own entry, which the
  // restore leaves intact.
  wire [IDX_W-1:0] rst_idx = rst_ptr[IDX_W-1:0];
  wire [PUSHES*ADDR_W-1:0] own_addrs = buf_addr_reg[rst_idx];
  wire [(PUSHES+1)*ADDR_W-1:0] own_pad = {{ADDR_W{1'b0}}, own_addrs};
  wire [ADDR_W-1:0] own_next = own_pad[rep_pcnt*ADDR_W+:ADDR_W];
  wire [ADDR_W-1:0] rep_exit_addr = rep_addr_own ? own_next : rep_addr[VA_W-1:1];

  reg [PUSHES*VAL_W-1:0] own_values;
  always @* begin
    for (p = 0; p < PUSHES; p = p + 1) begin
      own_values[p*VAL_W+:VAL_W] = known(own_addrs[p*ADDR_W+:ADDR_W]);
    end
  end

  wire [DEPTH_W-1:0] rep_depth;
  wire [VAL_W-1:0] rep_top;
  wire [VAL_W-1:0] rep_below;
  wire rep_below_deep;
  wire [LEN_W-1:0] rep_len;
  wire [PUSHES*SLOT_W-1:0] rep_slots;
  wire [PUSHES*VAL_W-1:0] rep_tagged;

  lfe_ras_apply #(
      .ADDR_W(VAL_W)
  ) u_apply_rep (
      .base_depth(rst_depth),
      .base_top  (rst_top),
      .base_below(rst_below_value),
      .base_deep ({VAL_W{1'b0}}),
      .pcnt      (rep_pcnt),
      .push_addr (own_values),
      .exit_op   (rep_op),
      .exit_addr (known(rep_exit_addr)),
      .depth     (rep_depth),
      .top       (rep_top),
      .below     (rep_below),
      .below_deep(rep_below_deep),
      .below_own (rep_below_own),
      .deep      (rep_deep),
      .deep_base (rep_deep_base),
      .len       (rep_len),
      .slots     (rep_slots),
      .addrs     (rep_tagged)
  );

  reg [PUSHES*ADDR_W-1:0] rep_addrs;
  always @* begin
    for (p = 0; p < PUSHES; p = p + 1) begin
      rep_addrs[p*ADDR_W+:ADDR_W] = rep_tagged[p*VAL_W+:ADDR_W];
    end
  end

  wire [  PTR_W-1:0] rep_alloc = rst_ptr + {{(PTR_W - 1) {1'b0}}, rep_len != LEN_ZERO};
  wire [  PTR_W-1:0] adv_alloc = alloc_ptr_reg + {{(PTR_W - 1) {1'b0}}, adv_len != LEN_ZERO};

  // Each mask is stepped before the late select, as its pointer is.
  wire [ENTRIES-1:0] rep_below_step = below_step(rst_below, rst_hi);
  wire [ENTRIES-1:0] p1_below_step = below_step(p1_alloc_below, p1_ptr_reg[IDX_W-1:0]);
  wire [ENTRIES-1:0] p1b_below_step = below_step(p1b_alloc_below, p1b_ptr_reg[IDX_W-1:0]);
  wire [ENTRIES-1:0] adv_below_step = below_step(alloc_below_reg, alloc_ptr_reg[IDX_W-1:0]);
  wire [ENTRIES-1:0] rep_below_mask = (rep_len != LEN_ZERO) ? rep_below_step : rst_below;
  wire [ENTRIES-1:0] p1_below_mask = (p1_len != LEN_ZERO) ? p1_below_step : p1_alloc_below;
  wire [ENTRIES-1:0] p1b_below_mask = (p1b_len != LEN_ZERO) ? p1b_below_step : p1b_alloc_below;
  wire [ENTRIES-1:0] adv_below_mask = (adv_len != LEN_ZERO) ? adv_below_step : alloc_below_reg;

  // NEXT STATE
  // A repair squashes every stage. A P1B override is older than the block in P1 and P0's
  // block, so it squashes both, and a P1 override squashes P0's block and its pair partner.
  wire squash = rep_valid || p1b_ovr_valid || ovr_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      depth_reg       <= DEPTH_ZERO;
      alloc_ptr_reg   <= {PTR_W{1'b0}};
      alloc_below_reg <= {ENTRIES{1'b0}};
      top_reg         <= {VAL_W{1'b0}};
      below_reg       <= {VAL_W{1'b0}};
      below_hold_reg  <= 1'b0;
      p1_first_reg    <= 1'b0;
      p1_pair_reg     <= 1'b0;
      p1b_first_reg   <= 1'b0;
    end else begin
      p1_first_reg  <= adv_valid && !squash;
      p1_pair_reg   <= adv_pair;
      p1b_first_reg <= p1_first_reg && p1_pair_reg && !squash;
      if (rep_valid) begin
        depth_reg       <= rep_depth;
        alloc_ptr_reg   <= rep_alloc;
        alloc_below_reg <= rep_below_mask;
        top_reg         <= rep_top;
        below_reg       <= rep_below;
        below_hold_reg  <= rep_below_deep;
      end else if (p1b_ovr_valid) begin
        depth_reg       <= p1b_depth;
        alloc_ptr_reg   <= p1b_alloc;
        alloc_below_reg <= p1b_below_mask;
        top_reg         <= p1b_top;
        below_reg       <= p1b_below;
        below_hold_reg  <= 1'b0;
      end else if (ovr_valid) begin
        depth_reg       <= p1_depth;
        alloc_ptr_reg   <= p1_alloc;
        alloc_below_reg <= p1_below_mask;
        top_reg         <= resolve(p1_top, p1b_resolves, p1b_idx, p1b_addrs);
        below_reg       <= resolve(p1_below, p1b_resolves, p1b_idx, p1b_addrs);
        below_hold_reg  <= 1'b0;
      end else if (adv_valid) begin
        depth_reg       <= adv_depth;
        alloc_ptr_reg   <= adv_alloc;
        alloc_below_reg <= adv_below_mask;
        top_reg         <= adv_top;
        below_reg       <= adv_below;
        below_hold_reg  <= adv_below_deep;
      end else begin
        top_reg        <= top_now;
        below_reg      <= below_cur;
        below_hold_reg <= 1'b0;
      end
    end
  end

  // The search result is registered without waiting for the late selects, and a placeholder
  // that a check writes in this cycle is taken from that check. A repair registers the slot
  // three below its restored top here, so that no search of the checkpoint feeds the slot
  // below the top in the repair cycle.
  always @(posedge clk) begin
    if (rep_valid) hold_reg <= rst_deep_value;
    else hold_reg <= resolve_now(hold_value);
  end

  // The start states of the blocks in P1 and P1B load in every cycle and are read only while
  // their first-cycle flags are set, so the late advance drives no enable. The second block of
  // a pair starts where its first block does.
  always @(posedge clk) begin
    p1_depth_reg     <= depth_reg;
    p1_ptr_reg       <= alloc_ptr_reg;
    p1_top_reg       <= top_now;
    p1_below_reg     <= below_cur;
    p1_sum_pcnt_reg  <= adv_pcnt;
    p1_sum_ptop_reg  <= adv_ptop[VA_W-1:1];
    p1_sum_op_reg    <= adv_op;
    p1_sum_addr_reg  <= adv_addr[VA_W-1:1];
    p1_owns_reg      <= adv_len != LEN_ZERO;
    p1b_owns_reg     <= p1_owns_reg;
    p1b_depth_reg    <= p1_depth_reg;
    p1b_ptr_reg      <= p1_ptr_reg;
    p1b_top_reg      <= resolve_now(p1_top_reg);
    p1b_below_reg    <= resolve_now(p1_below_reg);
    p1b_deep_reg     <= resolve_now(hold_reg);
    p1b_sum_pcnt_reg <= p1_sum_pcnt_reg;
    p1b_sum_ptop_reg <= p1_sum_ptop_reg;
    p1b_sum_op_reg   <= p1_sum_op_reg;
    p1b_sum_addr_reg <= p1_sum_addr_reg;
  end

  // BUFFER WRITES
  // Buffer entries are read only inside the live range, so they are not reset. The advance,
  // P1 and P1B write three different entries, except after a P1B override, where the others
  // fall outside the restored range and the P1B write is placed last so that it wins.
  always @(posedge clk) begin
    if (rep_valid) begin
      if (rep_len != LEN_ZERO) begin
        buf_len_reg[rst_idx]  <= rep_len;
        buf_slot_reg[rst_idx] <= rep_slots;
        buf_addr_reg[rst_idx] <= rep_addrs;
        buf_pend_reg[rst_idx] <= {PUSHES{1'b0}};
      end
    end else begin
      if (adv_valid && !ovr_valid && (adv_len != LEN_ZERO)) begin
        buf_len_reg[alloc_idx]  <= adv_len;
        buf_slot_reg[alloc_idx] <= adv_slots;
        buf_addr_reg[alloc_idx] <= adv_entry_addr;
        buf_pend_reg[alloc_idx] <= adv_entry_pend;
      end
      if (p1_write) begin
        buf_len_reg[p1_idx]  <= p1_len;
        buf_slot_reg[p1_idx] <= p1_slots;
        buf_addr_reg[p1_idx] <= p1_addrs;
        buf_pend_reg[p1_idx] <= {PUSHES{1'b0}};
      end
      if (p1b_write) begin
        buf_len_reg[p1b_idx]  <= p1b_len;
        buf_slot_reg[p1b_idx] <= p1b_slots;
        buf_addr_reg[p1b_idx] <= p1b_addrs;
        buf_pend_reg[p1b_idx] <= {PUSHES{1'b0}};
      end
    end
  end

  // COMMIT
  // Committed blocks' pushes go to the commit stack one cycle after the commit, so that a
  // repair rewriting the same entry in the commit cycle has landed first. Two blocks can
  // commit in a cycle, and the younger one's pushes are written last.
  wire [IDX_W-1:0] commit_idx = commit_ptr_reg[IDX_W-1:0];
  wire [IDX_W-1:0] commit2_idx = commit_idx + {{(IDX_W - 1) {1'b0}}, 1'b1};
  wire [LEN_W-1:0] commit_len = buf_len_reg[commit_idx];
  wire [PUSHES*SLOT_W-1:0] commit_slots = buf_slot_reg[commit_idx];
  wire [PUSHES*ADDR_W-1:0] commit_addrs = buf_addr_reg[commit_idx];
  wire [LEN_W-1:0] commit2_len = buf_len_reg[commit2_idx];
  wire [PUSHES*SLOT_W-1:0] commit2_slots = buf_slot_reg[commit2_idx];
  wire [PUSHES*ADDR_W-1:0] commit2_addrs = buf_addr_reg[commit2_idx];

  // The buffer cannot fill while fewer blocks are in flight than it has entries. Should it
  // fill all the same, its oldest entry moves to the commit stack as if committed, so that the
  // youngest pushes survive.
  wire buffer_full = (alloc_ptr_reg[IDX_W-1:0] == commit_ptr_reg[IDX_W-1:0]) &&
                     (alloc_ptr_reg[IDX_W] != commit_ptr_reg[IDX_W]);
  wire commit_free = (commit_count_reg != 2'd0) || buffer_full;
  wire commit2_free = commit_count_reg == 2'd2;
  wire [1:0] commit_in = {1'b0, commit_valid} + {1'b0, commit2_valid};
  wire [PTR_W-1:0] commit_step = {{(PTR_W - 2) {1'b0}}, commit2_free, commit_free && !commit2_free};
  wire [ENTRIES-1:0] commit_below_one = below_step(~commit_above_reg, commit_idx);
  wire [ENTRIES-1:0] commit_below_two = below_step(commit_below_one, commit2_idx);

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_count_reg <= 2'd0;
      commit_ptr_reg   <= {PTR_W{1'b0}};
      commit_above_reg <= {ENTRIES{1'b1}};
    end else begin
      commit_count_reg <= commit_in;
      commit_ptr_reg   <= commit_ptr_reg + commit_step;
      if (commit2_free) commit_above_reg <= ~commit_below_two;
      else if (commit_free) commit_above_reg <= ~commit_below_one;
    end
  end

  // A commit stack slot is read only after a push has written it since reset.
  integer c;
  always @(posedge clk) begin
    for (c = 0; c < PUSHES; c = c + 1) begin
      if (commit_free && (c < commit_len))
        stack_reg[commit_slots[c*SLOT_W+:SLOT_W]] <= commit_addrs[c*ADDR_W+:ADDR_W];
    end
    for (c = 0; c < PUSHES; c = c + 1) begin
      if (commit2_free && (c < commit2_len))
        stack_reg[commit2_slots[c*SLOT_W+:SLOT_W]] <= commit2_addrs[c*ADDR_W+:ADDR_W];
    end
  end

  // OUTPUTS
  assign top_addr = {top_out[ADDR_W-1:0], 1'b0};
  assign top_depth = depth_reg;
  assign ckpt[CKPT_DEPTH_LSB+:DEPTH_W] = depth_reg;
  assign ckpt[CKPT_PTR_LSB+:PTR_W] = alloc_ptr_reg;

endmodule
