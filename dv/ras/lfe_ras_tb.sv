// Return-stack unit testbench: random blocks with up to three pushes against a slot model.
`include "lfe_defs.vh"

bind lfe_ras lfe_ras_chk u_ras_chk (.*);

module lfe_ras_tb;

  typedef logic [`LFE_VA_W-1:0] va_t;

  localparam int Pushes = `LFE_RAS_PUSHES;
  localparam int MaxFlight = 48;

  // A block's actions: embedded pushes in order, then the exit's action.
  typedef struct {
    int unsigned pcnt;
    va_t push[Pushes];
    logic [1:0] op;
    va_t exit_addr;
  } acts_t;

  // The stack rule of the interface specification.
  typedef struct {
    int depth;
    va_t slot[32];
  } stack_t;

  typedef struct {
    acts_t acts;
    stack_t start;
    logic [`LFE_RAS_CKPT_W-1:0] ckpt;
  } block_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [`LFE_VA_W-1:0] top_addr;
  logic [`LFE_RAS_DEPTH_W-1:0] top_depth;
  logic [`LFE_RAS_CKPT_W-1:0] ckpt;
  logic adv_valid;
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
  logic rep_valid;
  logic [`LFE_RAS_CKPT_W-1:0] rep_ckpt;
  logic [`LFE_RAS_PCNT_W-1:0] rep_pcnt;
  logic [1:0] rep_op;
  logic rep_addr_own;
  va_t rep_addr;
  logic commit_valid;

  lfe_ras u_dut (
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
      .rep_pcnt    (rep_pcnt),
      .rep_op      (rep_op),
      .rep_addr_own(rep_addr_own),
      .rep_addr    (rep_addr),
      .commit_valid(commit_valid)
  );

  always #5 clk = ~clk;

  // MODEL
  stack_t spec;  // state after every block in flight, the one in P1 with its full actions
  block_t flight[$];  // oldest first; the block in P1 is the last one while p1_first
  bit p1_first;
  bit p1_summary_differs;
  int errors = 0;
  int cycles = 0;
  int seed = 1;
  int n_cycles = 200000;

  // coverage counts
  int n_multi = 0, n_override = 0, n_repair_own = 0, n_deep = 0, n_full_depth = 0;
  int n_own_return = 0, n_named_commit = 0, n_repair = 0, n_none = 0;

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

  function automatic int pushes_of(acts_t a);
    return int'(a.pcnt) + ((a.op == `LFE_RAS_PUSH || a.op == `LFE_RAS_POP_PUSH) ? 1 : 0);
  endfunction

  function automatic va_t ptop_of(acts_t a);
    if (a.op == `LFE_RAS_NONE && a.pcnt >= 1) return a.push[a.pcnt-1];
    if (a.op == `LFE_RAS_POP && a.pcnt >= 2) return a.push[a.pcnt-2];
    return '0;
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
    a.exit_addr = random_va();
    return a;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycles, what);
  endfunction

  task automatic idle_inputs();
    adv_valid = 1'b0;
    adv_pcnt = '0;
    adv_ptop = '0;
    adv_op = '0;
    adv_addr = '0;
    ovr_valid = 1'b0;
    rep_valid = 1'b0;
    rep_ckpt = '0;
    rep_pcnt = '0;
    rep_op = '0;
    rep_addr_own = 1'b0;
    rep_addr = '0;
    commit_valid = 1'b0;
  endtask

  task automatic drive_p1(acts_t a);
    p1_pcnt = `LFE_RAS_PCNT_W'(a.pcnt);
    for (int i = 0; i < Pushes; i++) p1_push[i*`LFE_VA_W+:`LFE_VA_W] = a.push[i];
    p1_op = a.op;
    p1_addr = a.exit_addr;
    p1_ptop = ptop_of(a);
  endtask

  // ONE CYCLE
  // Inputs are set after the falling edge; the model moves at the rising edge.
  task automatic step();
    acts_t a;
    acts_t s;
    bit do_adv;
    bit do_rep;
    bit own_exit;
    bit named_commit;
    int idx;
    int keep;
    block_t b;
    int r;

    @(negedge clk);
    idle_inputs();
    cycles++;
    if (spec.depth >= 60) bias = 70;
    if (spec.depth <= 3) bias = 20;

    // P1 block: the DUT compares its summary and overrides in the same cycle
    if (p1_first) begin
      drive_p1(flight[$].acts);
      #1;
      if (p1_differs !== p1_summary_differs) begin
        fail($sformatf("p1_differs %b, expected %b", p1_differs, p1_summary_differs));
      end
      ovr_valid = p1_differs;
      if (p1_differs) n_override++;
    end

    r = $urandom_range(999);
    do_rep = r < 40 && flight.size() > (p1_first ? 1 : 0);

    // COMMIT of the oldest block, which may also be the one a repair names in this cycle
    named_commit = 1'b0;
    if (flight.size() > (p1_first ? 1 : 0) &&
        ($urandom_range(99) < 35 || flight.size() >= MaxFlight)) begin
      named_commit = do_rep && $urandom_range(99) < 20;
      b = flight.pop_front();
      commit_valid = pushes_of(b.acts) != 0;
      if (named_commit) flight.push_front(b);
      else if (flight.size() <= (p1_first ? 1 : 0)) do_rep = 1'b0;
    end

    if (do_rep) begin
      n_repair++;
      rep_valid = 1'b1;
      if (!named_commit && $urandom_range(99) < 10) begin
        // naming no entry: the oldest block's start, nothing applied
        n_none++;
        rep_ckpt = flight[0].ckpt;
        spec = flight[0].start;
        flight.delete();
      end else begin
        // The block in its first P1 cycle is not in the FTQ yet, so no redirect names it.
        idx = named_commit ? 0 : $urandom_range(flight.size() - (p1_first ? 2 : 1));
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
        while (flight.size() > idx) void'(flight.pop_back());
        spec = b.start;
        apply(spec, a);
        b.acts = a;
        if (named_commit) begin
          // committed in this cycle with its corrected actions
          commit_valid = pushes_of(a) != 0;
          n_named_commit++;
        end else begin
          flight.push_back(b);
        end
      end
      p1_first = 1'b0;
    end else if (!ovr_valid && $urandom_range(99) < 70) begin
      // ADVANCE with a summary, sometimes a wrong one
      a = random_acts();
      s = a;
      adv_valid = 1'b1;
      b.start = spec;
      b.ckpt = ckpt;
      b.acts = a;
      adv_pcnt = `LFE_RAS_PCNT_W'(a.pcnt);
      adv_ptop = ptop_of(a);
      adv_op = a.op;
      adv_addr = a.exit_addr;
      if ($urandom_range(99) < 8) begin
        adv_pcnt = `LFE_RAS_PCNT_W'($urandom_range(3));
        if (adv_pcnt == 3 && adv_op != `LFE_RAS_POP) adv_pcnt = 2;
        adv_ptop = random_va();
      end
      p1_summary_differs = (int'(adv_pcnt) != int'(a.pcnt)) || (adv_ptop != ptop_of(a)) ||
                           (b.start.depth + int'(a.pcnt) + (a.op == `LFE_RAS_PUSH ? 1 : 0) >= 64 &&
                            a.pcnt != 0);
      if (a.pcnt > 1) n_multi++;
      if (a.pcnt > 0 && a.op == `LFE_RAS_POP) n_own_return++;
      if (b.start.depth + int'(a.pcnt) >= 63) n_full_depth++;
      if (b.start.depth > 32) n_deep++;
      flight.push_back(b);
      apply(spec, a);
      p1_first = 1'b1;
    end else begin
      p1_first = 1'b0;
    end

    @(posedge clk);
    #1;
    // In the first P1 cycle of a block with a differing summary, the state is P0's until the
    // override at the end of that cycle.
    if (!(p1_first && p1_summary_differs)) begin
      if (int'(top_depth) != spec.depth || top_addr != top_of(spec)) begin
        fail($sformatf("top %h depth %0d, expected %h %0d", top_addr, top_depth, top_of(spec),
                       spec.depth));
      end
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", n_cycles));
    void'($urandom(seed));
    idle_inputs();
    drive_p1('{default: '0});
    spec.depth = 0;
    for (int i = 0; i < 32; i++) spec.slot[i] = '0;
    p1_first = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (n_cycles) step();
    $display("ras seed %0d: %0d cycles, %0d errors", seed, cycles, errors);
    $display("  multi-push %0d, own returns %0d, overrides %0d, repairs %0d (own exit %0d, none %0d)",
             n_multi, n_own_return, n_override, n_repair, n_repair_own, n_none);
    $display("  blocks started deeper than 32: %0d, reaching depth 63: %0d, repairs of a committing block %0d",
             n_deep, n_full_depth, n_named_commit);
    if (errors == 0 && n_multi > 0 && n_override > 0 && n_repair_own > 0 && n_full_depth > 0)
      $display("TEST PASSED ras");
    else $display("TEST FAILED ras");
    $finish;
  end

endmodule
