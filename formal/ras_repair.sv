// Formal harness for return-stack checkpoint repair against a stack rebuilt from commit.
`include "lfe_defs.vh"

module ras_repair #(
    parameter integer BLOCKS = 2  // blocks held in the FTQ
) (
    input wire clk,
    input wire rst_n,

    // P0 advance with its summary
    input wire                       adv_valid,
    input wire [`LFE_RAS_PCNT_W-1:0] adv_pcnt,
    input wire [      `LFE_VA_W-1:0] adv_ptop,
    input wire [  `LFE_RAS_OP_W-1:0] adv_op,
    input wire [      `LFE_VA_W-1:0] adv_addr,

    // full actions of the block in P1
    input wire [          `LFE_RAS_PCNT_W-1:0] p1_pcnt,
    input wire [`LFE_RAS_PUSHES*`LFE_VA_W-1:0] p1_push,
    input wire [            `LFE_RAS_OP_W-1:0] p1_op,
    input wire [                `LFE_VA_W-1:0] p1_addr,
    input wire                                 ovr_valid,

    // repair of the FTQ entry at position rep_pos, or of none
    input wire                       rep_valid,
    input wire                       rep_named,
    input wire [                1:0] rep_pos,
    input wire [`LFE_RAS_PCNT_W-1:0] rep_pcnt,
    input wire [  `LFE_RAS_OP_W-1:0] rep_op,
    input wire                       rep_addr_own,
    input wire [      `LFE_VA_W-1:0] rep_addr,

    // the oldest FTQ entry commits
    input wire commit
);

  localparam integer VA_W = `LFE_VA_W;
  localparam integer PUSHES = `LFE_RAS_PUSHES;
  localparam integer PCNT_W = `LFE_RAS_PCNT_W;
  localparam integer DEPTH_W = `LFE_RAS_DEPTH_W;
  localparam integer CKPT_W = `LFE_RAS_CKPT_W;
  localparam integer AW = VA_W - 1;  // return address VA[63:1]
  localparam integer SLOTS = 32;
  localparam integer STACK_W = SLOTS * AW;
  // a block's actions: embedded pushes, exit op, exit address
  localparam integer ACT_W = PCNT_W + PUSHES * AW + 2 + AW;
  localparam [DEPTH_W-1:0] DEPTH_MAX = {DEPTH_W{1'b1}};

  // ACTION RECORD
  function [ACT_W-1:0] pack;
    input [PCNT_W-1:0] pcnt;
    input [PUSHES*AW-1:0] pushes;
    input [1:0] op;
    input [AW-1:0] addr;
    begin
      pack = {addr, op, pushes, pcnt};
    end
  endfunction

  function [PCNT_W-1:0] act_pcnt;
    input [ACT_W-1:0] act;
    act_pcnt = act[0+:PCNT_W];
  endfunction

  function [AW-1:0] act_push;
    input [ACT_W-1:0] act;
    input integer k;
    act_push = act[PCNT_W+k*AW+:AW];
  endfunction

  function [1:0] act_op;
    input [ACT_W-1:0] act;
    act_op = act[PCNT_W+PUSHES*AW+:2];
  endfunction

  function [AW-1:0] act_addr;
    input [ACT_W-1:0] act;
    act_addr = act[PCNT_W+PUSHES*AW+2+:AW];
  endfunction

  function exit_pushes;
    input [1:0] op;
    exit_pushes = (op == `LFE_RAS_PUSH) || (op == `LFE_RAS_POP_PUSH);
  endfunction

  // the k-th push of a block, embedded ones first and then the exit's
  function [AW-1:0] nth_push;
    input [ACT_W-1:0] act;
    input [PCNT_W-1:0] k;
    begin
      if (k < act_pcnt(act)) nth_push = act_push(act, k);
      else nth_push = act_addr(act);
    end
  endfunction

  // REFERENCE STACK
  // Pushes write slot depth mod 32 and saturate at 63, pops stop at 0.
  function [STACK_W+DEPTH_W-1:0] push_one;
    input [STACK_W+DEPTH_W-1:0] state;
    input [AW-1:0] addr;
    reg [STACK_W-1:0] slots;
    reg [DEPTH_W-1:0] depth;
    begin
      slots = state[DEPTH_W+:STACK_W];
      depth = state[0+:DEPTH_W];
      slots[depth[4:0]*AW+:AW] = addr;
      if (depth != DEPTH_MAX) depth = depth + 1'b1;
      push_one = {slots, depth};
    end
  endfunction

  function [STACK_W+DEPTH_W-1:0] apply_block;
    input [STACK_W+DEPTH_W-1:0] state;
    input [ACT_W-1:0] act;
    integer k;
    reg [STACK_W+DEPTH_W-1:0] s;
    begin
      s = state;
      for (k = 0; k < PUSHES; k = k + 1) begin
        if (k < act_pcnt(act)) s = push_one(s, act_push(act, k));
      end
      if ((act_op(act) == `LFE_RAS_POP || act_op(act) == `LFE_RAS_POP_PUSH) && s[0+:DEPTH_W] != 0)
        s[0+:DEPTH_W] = s[0+:DEPTH_W] - 1'b1;
      if (exit_pushes(act_op(act))) s = push_one(s, act_addr(act));
      apply_block = s;
    end
  endfunction

  function [AW-1:0] top_of;
    input [STACK_W+DEPTH_W-1:0] state;
    reg [4:0] slot;
    begin
      slot = state[0+:5] - 5'd1;
      top_of = (state[0+:DEPTH_W] == 0) ? {AW{1'b0}} : state[DEPTH_W+slot*AW+:AW];
    end
  endfunction

  // DESIGN
  wire [VA_W-1:0] top_addr;
  wire [DEPTH_W-1:0] top_depth;
  wire [CKPT_W-1:0] ckpt;
  wire p1_differs;

  // P1's address left on top by the pushes before the exit, as the summary carries it
  wire [PCNT_W-1:0] p1_ptop_idx = (p1_op == `LFE_RAS_POP) ? p1_pcnt - 2'd2 : p1_pcnt - 2'd1;
  wire [VA_W-1:0] p1_ptop = (p1_ptop_idx < p1_pcnt) ? p1_push[p1_ptop_idx*VA_W+:VA_W] : {VA_W{1'b0}};

  // SHADOW FTQ
  // Entries in block order from position 0, each with its checkpoint and final actions.
  reg [BLOCKS-1:0] held_reg;
  reg [ACT_W-1:0] act_reg[0:BLOCKS-1];
  reg [CKPT_W-1:0] ckpt_reg[0:BLOCKS-1];
  reg [STACK_W+DEPTH_W-1:0] committed_reg;

  // block in its first P1 cycle, with the summary P0 applied
  reg p1_valid_reg;
  reg [CKPT_W-1:0] p1_ckpt_reg;
  reg [PCNT_W-1:0] sum_pcnt_reg;
  reg [VA_W-1:0] sum_ptop_reg;
  reg [1:0] sum_op_reg;
  reg [VA_W-1:0] sum_addr_reg;

  reg started_reg;
  initial started_reg = 1'b0;

  wire [ACT_W-1:0] p1_act;
  genvar g;
  generate
    for (g = 0; g < PUSHES; g = g + 1) begin : gen_p1_push
      assign p1_act[PCNT_W+g*AW+:AW] = p1_push[g*VA_W+1+:AW];
    end
  endgenerate
  assign p1_act[0+:PCNT_W] = p1_pcnt;
  assign p1_act[PCNT_W+PUSHES*AW+:2] = p1_op;
  assign p1_act[PCNT_W+PUSHES*AW+2+:AW] = p1_addr[1+:AW];

  wire sum_differs = p1_valid_reg && (sum_pcnt_reg != p1_pcnt || sum_ptop_reg != p1_ptop ||
                                      sum_op_reg != p1_op || sum_addr_reg != p1_addr);

  // REPAIR
  wire rep_commit_first = commit && rep_named && rep_pos == 0;
  wire [ACT_W-1:0] named_act = act_reg[rep_pos];
  wire [AW-1:0] rep_exit_addr = rep_addr_own ? nth_push(named_act, rep_pcnt) : rep_addr[1+:AW];
  wire [ACT_W-1:0] rep_act = pack(rep_pcnt, named_act[PCNT_W+:PUSHES*AW], rep_op, rep_exit_addr);

  // A repair that names nothing restores the oldest state not committed in this cycle.
  wire [CKPT_W-1:0] none_ckpt = (held_reg[0] && !commit) ? ckpt_reg[0] :
                                (commit && held_reg[1]) ? ckpt_reg[1] :
                                (p1_valid_reg ? p1_ckpt_reg : ckpt);
  wire [CKPT_W-1:0] rep_ckpt = rep_named ? ckpt_reg[rep_pos] : none_ckpt;

  lfe_ras dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .top_addr    (top_addr),
      .top_depth   (top_depth),
      .ckpt        (ckpt),
      .adv_valid   (adv_valid),
      .adv_pcnt    (adv_pcnt),
      .adv_ptop    (adv_ptop),
      .adv_op      (adv_op),
      .adv_addr    (adv_addr),
      .p1_pcnt     (p1_pcnt),
      .p1_push     (p1_push),
      .p1_op       (p1_op),
      .p1_addr     (p1_addr),
      .p1_ptop     (p1_ptop),
      .p1_differs  (p1_differs),
      .ovr_valid   (ovr_valid),
      .rep_valid   (rep_valid),
      .rep_ckpt    (rep_ckpt),
      .rep_pcnt    (rep_named ? rep_pcnt : 2'd0),
      .rep_op      (rep_named ? rep_op : `LFE_RAS_NONE),
      .rep_addr_own(rep_named && rep_addr_own),
      .rep_addr    (rep_addr),
      .commit_valid(commit && held_reg[0] &&
                    ((rep_commit_first ? act_pcnt(rep_act) : act_pcnt(act_reg[0])) != 0 ||
                     exit_pushes(rep_commit_first ? rep_op : act_op(act_reg[0]))))
  );

  // SHADOW UPDATE
  // Repair first, then commit of the oldest entry, then the P1 block joins the FTQ.
  reg [BLOCKS-1:0] held_next;
  reg [ACT_W-1:0] act_next[0:BLOCKS-1];
  reg [CKPT_W-1:0] ckpt_next[0:BLOCKS-1];
  reg [STACK_W+DEPTH_W-1:0] committed_next;
  integer b;

  always @* begin
    held_next = held_reg;
    for (b = 0; b < BLOCKS; b = b + 1) begin
      act_next[b]  = act_reg[b];
      ckpt_next[b] = ckpt_reg[b];
    end
    committed_next = committed_reg;

    if (rep_valid) begin
      if (!rep_named) held_next = {BLOCKS{1'b0}};
      else begin
        for (b = 0; b < BLOCKS; b = b + 1) if (b > rep_pos) held_next[b] = 1'b0;
        act_next[rep_pos] = rep_act;
      end
    end

    if (commit) begin
      committed_next = apply_block(committed_reg, act_next[0]);
      for (b = 0; b < BLOCKS - 1; b = b + 1) begin
        held_next[b] = held_next[b+1];
        act_next[b]  = act_next[b+1];
        ckpt_next[b] = ckpt_next[b+1];
      end
      held_next[BLOCKS-1] = 1'b0;
    end

    if (p1_valid_reg && !rep_valid) begin
      for (b = BLOCKS - 1; b >= 0; b = b - 1) begin
        if (!held_next[b] && (b == 0 || held_next[b-1])) begin
          held_next[b] = 1'b1;
          act_next[b]  = p1_act;
          ckpt_next[b] = p1_ckpt_reg;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < BLOCKS; b = b + 1) begin
      act_reg[b]  <= act_next[b];
      ckpt_reg[b] <= ckpt_next[b];
    end
    if (!rst_n) begin
      held_reg      <= {BLOCKS{1'b0}};
      committed_reg <= {(STACK_W + DEPTH_W) {1'b0}};
      p1_valid_reg  <= 1'b0;
      started_reg   <= 1'b1;
    end else begin
      held_reg      <= held_next;
      committed_reg <= committed_next;
      p1_valid_reg  <= adv_valid && !rep_valid && !ovr_valid;
    end
    if (adv_valid) begin
      p1_ckpt_reg  <= ckpt;
      sum_pcnt_reg <= adv_pcnt;
      sum_ptop_reg <= adv_ptop;
      sum_op_reg   <= adv_op;
      sum_addr_reg <= adv_addr;
    end
  end

  // STACK OF THE CORRECT PATH
  // The committed stack with every held block applied in order, and the P1 block once its
  // summary matches what P0 applied.
  reg [STACK_W+DEPTH_W-1:0] rebuilt;
  always @* begin
    rebuilt = committed_reg;
    for (b = 0; b < BLOCKS; b = b + 1) begin
      if (held_reg[b]) rebuilt = apply_block(rebuilt, act_reg[b]);
    end
    if (p1_valid_reg) rebuilt = apply_block(rebuilt, p1_act);
  end

  // INPUT RULES
  integer k;
  always @* begin
    if (!started_reg) assume (!rst_n);

    // return addresses are even
    assume (!adv_ptop[0] && !adv_addr[0] && !p1_addr[0] && !rep_addr[0]);
    for (k = 0; k < PUSHES; k = k + 1) assume (!p1_push[k*VA_W]);

    // a block pushes at most three times
    assume ({1'b0, p1_pcnt} + exit_pushes(p1_op) <= PUSHES);
    assume ({1'b0, adv_pcnt} + exit_pushes(adv_op) <= PUSHES);

    if (rst_n) begin
      // the FTQ has room for the P1 block, and a block waits in P0 while another waits in P1
      if (p1_valid_reg) assume (!held_reg[BLOCKS-1] || commit);

      // P1 overrides in the first cycle of a block, and always when the summary was wrong
      if (ovr_valid) assume (p1_valid_reg);
      if (p1_valid_reg && (sum_differs || p1_differs) && !rep_valid) assume (ovr_valid);

      // commit takes the oldest FTQ entry
      if (commit) assume (held_reg[0]);

      // a repair names an FTQ entry that has not committed before this cycle, and applies
      // its own pushes before the redirect point and then the redirecting instruction's action
      if (rep_valid && rep_named) begin
        assume (held_reg[rep_pos] && rep_pos < BLOCKS);
        assume (rep_pcnt <= act_pcnt(named_act));
        assume ({1'b0, rep_pcnt} + exit_pushes(rep_op) <= PUSHES);
        if (rep_addr_own) begin
          assume (exit_pushes(rep_op));
          assume ({1'b0, rep_pcnt} < {1'b0, act_pcnt(named_act)} + exit_pushes(act_op(named_act)));
        end
      end
    end
  end

  // PROPERTY
  // Whenever no override is due, the speculative top and depth are those of the stack rebuilt
  // from the commit stack and the correct path's actions.
  always @* begin
    if (rst_n && started_reg && !(p1_valid_reg && (sum_differs || p1_differs))) begin
      assert (top_depth == rebuilt[0+:DEPTH_W]);
      assert (top_addr == {top_of(rebuilt), 1'b0});
    end
  end

endmodule
