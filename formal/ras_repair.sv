// Formal harness for return-stack checkpoint repair against a stack rebuilt from commit.
`include "lfe_defs.vh"

module ras_repair #(
    parameter integer BLOCKS = 3  // blocks held in the FTQ
) (
    input wire clk,
    input wire rst_n,

    // P0 advance with its summary, of a pair's second block when adv_pair is set, and that
    // second block's actions as P1B will find them
    input wire                                 adv_valid,
    input wire                                 adv_pair,
    input wire [          `LFE_RAS_PCNT_W-1:0] adv_pcnt,
    input wire [                `LFE_VA_W-1:0] adv_ptop,
    input wire [            `LFE_RAS_OP_W-1:0] adv_op,
    input wire [                `LFE_VA_W-1:0] adv_addr,
    input wire [          `LFE_RAS_PCNT_W-1:0] next_pcnt,
    input wire [`LFE_RAS_PUSHES*`LFE_VA_W-1:0] next_push,
    input wire [            `LFE_RAS_OP_W-1:0] next_op,
    input wire [                `LFE_VA_W-1:0] next_addr,

    // full actions of the block in P1
    input wire [          `LFE_RAS_PCNT_W-1:0] p1_pcnt,
    input wire [`LFE_RAS_PUSHES*`LFE_VA_W-1:0] p1_push,
    input wire [            `LFE_RAS_OP_W-1:0] p1_op,
    input wire [                `LFE_VA_W-1:0] p1_addr,
    input wire                                 ovr_valid,

    // full actions of the pair's second block in P1B
    input wire [          `LFE_RAS_PCNT_W-1:0] p1b_pcnt,
    input wire [`LFE_RAS_PUSHES*`LFE_VA_W-1:0] p1b_push,
    input wire [            `LFE_RAS_OP_W-1:0] p1b_op,
    input wire [                `LFE_VA_W-1:0] p1b_addr,
    input wire                                 p1b_ovr_valid,

    // repair of the FTQ entry at position rep_pos, or of none
    input wire                       rep_valid,
    input wire                       rep_named,
    input wire [                1:0] rep_pos,
    input wire [`LFE_RAS_PCNT_W-1:0] rep_pcnt,
    input wire [  `LFE_RAS_OP_W-1:0] rep_op,
    input wire                       rep_addr_own,
    input wire [      `LFE_VA_W-1:0] rep_addr,

    // the oldest FTQ entry commits, and the one after it with commit2
    input wire commit,
    input wire commit2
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

  function [PUSHES*AW-1:0] even_pushes;
    input [PUSHES*VA_W-1:0] pushes;
    integer k;
    begin
      for (k = 0; k < PUSHES; k = k + 1) even_pushes[k*AW+:AW] = pushes[k*VA_W+1+:AW];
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

  function pushes_any;
    input [ACT_W-1:0] act;
    pushes_any = (act_pcnt(act) != 0) || exit_pushes(act_op(act));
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

  // the address that the embedded pushes leave on top, as a summary carries it
  function [AW-1:0] ptop_of;
    input [ACT_W-1:0] act;
    begin
      ptop_of = {AW{1'b0}};
      if (act_op(act) == `LFE_RAS_NONE && act_pcnt(act) != 0)
        ptop_of = act_push(act, act_pcnt(act) - 2'd1);
      if (act_op(act) == `LFE_RAS_POP && act_pcnt(act) >= 2)
        ptop_of = act_push(act, act_pcnt(act) - 2'd2);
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
  wire p1b_differs;

  wire [ACT_W-1:0] p1_act = pack(p1_pcnt, even_pushes(p1_push), p1_op, p1_addr[1+:AW]);
  wire [ACT_W-1:0] p1b_act = pack(p1b_pcnt, even_pushes(p1b_push), p1b_op, p1b_addr[1+:AW]);
  wire [ACT_W-1:0] next_act = pack(next_pcnt, even_pushes(next_push), next_op, next_addr[1+:AW]);

  // SHADOW PIPELINE
  // FTQ entries in block order from position 0, each with its checkpoint and final actions.
  reg [1:0] count_reg;
  reg [ACT_W-1:0] act_reg[0:BLOCKS-1];
  reg [CKPT_W-1:0] ckpt_reg[0:BLOCKS-1];
  reg [STACK_W+DEPTH_W-1:0] committed_reg;

  // block in its first P1 cycle, with the summary P0 applied
  reg p1_valid_reg;
  reg p1_pair_reg;
  reg [CKPT_W-1:0] p1_ckpt_reg;
  reg [ACT_W-1:0] sum_reg;  // summary as actions, the pushes other than the top left zero
  reg [AW-1:0] sum_ptop_reg;

  // the pair's second block in its read stage and in P1B, with its actions and summary
  reg read_valid_reg;
  reg [ACT_W-1:0] read_act_reg;
  reg read_wrong_reg;
  reg p1b_valid_reg;
  reg [ACT_W-1:0] p1b_act_reg;
  reg p1b_wrong_reg;
  reg [CKPT_W-1:0] p1b_ckpt_reg;

  reg started_reg;
  initial started_reg = 1'b0;

  // A summary is right when it carries the block's actions, exit included.
  wire [ACT_W-1:0] adv_sum = pack(adv_pcnt, {PUSHES * AW{1'b0}}, adv_op, adv_addr[1+:AW]);
  wire next_wrong = (adv_pcnt != next_pcnt) || (adv_ptop[1+:AW] != ptop_of(next_act)) ||
                    (adv_op != next_op) || (exit_pushes(next_op) && adv_addr != next_addr);

  wire sum_differs = p1_valid_reg && (p1_pair_reg ?
                     ((p1_pcnt != 0) || (p1_op != `LFE_RAS_NONE)) :
                     ((act_pcnt(sum_reg) != p1_pcnt) || (sum_ptop_reg != ptop_of(p1_act)) ||
                      (act_op(sum_reg) != p1_op) || (act_addr(sum_reg) != p1_addr[1+:AW])));
  wire p1b_changed = p1b_valid_reg && (p1b_act != p1b_act_reg);

  // REPAIR
  wire [1:0] committing = commit2 ? 2'd2 : {1'b0, commit};
  wire [ACT_W-1:0] named_act = act_reg[rep_pos];
  wire [AW-1:0] rep_exit_addr = rep_addr_own ? nth_push(named_act, rep_pcnt) : rep_addr[1+:AW];
  wire [ACT_W-1:0] rep_act = pack(rep_pcnt, named_act[PCNT_W+:PUSHES*AW], rep_op, rep_exit_addr);

  // A repair that names nothing restores the oldest state not committed in this cycle.
  wire [CKPT_W-1:0] none_ckpt = (count_reg > committing) ? ckpt_reg[committing] :
                                p1b_valid_reg ? p1b_ckpt_reg :
                                (p1_valid_reg ? p1_ckpt_reg : ckpt);
  wire [CKPT_W-1:0] rep_ckpt = rep_named ? ckpt_reg[rep_pos] : none_ckpt;

  // commit pushes of the two oldest entries, the named one with its repaired actions
  wire [ACT_W-1:0] first_act = (rep_valid && rep_named && rep_pos == 2'd0) ? rep_act : act_reg[0];
  wire [ACT_W-1:0] second_act = (rep_valid && rep_named && rep_pos == 2'd1) ? rep_act : act_reg[1];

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
      .p1_ptop      ({ptop_of(p1_act), 1'b0}),
      .p1_differs   (p1_differs),
      .ovr_valid    (ovr_valid),
      .p1b_pcnt     (p1b_pcnt),
      .p1b_push     (p1b_push),
      .p1b_op       (p1b_op),
      .p1b_addr     (p1b_addr),
      .p1b_ptop     ({ptop_of(p1b_act), 1'b0}),
      .p1b_differs  (p1b_differs),
      .p1b_ovr_valid(p1b_ovr_valid),
      .rep_valid    (rep_valid),
      .rep_ckpt     (rep_ckpt),
      .rep_pcnt     (rep_named ? rep_pcnt : 2'd0),
      .rep_op       (rep_named ? rep_op : `LFE_RAS_NONE),
      .rep_addr_own (rep_named && rep_addr_own),
      .rep_addr     (rep_addr),
      .commit_valid (commit && pushes_any(first_act)),
      .commit2_valid(commit2 && pushes_any(second_act))
  );

  // SHADOW UPDATE
  // Repair first, then commit of the oldest entries, then the second block in P1B and the
  // block in P1 join the FTQ in that order.
  reg [1:0] count_next;
  reg [ACT_W-1:0] act_next[0:BLOCKS-1];
  reg [CKPT_W-1:0] ckpt_next[0:BLOCKS-1];
  reg [STACK_W+DEPTH_W-1:0] committed_next;
  integer b;
  integer n;

  always @* begin
    count_next = count_reg;
    for (b = 0; b < BLOCKS; b = b + 1) begin
      act_next[b]  = act_reg[b];
      ckpt_next[b] = ckpt_reg[b];
    end
    committed_next = committed_reg;

    if (rep_valid) begin
      if (!rep_named) count_next = committing;
      else begin
        count_next = rep_pos + 2'd1;
        act_next[rep_pos] = rep_act;
      end
    end

    for (n = 0; n < 2; n = n + 1) begin
      if (n < committing) begin
        committed_next = apply_block(committed_next, act_next[0]);
        for (b = 0; b < BLOCKS - 1; b = b + 1) begin
          act_next[b]  = act_next[b+1];
          ckpt_next[b] = ckpt_next[b+1];
        end
        count_next = count_next - 2'd1;
      end
    end

    if (p1b_valid_reg && !rep_valid) begin
      act_next[count_next]  = p1b_act;
      ckpt_next[count_next] = p1b_ckpt_reg;
      count_next = count_next + 2'd1;
    end
    if (p1_valid_reg && !rep_valid && !p1b_ovr_valid) begin
      act_next[count_next]  = p1_act;
      ckpt_next[count_next] = p1_ckpt_reg;
      count_next = count_next + 2'd1;
    end
  end

  wire squash = rep_valid || p1b_ovr_valid || ovr_valid;

  always @(posedge clk) begin
    for (b = 0; b < BLOCKS; b = b + 1) begin
      act_reg[b]  <= act_next[b];
      ckpt_reg[b] <= ckpt_next[b];
    end
    if (!rst_n) begin
      count_reg      <= 2'd0;
      committed_reg  <= {(STACK_W + DEPTH_W) {1'b0}};
      p1_valid_reg   <= 1'b0;
      read_valid_reg <= 1'b0;
      p1b_valid_reg  <= 1'b0;
      started_reg    <= 1'b1;
    end else begin
      count_reg      <= count_next;
      committed_reg  <= committed_next;
      p1_valid_reg   <= adv_valid && !squash;
      read_valid_reg <= adv_valid && adv_pair && !squash;
      p1b_valid_reg  <= read_valid_reg && !squash;
    end
    if (adv_valid) begin
      p1_ckpt_reg  <= ckpt;
      p1_pair_reg  <= adv_pair;
      sum_reg      <= adv_sum;
      sum_ptop_reg <= adv_ptop[1+:AW];
      read_act_reg <= next_act;
      read_wrong_reg <= next_wrong;
    end
    p1b_act_reg   <= read_act_reg;
    p1b_wrong_reg <= read_wrong_reg;
    p1b_ckpt_reg  <= p1_ckpt_reg;
  end

  // STACK OF THE CORRECT PATH
  // The committed stack with every FTQ block applied in order, then the second block in P1B,
  // the block in P1 and the second block in its read stage.
  reg [STACK_W+DEPTH_W-1:0] rebuilt;
  always @* begin
    rebuilt = committed_reg;
    for (b = 0; b < BLOCKS; b = b + 1) begin
      if (b < count_reg) rebuilt = apply_block(rebuilt, act_reg[b]);
    end
    if (p1b_valid_reg) rebuilt = apply_block(rebuilt, p1b_act_reg);
    if (p1_valid_reg) rebuilt = apply_block(rebuilt, p1_act);
    if (read_valid_reg) rebuilt = apply_block(rebuilt, read_act_reg);
  end

  // INPUT RULES
  integer k;
  always @* begin
    if (!started_reg) assume (!rst_n);

    // return addresses are even
    assume (!adv_ptop[0] && !adv_addr[0] && !p1_addr[0] && !rep_addr[0] && !p1b_addr[0] &&
            !next_addr[0]);
    for (k = 0; k < PUSHES; k = k + 1) begin
      assume (!p1_push[k*VA_W] && !p1b_push[k*VA_W] && !next_push[k*VA_W]);
    end

    // a block pushes at most three times
    assume ({1'b0, p1_pcnt} + exit_pushes(p1_op) <= PUSHES);
    assume ({1'b0, p1b_pcnt} + exit_pushes(p1b_op) <= PUSHES);
    assume ({1'b0, adv_pcnt} + exit_pushes(adv_op) <= PUSHES);
    assume ({1'b0, next_pcnt} + exit_pushes(next_op) <= PUSHES);

    if (rst_n) begin
      // the FTQ has room for the blocks that join it
      assume ({1'b0, count_reg} - committing + p1b_valid_reg + p1_valid_reg <= BLOCKS);

      // P1 overrides in the first cycle of a block, and always when the summary was wrong
      if (ovr_valid) assume (p1_valid_reg);
      if (p1_valid_reg && (sum_differs || p1_differs) && !rep_valid && !p1b_ovr_valid)
        assume (ovr_valid);

      // P1B finds the second block's actions, or cuts the pair with none, and overrides
      // when they differ from the summary
      if (p1b_ovr_valid) assume (p1b_valid_reg);
      if (p1b_changed) assume (p1b_pcnt == 2'd0 && p1b_op == `LFE_RAS_NONE);
      if ((p1b_changed || p1b_differs) && !rep_valid) assume (p1b_ovr_valid);

      // commit takes the oldest FTQ entries
      if (commit) assume (count_reg != 2'd0);
      if (commit2) assume (commit && count_reg >= 2'd2);

      // a repair names an FTQ entry that has not committed before this cycle, and no entry
      // younger than it commits; it applies its own pushes before the redirect point and
      // then the redirecting instruction's action
      if (rep_valid && rep_named) begin
        assume (rep_pos < count_reg);
        assume (rep_pos + 2'd1 >= committing);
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
  // from the commit stack and the correct path's actions. A second block whose summary was
  // wrong leaves P0's state until its P1B override.
  wire due = (p1_valid_reg && (sum_differs || p1_differs)) ||
             (p1b_valid_reg && (p1b_changed || p1b_differs || p1b_wrong_reg)) ||
             (read_valid_reg && read_wrong_reg);

  always @* begin
    if (rst_n && started_reg && !due) begin
      assert (top_depth == rebuilt[0+:DEPTH_W]);
      assert (top_addr == {top_of(rebuilt), 1'b0});
    end
  end

endmodule
