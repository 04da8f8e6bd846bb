// Return-stack unit testbench: random single blocks and pairs against a slot model.
`include "lfe_defs.vh"

bind lfe_ras lfe_ras_chk u_ras_chk (.*);

module lfe_ras_tb;

  typedef logic [`LFE_VA_W-1:0] va_t;

  localparam int Pushes = `LFE_RAS_PUSHES;
  localparam int MaxFtq = 48;

  // A block's actions: embedded pushes in order, then the exit's action.
  typedef struct {
    int unsigned pcnt;
    va_t push[Pushes];
    logic [1:0] op;
    va_t exit_addr;
  } acts_t;

  // The summary that P0 applies.
  typedef struct {
    int unsigned pcnt;
    va_t ptop;
    logic [1:0] op;
    va_t exit_addr;
  } summary_t;

  // The stack rule of the interface specification.
  typedef struct {
    int depth;
    va_t slot[32];
  } stack_t;

  typedef struct {
    acts_t acts;
    stack_t start;
    logic [`LFE_RAS_CKPT_W-1:0] ckpt;
    summary_t summary;
    bit pair_first;
    bit pair_second;
    bit wrong;  // the state that P0 left differs from the block's actions until its check
  } block_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [`LFE_VA_W-1:0] top_addr;
  logic [`LFE_RAS_DEPTH_W-1:0] top_depth;
  logic [`LFE_RAS_CKPT_W-1:0] ckpt;
  logic adv_valid;
  logic adv_pair;
  logic [`LFE_RAS_PCNT_W-1:0] adv_pcnt;
  va_t adv_ptop;
  logic [1:0] adv_op;
  va_t adv_addr;
  logic [`LFE_RAS_PCNT_W-1:0] p1_pcnt;
  logic [Pushes*`LFE_VA_W-1:0] p1_push;
  logic [1:0] p1_op;
  va_t p1_addr;
  va_t p1_ptop;
  logic p1_differs;
  logic ovr_valid;
  logic [`LFE_RAS_PCNT_W-1:0] p1b_pcnt;
  logic [Pushes*`LFE_VA_W-1:0] p1b_push;
  logic [1:0] p1b_op;
  va_t p1b_addr;
  va_t p1b_ptop;
  logic p1b_differs;
  logic p1b_ovr_valid;
  logic rep_valid;
  logic [`LFE_RAS_CKPT_W-1:0] rep_ckpt;
  logic [`LFE_RAS_PCNT_W-1:0] rep_pcnt;
  logic [1:0] rep_op;
  logic rep_addr_own;
  va_t rep_addr;
  logic commit_valid;
  logic commit2_valid;

  lfe_ras u_dut (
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
      .rep_pcnt     (rep_pcnt),
      .rep_op       (rep_op),
      .rep_addr_own (rep_addr_own),
      .rep_addr     (rep_addr),
      .commit_valid (commit_valid),
      .commit2_valid(commit2_valid)
  );

  always #5 clk = ~clk;

  // MODEL
  // Blocks in flight, oldest first: the FTQ, then the pair's second block in P1B, the block in
  // its first P1 cycle and the pair's second block in the read stage behind it.
  stack_t spec;  // state after every block in flight with its full actions
  block_t flight[$];
  bit in_p1;
  bit in_read;
  bit in_p1b;
  int errors = 0;
  int cycles = 0;
  int seed = 1;
  int n_cycles = 200000;
  int pair_pct = 50;
  bit trace = 1'b0;

  // coverage counts
  int n_multi = 0, n_override = 0, n_repair_own = 0, n_deep = 0, n_full_depth = 0;
  int n_own_return = 0, n_named_commit = 0, n_repair = 0, n_none = 0;
  int n_pairs = 0, n_p1b_override = 0, n_cut = 0, n_first_override = 0, n_both_override = 0;
  int n_two_commits = 0, n_second_only = 0, n_six = 0, n_bypass = 0, n_checked_bypass = 0;
  int n_repair_first = 0, n_named_second = 0;
  int n_repair_second[4] = '{default: 0};

  function automatic va_t random_va();
    return {$urandom(), $urandom()} & ~va_t'(1);
  endfunction

  function automatic va_t top_of(stack_t s);
    return s.depth == 0 ? '0 : s.slot[(s.depth - 1) % 32];
  endfunction

  function automatic void push(ref stack_t s, input va_t a);
    s.slot[s.depth % 32] = a;
    if (s.depth != 63) s.depth++;
  endfunction

  function automatic void pop(ref stack_t s);
    if (s.depth != 0) s.depth--;
  endfunction

  function automatic void apply(ref stack_t s, input acts_t a);
    for (int i = 0; i < int'(a.pcnt); i++) push(s, a.push[i]);
    case (a.op)
      `LFE_RAS_PUSH: push(s, a.exit_addr);
      `LFE_RAS_POP: pop(s);
      `LFE_RAS_POP_PUSH: begin
        pop(s);
        push(s, a.exit_addr);
      end
      default: ;
    endcase
  endfunction

  function automatic bit exit_pushes(logic [1:0] op);
    return op == `LFE_RAS_PUSH || op == `LFE_RAS_POP_PUSH;
  endfunction

  function automatic int pushes_of(acts_t a);
    return int'(a.pcnt) + (exit_pushes(a.op) ? 1 : 0);
  endfunction

  function automatic bit any_action(acts_t a);
    return a.pcnt != 0 || a.op != `LFE_RAS_NONE;
  endfunction

  function automatic va_t ptop_of(acts_t a);
    if (a.op == `LFE_RAS_NONE && a.pcnt >= 1) return a.push[a.pcnt-1];
    if (a.op == `LFE_RAS_POP && a.pcnt >= 2) return a.push[a.pcnt-2];
    return '0;
  endfunction

  function automatic bit saturates(acts_t a, int depth);
    return depth + int'(a.pcnt) + (a.op == `LFE_RAS_PUSH ? 1 : 0) >= 64 && a.pcnt != 0;
  endfunction

  function automatic summary_t summary_of(acts_t a);
    summary_t s;
    s.pcnt = a.pcnt;
    s.ptop = ptop_of(a);
    s.op = a.op;
    s.exit_addr = a.exit_addr;
    return s;
  endfunction

  // The single block's check compares the embedded pushes, and the exit is left to the rest of
  // P1. The pair's second block is compared whole.
  function automatic bit single_differs(summary_t s, acts_t a, int depth);
    return s.pcnt != a.pcnt || s.ptop != ptop_of(a) || saturates(a, depth);
  endfunction

  function automatic bit second_differs(summary_t s, acts_t a, int depth);
    return single_differs(s, a, depth) || s.op != a.op ||
           (exit_pushes(a.op) && s.exit_addr != a.exit_addr);
  endfunction

  // Pushes dominate while the stack is shallow and pops while it is deep, so that the depth
  // sweeps from 0 to 63 now and then.
  int bias = 50;
  function automatic acts_t random_acts();
    acts_t a;
    int r = $urandom_range(99);
    a.pcnt = (r < 30) ? 0 : (r < 60) ? 1 : (r < 82) ? 2 : 3;
    for (int i = 0; i < Pushes; i++) a.push[i] = random_va();
    r = $urandom_range(99);
    if (r < bias) a.op = `LFE_RAS_POP;
    else if (r < bias + 20) a.op = `LFE_RAS_PUSH;
    else if (r < bias + 28) a.op = `LFE_RAS_POP_PUSH;
    else a.op = `LFE_RAS_NONE;
    if (a.pcnt == 3 && a.op != `LFE_RAS_POP) a.op = `LFE_RAS_NONE;
    // now and then a run of blocks with three pushes each, as nested calls give
    if (cycles % 500 < 60 && spec.depth < 45 && $urandom_range(99) < 70) begin
      a.pcnt = $urandom_range(2, 3);
      a.op = (a.pcnt == 3) ? (($urandom_range(1) == 1) ? `LFE_RAS_POP : `LFE_RAS_NONE) : `LFE_RAS_PUSH;
    end
    a.exit_addr = random_va();
    return a;
  endfunction

  function automatic acts_t no_acts();
    acts_t a;
    a.pcnt = 0;
    for (int i = 0; i < Pushes; i++) a.push[i] = random_va();
    a.op = `LFE_RAS_NONE;
    a.exit_addr = random_va();
    return a;
  endfunction

  // A wrong summary now and then, as a stale micro-BTB entry gives.
  function automatic summary_t perturb(summary_t s, bit whole);
    summary_t w = s;
    if ($urandom_range(99) < 8) begin
      w.pcnt = $urandom_range(3);
      if (w.pcnt == 3 && w.op != `LFE_RAS_POP) w.pcnt = 2;
      w.ptop = random_va();
    end
    if (whole && $urandom_range(99) < 3) begin
      w.op = (w.op == `LFE_RAS_NONE) ? `LFE_RAS_PUSH : `LFE_RAS_NONE;
      if (w.pcnt == 3) w.op = `LFE_RAS_NONE;
      w.exit_addr = random_va();
    end
    return w;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycles, what);
  endfunction

  function automatic int staged();
    return int'(in_p1b) + int'(in_p1) + int'(in_read);
  endfunction

  function automatic int ftq_count();
    return flight.size() - staged();
  endfunction

  task automatic idle_inputs();
    adv_valid = 1'b0;
    adv_pair = 1'b0;
    adv_pcnt = '0;
    adv_ptop = '0;
    adv_op = '0;
    adv_addr = '0;
    ovr_valid = 1'b0;
    p1b_ovr_valid = 1'b0;
    rep_valid = 1'b0;
    rep_ckpt = '0;
    rep_pcnt = '0;
    rep_op = '0;
    rep_addr_own = 1'b0;
    rep_addr = '0;
    commit_valid = 1'b0;
    commit2_valid = 1'b0;
  endtask

  task automatic drive_p1(acts_t a);
    p1_pcnt = `LFE_RAS_PCNT_W'(a.pcnt);
    for (int i = 0; i < Pushes; i++) p1_push[i*`LFE_VA_W+:`LFE_VA_W] = a.push[i];
    p1_op = a.op;
    p1_addr = a.exit_addr;
    p1_ptop = ptop_of(a);
  endtask

  task automatic drive_p1b(acts_t a);
    p1b_pcnt = `LFE_RAS_PCNT_W'(a.pcnt);
    for (int i = 0; i < Pushes; i++) p1b_push[i*`LFE_VA_W+:`LFE_VA_W] = a.push[i];
    p1b_op = a.op;
    p1b_addr = a.exit_addr;
    p1b_ptop = ptop_of(a);
  endtask

  task automatic drive_adv(summary_t s, bit pair);
    adv_valid = 1'b1;
    adv_pair = pair;
    adv_pcnt = `LFE_RAS_PCNT_W'(s.pcnt);
    adv_ptop = s.ptop;
    adv_op = s.op;
    adv_addr = s.exit_addr;
  endtask

  // ONE CYCLE
  // Inputs are set after the falling edge, the checks of P1 and P1B first, and the top is
  // compared once they are driven, since it takes their writes through the bypass.
  task automatic step();
    acts_t a;
    acts_t b_acts;
    acts_t driven_b;
    summary_t s;
    block_t b;
    block_t second;
    int pos_p1b;
    int pos_p1;
    int ncommit;
    int idx;
    int keep;
    int r;
    bit exp_p1;
    bit exp_p1b;
    bit cut;
    bit do_rep;
    bit rep_none;
    bit named_commit;
    bit own_exit;
    bit excluded;
    bit next_p1b;
    bit next_p1;
    bit next_read;
    bit had_p1b;

    @(negedge clk);
    idle_inputs();
    cycles++;
    if (spec.depth >= 60) bias = 70;
    if (spec.depth <= 3) bias = 20;

    pos_p1b = ftq_count();
    pos_p1 = pos_p1b + int'(in_p1b);

    // CHECKS OF P1 AND P1B
    exp_p1 = 1'b0;
    exp_p1b = 1'b0;
    cut = 1'b0;
    if (in_p1) begin
      b = flight[pos_p1];
      drive_p1(b.acts);
      exp_p1 = b.pair_first ? any_action(b.acts) :
                              single_differs(b.summary, b.acts, b.start.depth);
    end
    if (in_p1b) begin
      b = flight[pos_p1b];
      // a trace miss of the second block cuts the pair and writes no actions
      cut = $urandom_range(99) < 4;
      driven_b = cut ? no_acts() : b.acts;
      drive_p1b(driven_b);
      exp_p1b = second_differs(b.summary, driven_b, b.start.depth);
    end
    #1;
    // Behind a second block whose summary was wrong, the block in P1 started from P0's state,
    // and the P1B override drops it.
    if (!(in_p1b && flight[pos_p1b].wrong) && p1_differs !== exp_p1)
      fail($sformatf("p1_differs %b, expected %b", p1_differs, exp_p1));
    if (p1b_differs !== exp_p1b) begin
      fail($sformatf("p1b_differs %b, expected %b", p1b_differs, exp_p1b));
    end

    // While a block whose summary was wrong waits for its check, the state is P0's. A cut
    // writes no actions for the second block and drops every younger block.
    excluded = cut;
    for (int k = pos_p1b; k < flight.size(); k++) if (flight[k].wrong) excluded = 1'b1;
    if (!excluded) begin
      if (int'(top_depth) != spec.depth || top_addr != top_of(spec)) begin
        fail($sformatf("top %h depth %0d, expected %h %0d", top_addr, top_depth, top_of(spec),
                       spec.depth));
      end
      if (in_p1b && u_dut.top_reg[`LFE_VA_W-2+9] &&
          u_dut.top_reg[`LFE_VA_W-2+8-:6] == u_dut.p1b_ptr_reg[5:0])
        n_checked_bypass++;
    end
    had_p1b = in_p1b;

    // The P1B override wins over P1's. Besides the return stack, the rest of the checks may
    // override a block for reasons of their own.
    if (in_p1b) p1b_ovr_valid = exp_p1b || cut || $urandom_range(99) < 3;
    if (in_p1) ovr_valid = exp_p1 || $urandom_range(99) < 3;
    if (p1b_ovr_valid) n_p1b_override++;
    if (p1b_ovr_valid && ovr_valid) n_both_override++;
    if (cut) n_cut++;
    if (ovr_valid && !p1b_ovr_valid) begin
      n_override++;
      if (flight[pos_p1].pair_first) n_first_override++;
    end
    if (in_p1 && in_p1b && !p1b_ovr_valid && !ovr_valid &&
        pushes_of(flight[pos_p1].acts) == 3 && pushes_of(flight[pos_p1b].acts) == 3)
      n_six++;

    // COMMIT AND REPAIR
    // Up to two of the oldest FTQ blocks commit. A repair names an FTQ block, which may be the
    // youngest one committing in this cycle, or names none.
    ncommit = 0;
    if (ftq_count() > 0 && ($urandom_range(99) < 35 || ftq_count() >= MaxFtq - 2)) ncommit = 1;
    if (ncommit == 1 && ftq_count() > 1 && ($urandom_range(99) < 50 || ftq_count() >= MaxFtq - 2))
      ncommit = 2;

    do_rep = $urandom_range(999) < 40;
    rep_none = do_rep && $urandom_range(99) < 10;
    named_commit = do_rep && !rep_none && ncommit > 0 && $urandom_range(99) < 20;
    idx = 0;
    if (do_rep && rep_none) begin
      if (flight.size() <= ncommit) do_rep = 1'b0;
    end else if (named_commit) begin
      idx = ncommit - 1;
    end else if (do_rep) begin
      if (ftq_count() <= ncommit) do_rep = 1'b0;
      else idx = $urandom_range(ftq_count() - 1, ncommit);
    end

    if (do_rep) begin
      n_repair++;
      rep_valid = 1'b1;
      if (rep_none) begin
        // the oldest block not committing: its start, nothing applied
        n_none++;
        rep_ckpt = flight[ncommit].ckpt;
        spec = flight[ncommit].start;
        while (flight.size() > ncommit) void'(flight.pop_back());
      end else begin
        b = flight[idx];
        keep = $urandom_range(b.acts.pcnt);
        a = b.acts;
        a.pcnt = keep;
        r = $urandom_range(99);
        own_exit = 1'b0;
        if (r < 30 || keep != b.acts.pcnt) begin
          a.op = (r < 30) ? `LFE_RAS_NONE : random_acts().op;
          if (keep == 3 && a.op != `LFE_RAS_POP) a.op = `LFE_RAS_NONE;
          a.exit_addr = random_va();
        end else begin
          // the recorded exit again, its push from the block's own entry
          own_exit = 1'b1;
          n_repair_own++;
        end
        rep_ckpt = b.ckpt;
        rep_pcnt = `LFE_RAS_PCNT_W'(keep);
        rep_op = a.op;
        rep_addr_own = own_exit;
        rep_addr = own_exit ? random_va() : a.exit_addr;
        while (flight.size() > idx + 1) void'(flight.pop_back());
        spec = b.start;
        apply(spec, a);
        flight[idx].acts = a;
        if (b.pair_first) n_repair_first++;
        if (b.pair_second) n_repair_second[keep]++;
        if (named_commit) begin
          n_named_commit++;
          if (idx == 1) n_named_second++;
        end
      end
      in_p1 = 1'b0;
      in_read = 1'b0;
      in_p1b = 1'b0;
    end

    for (int k = 0; k < ncommit; k++) begin
      b = flight.pop_front();
      if (k == 0) commit_valid = pushes_of(b.acts) != 0;
      else commit2_valid = pushes_of(b.acts) != 0;
    end
    if (commit_valid && commit2_valid) n_two_commits++;
    if (!commit_valid && commit2_valid) n_second_only++;
    if (do_rep) begin
      if (trace)
        $display("cyc %0d repair ckpt %h pcnt %0d op %0d own %b | commit %b%b | spec depth %0d",
                 cycles, rep_ckpt, rep_pcnt, rep_op, rep_addr_own, commit_valid, commit2_valid,
                 spec.depth);
      @(posedge clk);
      return;
    end
    pos_p1b -= ncommit;
    pos_p1 -= ncommit;

    // OVERRIDES
    next_p1b = in_p1 && flight[pos_p1].pair_first;
    if (p1b_ovr_valid) begin
      b = flight[pos_p1b];
      while (flight.size() > pos_p1b) void'(flight.pop_back());
      spec = b.start;
      if (!cut) begin
        b.wrong = 1'b0;
        flight.push_back(b);
        apply(spec, b.acts);
      end
      next_p1b = 1'b0;
    end else if (ovr_valid) begin
      b = flight[pos_p1];
      while (flight.size() > pos_p1) void'(flight.pop_back());
      b.wrong = 1'b0;
      flight.push_back(b);
      spec = b.start;
      apply(spec, b.acts);
      next_p1b = 1'b0;
    end
    // the checked blocks' placeholders are written now
    for (int k = 0; k < flight.size() && k <= pos_p1; k++) flight[k].wrong = 1'b0;

    // ADVANCE of a single block or of a pair with the second block's summary
    next_p1 = 1'b0;
    next_read = 1'b0;
    if (!p1b_ovr_valid && !ovr_valid && $urandom_range(99) < 70) begin
      next_p1 = 1'b1;
      b.start = spec;
      b.ckpt = ckpt;
      b.pair_second = 1'b0;
      if ($urandom_range(99) < pair_pct) begin
        // the first block of a pair has no action, unless the micro-BTB is stale
        n_pairs++;
        next_read = 1'b1;
        a = ($urandom_range(99) < 3) ? random_acts() : no_acts();
        b.acts = a;
        b.pair_first = 1'b1;
        b.wrong = any_action(a);
        b_acts = random_acts();
        s = perturb(summary_of(b_acts), 1'b1);
        b.summary = s;
        flight.push_back(b);
        apply(spec, a);
        second.acts = b_acts;
        second.start = spec;
        second.ckpt = ckpt;
        second.summary = s;
        second.pair_first = 1'b0;
        second.pair_second = 1'b1;
        second.wrong = second_differs(s, b_acts, second.start.depth);
        flight.push_back(second);
        apply(spec, b_acts);
        drive_adv(s, 1'b1);
        a = b_acts;
      end else begin
        a = random_acts();
        s = perturb(summary_of(a), 1'b0);
        b.acts = a;
        b.summary = s;
        b.pair_first = 1'b0;
        b.wrong = single_differs(s, a, b.start.depth);
        flight.push_back(b);
        apply(spec, a);
        drive_adv(s, 1'b0);
      end
      if (a.pcnt > 1) n_multi++;
      if (a.pcnt > 0 && a.op == `LFE_RAS_POP) n_own_return++;
      if (spec.depth >= 63 && a.pcnt != 0) n_full_depth++;
      if (b.start.depth > 32) n_deep++;
    end
    in_p1b = next_p1b;
    in_p1 = next_p1;
    in_read = next_read;
    if (had_p1b && adv_valid && !ovr_valid && !p1b_ovr_valid && u_dut.below_raw[`LFE_VA_W-2+9] &&
        u_dut.below_raw[`LFE_VA_W-2+8-:6] == u_dut.p1b_ptr_reg[5:0])
      n_bypass++;
    if (trace)
      $display("cyc %0d adv %b pair %b pcnt %0d op %0d | ovr %b p1b_ovr %b rep %b | commit %b%b | spec depth %0d | dut depth %0d top %h",
               cycles, adv_valid, adv_pair, adv_pcnt, adv_op, ovr_valid, p1b_ovr_valid, rep_valid,
               commit_valid, commit2_valid, spec.depth, top_depth, top_addr);

    @(posedge clk);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", n_cycles));
    void'($value$plusargs("pairs=%d", pair_pct));
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    idle_inputs();
    drive_p1(no_acts());
    drive_p1b(no_acts());
    spec.depth = 0;
    for (int i = 0; i < 32; i++) spec.slot[i] = '0;
    in_p1 = 1'b0;
    in_read = 1'b0;
    in_p1b = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    repeat (n_cycles) step();
    $display("ras seed %0d: %0d cycles, %0d errors", seed, cycles, errors);
    $display("  multi-push %0d, own returns %0d, overrides %0d, repairs %0d (own exit %0d, none %0d)",
             n_multi, n_own_return, n_override, n_repair, n_repair_own, n_none);
    $display("  blocks started deeper than 32: %0d, reaching depth 63: %0d, repairs of a committing block %0d (the younger of two %0d)",
             n_deep, n_full_depth, n_named_commit, n_named_second);
    $display("  pairs %0d, P1B overrides %0d (cuts %0d, with a P1 override %0d), first-block overrides %0d",
             n_pairs, n_p1b_override, n_cut, n_both_override, n_first_override);
    $display("  two commits %0d (younger alone %0d), six pushes %0d, top bypass %0d, below bypass %0d",
             n_two_commits, n_second_only, n_six, n_checked_bypass, n_bypass);
    $display("  repairs of a first block %0d, of a second block keeping 0/1/2/3 pushes %0d/%0d/%0d/%0d",
             n_repair_first, n_repair_second[0], n_repair_second[1], n_repair_second[2],
             n_repair_second[3]);
    if (errors == 0 && n_multi > 0 && n_override > 0 && n_repair_own > 0 && n_full_depth > 0 &&
        (pair_pct == 0 || (n_pairs > 0 && n_p1b_override > 0 && n_cut > 0 && n_six > 0 &&
                           n_checked_bypass > 0 && n_first_override > 0 && n_repair_first > 0 &&
                           n_repair_second[0] > 0 && n_repair_second[1] > 0 &&
                           n_repair_second[2] > 0)) &&
        n_two_commits > 0 && n_named_second > 0)
      $display("TEST PASSED ras");
    else $display("TEST FAILED ras");
    $finish;
  end

endmodule
