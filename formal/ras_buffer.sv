// Formal harness for the return stack's speculative buffer never filling behind a full FTQ.
`include "lfe_defs.vh"

module ras_buffer #(
    parameter integer BLOCKS  = 49,  // FTQ entries, plus a P1 block waiting for one
    parameter integer ENTRIES = 64   // the return stack's buffer entries
) (
    input wire clk,
    input wire rst_n,

    // P0 advance with its summary, of a pair's second block when adv_pair is set
    input wire                       adv_valid,
    input wire                       adv_pair,
    input wire [`LFE_RAS_PCNT_W-1:0] adv_pcnt,
    input wire [      `LFE_VA_W-1:0] adv_ptop,
    input wire [  `LFE_RAS_OP_W-1:0] adv_op,
    input wire [      `LFE_VA_W-1:0] adv_addr,

    // full actions of the block in P1
    input wire [          `LFE_RAS_PCNT_W-1:0] p1_pcnt,
    input wire [`LFE_RAS_PUSHES*`LFE_VA_W-1:0] p1_push,
    input wire [            `LFE_RAS_OP_W-1:0] p1_op,
    input wire [                `LFE_VA_W-1:0] p1_addr,
    input wire [                `LFE_VA_W-1:0] p1_ptop,
    input wire                                 ovr_valid,

    // full actions of the pair's second block in P1B
    input wire [          `LFE_RAS_PCNT_W-1:0] p1b_pcnt,
    input wire [`LFE_RAS_PUSHES*`LFE_VA_W-1:0] p1b_push,
    input wire [            `LFE_RAS_OP_W-1:0] p1b_op,
    input wire [                `LFE_VA_W-1:0] p1b_addr,
    input wire [                `LFE_VA_W-1:0] p1b_ptop,
    input wire                                 p1b_ovr_valid,

    // repair of the held block at position rep_pos, or of none, whose restored depth is free
    // because it moves no buffer pointer
    input wire                        rep_valid,
    input wire                        rep_named,
    input wire [                 5:0] rep_pos,
    input wire [ `LFE_RAS_PCNT_W-1:0] rep_pcnt,
    input wire [   `LFE_RAS_OP_W-1:0] rep_op,
    input wire                        rep_addr_own,
    input wire [       `LFE_VA_W-1:0] rep_addr,
    input wire [`LFE_RAS_DEPTH_W-1:0] rep_depth,

    // the oldest held block commits, and the one after it with commit2
    input wire commit,
    input wire commit2
);

  localparam integer PCNT_W = `LFE_RAS_PCNT_W;
  localparam integer DEPTH_W = `LFE_RAS_DEPTH_W;
  localparam integer CKPT_W = `LFE_RAS_CKPT_W;
  localparam integer PTR_W = $clog2(ENTRIES) + 1;  // index and generation

  // A block takes a buffer entry when it pushes at all.
  function owns;
    input [PCNT_W-1:0] pcnt;
    input [1:0] op;
    begin
      owns = (pcnt != {PCNT_W{1'b0}}) || (op == `LFE_RAS_PUSH) || (op == `LFE_RAS_POP_PUSH);
    end
  endfunction

  function [PTR_W-1:0] ptr_of;
    input [CKPT_W-1:0] ckpt;
    ptr_of = ckpt[DEPTH_W+:PTR_W];
  endfunction

  function [PTR_W-1:0] one_if;
    input bit_in;
    one_if = {{(PTR_W - 1) {1'b0}}, bit_in};
  endfunction

  // SHADOW FTQ
  // The held blocks fill positions 0 to count - 1 in order. Each keeps the allocation pointer
  // of its checkpoint and whether it holds an entry. A pair's second block joins from P1B and
  // the block in P1 after it, at the end of their first cycles, so a block that waits for a
  // free FTQ entry is counted here, and BLOCKS is one more than the FTQ holds.
  // Positions run to 63, so that no index leaves the vectors.
  reg [5:0] count_reg;
  reg [63:0] own_reg;
  reg [64*PTR_W-1:0] ptr_reg;

  // The first block of a pair holds no entry and shares its checkpoint with the second.
  reg p1_valid_reg;
  reg p1_own_reg;
  reg [CKPT_W-1:0] p1_ckpt_reg;
  reg read_valid_reg;
  reg read_own_reg;
  reg p1b_valid_reg;
  reg p1b_own_reg;
  reg [CKPT_W-1:0] p1b_ckpt_reg;

  // Committed blocks free their entries three edges later: the training read-out, the return
  // stack's commit inputs and its pending count.
  reg [1:0] trn_reg;
  reg [1:0] pend_reg;
  reg [PTR_W-1:0] freed_reg;  // the return stack's commit pointer while the buffer is not full

  reg started_reg;
  initial started_reg = 1'b0;

  wire [CKPT_W-1:0] ckpt;
  wire [`LFE_VA_W-1:0] top_addr;
  wire [DEPTH_W-1:0] top_depth;
  wire p1_differs;
  wire p1b_differs;

  wire [1:0] committing = commit2 ? 2'd2 : {1'b0, commit};
  wire rep_own = rep_named && owns(rep_pcnt, rep_op);
  wire first_own = (rep_valid && rep_named && (rep_pos == 6'd0)) ? rep_own : own_reg[0];
  wire second_own = (rep_valid && rep_named && (rep_pos == 6'd1)) ? rep_own : own_reg[1];
  wire [1:0] commit_owners = {1'b0, commit && first_own} + {1'b0, commit2 && second_own};

  wire [PTR_W-1:0] named_ptr = ptr_reg[rep_pos*PTR_W+:PTR_W];

  // A repair that names nothing restores the oldest state not committed in this cycle.
  wire [PTR_W-1:0] none_ptr = (count_reg > {4'd0, committing}) ? ptr_reg[committing*PTR_W+:PTR_W] :
                              p1b_valid_reg ? ptr_of(p1b_ckpt_reg) :
                              (p1_valid_reg ? ptr_of(p1_ckpt_reg) : ptr_of(ckpt));
  wire [CKPT_W-1:0] rep_ckpt = {rep_named ? named_ptr : none_ptr, rep_depth};

  lfe_ras dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .top_addr     (top_addr),
      .top_depth    (top_depth),
      .ckpt         (ckpt),
      .adv_valid    (adv_valid),
      .adv_pair     (adv_pair),
      .adv_pcnt     (adv_pcnt),
      .adv_ptop     (adv_ptop),
      .adv_op       (adv_op),
      .adv_addr     (adv_addr),
      .p1_pcnt      (p1_pcnt),
      .p1_push      (p1_push),
      .p1_op        (p1_op),
      .p1_addr      (p1_addr),
      .p1_ptop      (p1_ptop),
      .p1_differs   (p1_differs),
      .ovr_valid    (ovr_valid),
      .p1b_pcnt     (p1b_pcnt),
      .p1b_push     (p1b_push),
      .p1b_op       (p1b_op),
      .p1b_addr     (p1b_addr),
      .p1b_ptop     (p1b_ptop),
      .p1b_differs  (p1b_differs),
      .p1b_ovr_valid(p1b_ovr_valid),
      .rep_valid    (rep_valid),
      .rep_ckpt     (rep_ckpt),
      .rep_pcnt     (rep_named ? rep_pcnt : 2'd0),
      .rep_op       (rep_named ? rep_op : `LFE_RAS_NONE),
      .rep_addr_own (rep_named && rep_addr_own),
      .rep_addr     (rep_addr),
      .commit_valid (trn_reg != 2'd0),
      .commit2_valid(trn_reg == 2'd2)
  );

  // SHADOW UPDATE
  // Repair first, then commit of the oldest blocks, then the second block in P1B and the block
  // in P1 join in that order.
  wire [5:0] kept = !rep_valid ? count_reg : (rep_named ? rep_pos + 6'd1 : {4'd0, committing});
  wire [5:0] left = kept - {4'd0, committing};
  wire join_p1b = p1b_valid_reg && !rep_valid;
  wire join_p1 = p1_valid_reg && !rep_valid && !p1b_ovr_valid;
  wire p1b_join_own = p1b_ovr_valid ? owns(p1b_pcnt, p1b_op) : p1b_own_reg;
  wire p1_join_own = ovr_valid ? owns(p1_pcnt, p1_op) : p1_own_reg;
  wire [5:0] p1_pos = left + {5'd0, join_p1b};

  wire [63:0] own_fixed = (rep_valid && rep_named) ?
      ((own_reg & ~(64'd1 << rep_pos)) | ({63'd0, rep_own} << rep_pos)) : own_reg;
  wire [63:0] own_shifted = own_fixed >> committing;
  wire [64*PTR_W-1:0] ptr_shifted = ptr_reg >> (committing * PTR_W);

  wire squash = rep_valid || p1b_ovr_valid || ovr_valid;

  always @(posedge clk) begin
    own_reg <= own_shifted;
    ptr_reg <= ptr_shifted;
    if (join_p1b) begin
      own_reg[left] <= p1b_join_own;
      ptr_reg[left*PTR_W+:PTR_W] <= ptr_of(p1b_ckpt_reg);
    end
    if (join_p1) begin
      own_reg[p1_pos] <= p1_join_own;
      ptr_reg[p1_pos*PTR_W+:PTR_W] <= ptr_of(p1_ckpt_reg);
    end
    if (adv_valid) begin
      p1_ckpt_reg  <= ckpt;
      p1_own_reg   <= !adv_pair && owns(adv_pcnt, adv_op);
      read_own_reg <= adv_pair && owns(adv_pcnt, adv_op);
    end
    p1b_own_reg  <= read_own_reg;
    p1b_ckpt_reg <= p1_ckpt_reg;
    if (!rst_n) begin
      count_reg      <= 6'd0;
      p1_valid_reg   <= 1'b0;
      read_valid_reg <= 1'b0;
      p1b_valid_reg  <= 1'b0;
      trn_reg        <= 2'd0;
      pend_reg       <= 2'd0;
      freed_reg      <= {PTR_W{1'b0}};
      started_reg    <= 1'b1;
    end else begin
      count_reg      <= left + {5'd0, join_p1b} + {5'd0, join_p1};
      p1_valid_reg   <= adv_valid && !squash;
      read_valid_reg <= adv_valid && adv_pair && !squash;
      p1b_valid_reg  <= read_valid_reg && !squash;
      trn_reg        <= commit_owners;
      pend_reg       <= trn_reg;
      freed_reg      <= freed_reg + {{(PTR_W - 2) {1'b0}}, pend_reg};
    end
  end

  // INPUT RULES
  always @* begin
    if (!started_reg) assume (!rst_n);

    // a block pushes at most three times
    assume ({1'b0, p1_pcnt} + owns(2'd0, p1_op) <= `LFE_RAS_PUSHES);
    assume ({1'b0, p1b_pcnt} + owns(2'd0, p1b_op) <= `LFE_RAS_PUSHES);
    assume ({1'b0, adv_pcnt} + owns(2'd0, adv_op) <= `LFE_RAS_PUSHES);
    assume ({1'b0, rep_pcnt} + owns(2'd0, rep_op) <= `LFE_RAS_PUSHES);

    if (rst_n) begin
      // the blocks that join find room
      assume ({1'b0, count_reg} - {5'd0, committing} + {6'd0, p1b_valid_reg} +
              {6'd0, p1_valid_reg} <= BLOCKS);

      // overrides come only in a block's first cycle, and the first block of a pair that P1
      // does not override has no action
      if (ovr_valid) assume (p1_valid_reg);
      if (p1b_ovr_valid) assume (p1b_valid_reg);
      if (p1_valid_reg && read_valid_reg && !ovr_valid) assume (p1_pcnt == 2'd0 && p1_op == 2'd0);

      // commit takes the oldest held blocks, and a repair names a held block with no younger
      // block committing
      if (commit) assume (count_reg != 6'd0);
      if (commit2) assume (commit && count_reg >= 6'd2);
      if (rep_valid && rep_named) assume (rep_pos < count_reg && rep_pos + 6'd1 >= {4'd0, committing});
    end
  end

  // PROPERTY
  // Every live entry belongs to a held block, the block in P1 or its pair partner, the block in
  // P1B, or a commit still on its way, so fewer than 64 are live whatever the blocks push.
  wire [PTR_W-1:0] live = ptr_of(ckpt) - freed_reg;
  reg [PTR_W-1:0] start_ptr;
  reg [BLOCKS-1:0] ckpt_ok;
  reg p1b_ok;
  reg p1_ok;
  integer b;

  always @* begin
    start_ptr = freed_reg + {{(PTR_W - 2) {1'b0}}, trn_reg} + {{(PTR_W - 2) {1'b0}}, pend_reg};
    for (b = 0; b < BLOCKS; b = b + 1) begin
      ckpt_ok[b] = (b >= count_reg) || (ptr_reg[b*PTR_W+:PTR_W] == start_ptr);
      if ((b < count_reg) && own_reg[b]) start_ptr = start_ptr + 1'b1;
    end
    p1b_ok = !p1b_valid_reg || (ptr_of(p1b_ckpt_reg) == start_ptr);
    if (p1b_valid_reg && p1b_own_reg) start_ptr = start_ptr + 1'b1;
    p1_ok = !p1_valid_reg || (ptr_of(p1_ckpt_reg) == start_ptr);
    if (p1_valid_reg && p1_own_reg) start_ptr = start_ptr + 1'b1;
    if (read_valid_reg && read_own_reg) start_ptr = start_ptr + 1'b1;
  end

  always @* begin
    if (rst_n && started_reg) begin
      assert (count_reg <= BLOCKS);
      assert (live <= BLOCKS + 6);
      assert (live < ENTRIES);

      // inductive strengthening: the stages, every held checkpoint and the allocation pointer
      assert (!read_valid_reg || (p1_valid_reg && !p1_own_reg));
      assert (&ckpt_ok);
      assert (p1b_ok);
      assert (p1_ok);
      assert (ptr_of(ckpt) == start_ptr);
    end
  end

endmodule
