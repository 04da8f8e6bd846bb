`include "lfe_defs.vh"

module lfe_predecode_tb;
  import lfe_predecode_model_pkg::*;

  localparam int MaxReports = 30;
  localparam int MaxFailures = 200;
  localparam longint RedirectLimit = 4;
  localparam longint ProgressLimit = 400;
  localparam int QueueDepth = 4;
  localparam int DrainLimit = 2000;
  localparam int SourcePool = 3;  // sets and ways used by bundle sources, so that kills match

  // DUT PORTS
  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  logic                             be_flush = 1'b0;
  logic                             rep_valid = 1'b0;
  logic                             fb_valid = 1'b0;
  logic                             fb_pop;
  logic [       `LFE_FTQ_IDX_W-1:0] fb_ftq_idx = '0;
  logic [            `LFE_VA_W-1:0] fb_start_pc = '0;
  logic [          `LFE_HOFF_W-1:0] fb_end_hoff = '0;
  logic                             fb_taken = 1'b0;
  logic [          `LFE_XFER_W-1:0] fb_kind = '0;
  logic [            `LFE_VA_W-1:0] fb_next_pc = '0;
  logic [            `LFE_VA_W-1:0] fb_win_va = '0;
  logic                             fb_cont = 1'b0;
  logic                             fb_last = 1'b0;
  logic [           `LFE_EXC_W-1:0] fb_exc = '0;
  logic [       `LFE_IC_HALF_W-1:0] fb_data = '0;
  logic                             fb_src_valid = 1'b0;
  logic [        `LFE_IC_SET_W-1:0] fb_src_set = '0;
  logic [        `LFE_IC_WAY_W-1:0] fb_src_way = '0;
  logic                             fb_unfit = 1'b0;
  logic                             kill_valid = 1'b0;
  logic [        `LFE_IC_SET_W-1:0] kill_set = '0;
  logic [        `LFE_IC_WAY_W-1:0] kill_way = '0;
  logic [      `LFE_UOPQ_CNT_W-1:0] uopq_free = '0;
  logic [           `LFE_LANES-1:0] pd_valid;
  logic [`LFE_LANES*`LFE_PDI_W-1:0] pd_lane;
  logic                             pd_src_valid;
  logic [        `LFE_IC_SET_W-1:0] pd_src_set;
  logic [        `LFE_IC_WAY_W-1:0] pd_src_way;
  logic                             pd_unfit;
  logic                             dec_rdr_valid;
  logic [       `LFE_FTQ_IDX_W-1:0] dec_rdr_idx;
  logic [          `LFE_SLOT_W-1:0] dec_rdr_slot;
  logic                             dec_rdr_at;
  logic [            `LFE_VA_W-1:0] dec_rdr_pc;
  logic [            `LFE_VA_W-1:0] dec_rdr_target;
  logic [          `LFE_HOFF_W-1:0] dec_rdr_end_hoff;
  logic                             dec_rdr_taken;
  logic [          `LFE_XFER_W-1:0] dec_rdr_kind;

  always #5 clk = ~clk;

  lfe_predecode u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .be_flush        (be_flush),
      .rep_valid       (rep_valid),
      .fb_valid        (fb_valid),
      .fb_pop          (fb_pop),
      .fb_ftq_idx      (fb_ftq_idx),
      .fb_start_pc     (fb_start_pc),
      .fb_end_hoff     (fb_end_hoff),
      .fb_taken        (fb_taken),
      .fb_kind         (fb_kind),
      .fb_next_pc      (fb_next_pc),
      .fb_win_va       (fb_win_va),
      .fb_cont         (fb_cont),
      .fb_last         (fb_last),
      .fb_exc          (fb_exc),
      .fb_data         (fb_data),
      .fb_src_valid    (fb_src_valid),
      .fb_src_set      (fb_src_set),
      .fb_src_way      (fb_src_way),
      .fb_unfit        (fb_unfit),
      .kill_valid      (kill_valid),
      .kill_set        (kill_set),
      .kill_way        (kill_way),
      .tc_clear        (1'b0),
      .uopq_free       (uopq_free),
      .pd_valid        (pd_valid),
      .pd_lane         (pd_lane),
      .pd_src_valid    (pd_src_valid),
      .pd_src_set      (pd_src_set),
      .pd_src_way      (pd_src_way),
      .pd_unfit        (pd_unfit),
      .dec_rdr_valid   (dec_rdr_valid),
      .dec_rdr_idx     (dec_rdr_idx),
      .dec_rdr_slot    (dec_rdr_slot),
      .dec_rdr_at      (dec_rdr_at),
      .dec_rdr_pc      (dec_rdr_pc),
      .dec_rdr_target  (dec_rdr_target),
      .dec_rdr_end_hoff(dec_rdr_end_hoff),
      .dec_rdr_taken   (dec_rdr_taken),
      .dec_rdr_kind    (dec_rdr_kind)
  );

  // RANDOM NUMBERS
  longint unsigned rng_state;

  function automatic longint unsigned rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int below(int n);
    return (n <= 1) ? 0 : int'((rand64() >> 11) % longint'(n));
  endfunction

  function automatic int between(int lo, int hi);
    return lo + below(hi - lo + 1);
  endfunction

  function automatic bit chance(int per_mille);
    return below(1000) < per_mille;
  endfunction

  function automatic logic [4:0] pick_reg();
    case (below(
        5
    ))
      0: return 5'd0;
      1: return 5'd1;
      2: return 5'd5;
      default: return 5'(below(32));
    endcase
  endfunction

  // KNOBS
  int seed;
  int traffic_cycles;
  int block_pm;
  int rvc_pm;
  int straddle_pm;
  int fault_pm;
  int cont_fault_pm;
  int flush_pm;
  int kill_pm;
  int starve_pm;
  int reset_gap;

  function automatic void pick_knobs();
    block_pm = between(300, 900);
    rvc_pm = between(350, 750);
    straddle_pm = between(250, 500);
    fault_pm = between(15, 50);
    cont_fault_pm = between(150, 350);
    flush_pm = between(2, 8);
    kill_pm = between(20, 120);
    starve_pm = between(10, 40);
    reset_gap = between(6000, 12000);
  endfunction

  // COUNTERS
  int count[string];
  int failures;
  int checks;
  longint cycle;

  function automatic void bump(string name);
    if (count.exists(name)) count[name]++;
    else count[name] = 1;
  endfunction

  function automatic int seen(string name);
    return count.exists(name) ? count[name] : 0;
  endfunction

  bit resync;
  longint trace_from = 0;
  longint trace_to = -1;
  bit resync_sent;

  function automatic void fail(string what);
    failures++;
    if (failures <= MaxReports) $display("ERROR cycle %0d: %s", cycle, what);
    resync = 1;
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) checks++;
    else fail(what);
  endfunction

  // INSTRUCTION GENERATION
  function automatic logic [15:0] make_rvc();
    logic [15:0] c = 16'(rand64());
    int pick = below(100);
    if (c[1:0] == 2'b11) c[1:0] = 2'(below(3));
    if (pick < 40) return c;
    if (pick < 50) return {3'b101, c[12:2], 2'b01};  // c.j
    if (pick < 58) return {2'b11, c[13:2], 2'b01};  // c.beqz, c.bnez
    if (pick < 68) return {3'b100, c[12], pick_reg(), 5'b00000, 2'b10};  // c.jr, c.jalr
    if (pick < 86) begin
      // reserved encodings
      case (below(
          10
      ))
        0: return 16'h0000;
        1: return {3'b000, 8'b0, c[4:2], 2'b00};  // c.addi4spn, zero immediate
        2: return {3'b100, c[12:2], 2'b00};
        3: return {3'b001, c[12], 5'b0, c[6:2], 2'b01};  // c.addiw x0
        4: return {3'b011, 1'b0, (c[11:7] == 5'd2) ? 5'd3 : c[11:7], 5'b0, 2'b01};  // c.lui 0
        5: return {3'b011, 1'b0, 5'd2, 5'b0, 2'b01};  // c.addi16sp 0
        6: return {3'b100, 1'b1, 2'b11, c[9:7], 1'b1, c[5:2], 2'b01};
        7: return {3'b010, c[12], 5'b0, c[6:2], 2'b10};  // c.lwsp x0
        8: return {3'b011, c[12], 5'b0, c[6:2], 2'b10};  // c.ldsp x0
        default: return {3'b100, 1'b0, 5'b0, 5'b0, 2'b10};  // c.jr x0
      endcase
    end
    // hints, which expand normally
    case (below(
        6
    ))
      0: return {3'b000, c[12], 5'b0, c[6:2], 2'b01};  // c.addi x0
      1: return {3'b010, c[12], 5'b0, c[6:2], 2'b01};  // c.li x0
      2: return {3'b011, 1'b1, 5'b0, c[6:2], 2'b01};  // c.lui x0
      3: return {3'b100, c[12], 5'b0, (c[6:2] == 0) ? 5'd7 : c[6:2], 2'b10};  // c.mv/c.add x0
      4: return {3'b000, 1'b0, c[11:7], 5'b0, 2'b10};  // c.slli 0
      default: return {3'b100, 1'b0, 2'b00, c[9:7], 5'b0, 2'b01};  // c.srli 0
    endcase
  endfunction

  function automatic logic [31:0] make_wide();
    logic [31:0] x = 32'(rand64());
    int pick = below(100);
    x[1:0] = 2'b11;
    if (pick < 50) begin
      while (x[6:0] == OpJal || x[6:0] == OpJalr || x[6:0] == OpBranch) x[6:2] = 5'(below(32));
      return x;
    end
    if (pick < 70) begin
      logic [2:0] funct3[6] = '{3'd0, 3'd1, 3'd4, 3'd5, 3'd6, 3'd7};
      x[6:0]   = OpBranch;
      x[14:12] = funct3[below(6)];
      return x;
    end
    if (pick < 85) begin
      x[6:0]  = OpJal;
      x[11:7] = pick_reg();
      return x;
    end
    x[6:0]   = OpJalr;
    x[14:12] = 3'b000;
    x[11:7]  = pick_reg();
    x[19:15] = pick_reg();
    return x;
  endfunction

  // one instruction of the block's path, ignoring the prediction
  typedef struct {
    int          offset;
    int          finish;
    logic [2:0]  kind;
    logic [63:0] target;
  } insn_t;

  function automatic void scan(block_c b, ref insn_t insns[$]);
    int offset = int'(b.start_pc[4:0]);
    insns.delete();
    while (offset < 32) begin
      insn_t        i;
      logic  [15:0] low = b.half_at(offset);
      logic  [31:0] x;
      bit           legal = 1;
      i.offset = offset;
      i.finish = offset + ((low[1:0] == 2'b11) ? 4 : 2);
      if (low[1:0] != 2'b11) legal = rvc_expand(low, x);
      else if (offset == 30) x = {b.cont[15:0], low};
      else x = b.window[8*offset+:32];
      i.kind   = xfer_kind(x, legal);
      i.target = b.window_base() + 64'(offset) + direct_offset(x);
      insns.push_back(i);
      offset = i.finish;
    end
  endfunction

  function automatic logic [63:0] random_target();
    logic [63:0] value = rand64();
    return {value[63:1], 1'b0};
  endfunction

  function automatic logic [2:0] other_kind(logic [2:0] kind);
    logic [2:0] k;
    do k = 3'(between(1, 7)); while (k == kind);
    return k;
  endfunction

  function automatic void predict(block_c b, bit trained);
    insn_t insns[$];
    int first_jal = -1;
    int lowest = int'(b.start_pc[4:1]) + 1;
    logic [63:0] base = b.window_base();
    scan(b, insns);
    foreach (insns[i]) if (first_jal < 0 && is_jal_kind(insns[i].kind)) first_jal = i;
    b.taken = 0;
    b.kind = `LFE_XFER_NONE;
    b.end_hoff = 5'(insns[$].finish / 2);

    if (trained) begin
      b.scenario = "trained";
    end else begin
      case (below(
          9
      ))
        0: begin
          b.scenario = "default";
          b.end_hoff = 5'd16;
        end
        1, 2: begin
          int candidates[$];
          b.scenario = "correct";
          foreach (insns[i]) begin
            if ((first_jal < 0 || i <= first_jal) && insns[i].kind != `LFE_XFER_NONE)
              candidates.push_back(i);
          end
          if (candidates.size() > 0) begin
            insn_t k = insns[candidates[below(candidates.size())]];
            b.end_hoff = 5'(k.finish / 2);
            b.kind = k.kind;
            b.taken = (k.kind == `LFE_XFER_COND) ? 1'(below(2)) : 1'b1;
            b.next_pc = is_jalr_kind(k.kind) ? random_target() : k.target;
          end
        end
        3: begin
          int candidates[$];
          b.scenario = "wrong_kind";
          foreach (insns[i]) if (insns[i].kind != `LFE_XFER_NONE) candidates.push_back(i);
          if (candidates.size() > 0) begin
            insn_t k = insns[candidates[below(candidates.size())]];
            b.end_hoff = 5'(k.finish / 2);
            b.kind = other_kind(k.kind);
            b.taken = 1;
            b.next_pc = random_target();
          end
        end
        4: begin
          int candidates[$];
          b.scenario = "non_transfer";
          foreach (insns[i]) if (insns[i].kind == `LFE_XFER_NONE) candidates.push_back(i);
          if (candidates.size() > 0) begin
            insn_t k = insns[candidates[below(candidates.size())]];
            b.end_hoff = 5'(k.finish / 2);
            b.kind = other_kind(`LFE_XFER_NONE);
            b.taken = 1;
            b.next_pc = random_target();
          end
        end
        5: begin
          int candidates[$];
          b.scenario = "wrong_target";
          foreach (insns[i]) begin
            if (insns[i].kind == `LFE_XFER_COND || is_jal_kind(insns[i].kind))
              candidates.push_back(i);
          end
          if (candidates.size() > 0) begin
            insn_t k = insns[candidates[below(candidates.size())]];
            b.end_hoff = 5'(k.finish / 2);
            b.kind = k.kind;
            b.taken = 1;
            b.next_pc = k.target ^ random_target();
          end
        end
        6: begin
          b.scenario = "sequential_end";
          b.end_hoff = 5'(between(lowest, 17));
          if (chance(300)) b.kind = `LFE_XFER_COND;
        end
        default: begin
          b.scenario = "random";
          b.end_hoff = 5'(between(lowest, 17));
          b.kind = 3'(below(8));
          b.taken = (b.kind == `LFE_XFER_NONE) ?
              1'b0 : (b.kind == `LFE_XFER_COND) ? 1'(below(2)) : 1'b1;
          b.next_pc = random_target();
        end
      endcase
    end
    if (!b.taken) begin
      if (b.kind != `LFE_XFER_COND) b.kind = `LFE_XFER_NONE;
      b.next_pc = base + 64'(2 * int'(b.end_hoff));
    end
  endfunction

  int uid;

  function automatic block_c make_block(logic [63:0] start, logic [5:0] idx);
    block_c b = new();
    int offset = int'(start[4:0]);
    bit trained;
    b.uid = uid++;
    b.idx = idx;
    b.start_pc = start;
    b.window = {4{rand64()}};
    b.cont = {4{rand64()}};
    b.exc = `LFE_EXC_NONE;
    b.cont_exc = `LFE_EXC_NONE;
    // instruction bytes from the start to the end of the window
    begin
      int style = below(3);
      int rvc = (style == 0) ? 900 : (style == 1) ? rvc_pm : 200;
      while (offset < 32) begin
        bit wide = !chance(rvc) || (offset == 30 && chance(straddle_pm));
        if (wide) begin
          logic [31:0] x = make_wide();
          if (offset == 30) begin
            b.window[8*30+:16] = x[15:0];
            b.cont[15:0] = x[31:16];
          end else b.window[8*offset+:32] = x;
          offset += 4;
        end else begin
          b.window[8*offset+:16] = make_rvc();
          offset += 2;
        end
      end
    end
    trained = (start[4:0] == 5'd30 && b.window[8*30+:2] == 2'b11 && chance(600));
    predict(b, trained);
    if (chance(fault_pm)) b.exc = chance(500) ? `LFE_EXC_ACCESS : `LFE_EXC_PAGE;
    if (b.has_cont() && chance(cont_fault_pm))
      b.cont_exc = chance(500) ? `LFE_EXC_ACCESS : `LFE_EXC_PAGE;
    b.evaluate();
    return b;
  endfunction

  // FETCH BUFFER AND PATH
  bundle_c        queue                                                         [$];
  bundle_c        held_cont;
  longint         cont_due;
  bundle_c        last_popped;
  block_c         live                                                          [$];
  logic    [63:0] path_pc;
  logic    [ 5:0] path_idx;
  bit             dropping;  // an unrepaired decode redirect is expected
  bit             fault_stop;  // a first-window fault stops fetch until a flush
  longint         quiet_until;
  longint         rep_at;
  logic    [63:0] rep_target;
  logic    [ 5:0] rep_idx;
  bit             rep_decode;  // the coming repair follows a decode redirect
  longint         flush_at;
  bit             traffic_on;
  bit             done;
  int             starve_left;
  int             reset_left;
  bit             after_reset;
  longint         reset_due;
  longint         last_progress;
  longint         kill_cycles                                                   [$];
  int             kill_keys                                                     [$];

  function automatic logic [63:0] new_start();
    logic [63:0] start = random_target();
    int place = below(6);
    if (place == 0) start[11:5] = 7'h7f;  // last window of a page
    if (place == 1) start[5] = 1'b1;  // second window of a line
    if (chance(250)) start[4:0] = 5'd30;
    return start;
  endfunction

  function automatic bundle_c make_bundle(block_c b, bit cont);
    bundle_c bundle = new(b, cont);
    bundle.src_valid = chance(850);
    bundle.src_set = 8'(below(SourcePool));
    bundle.src_way = 2'(below(SourcePool));
    bundle.unfit = chance(60);
    if (bundle.unfit) bundle.unfit_from = 0;
    if (cont && !b.start_pc[5] && b.window_bundle != null) begin
      // both halves of one line share the source
      bundle.src_valid = b.window_bundle.src_valid;
      bundle.src_set   = b.window_bundle.src_set;
      bundle.src_way   = b.window_bundle.src_way;
    end
    if ((!cont && b.exc != `LFE_EXC_NONE) || (cont && b.cont_exc != `LFE_EXC_NONE))
      bundle.src_valid = 0;
    return bundle;
  endfunction

  function automatic void add_block();
    block_c b = make_block(path_pc, path_idx);
    b.window_bundle = make_bundle(b, 0);
    queue.push_back(b.window_bundle);
    if (b.has_cont()) begin
      // the continuation can arrive a few cycles after its window
      b.cont_bundle = make_bundle(b, 1);
      held_cont = b.cont_bundle;
      cont_due = cycle + 1 + (chance(400) ? longint'(between(1, 6)) : 64'd0);
    end
    b.dropped = dropping;
    b.ready_cycle = -1;
    bump({"scenario_", b.scenario});
    if (dropping) bump("blocks_dropped");
    else begin
      live.push_back(b);
      if (b.has_cont() && !b.needs_cont) bump("blocks_continuation_unused");
    end
    if (b.exc != `LFE_EXC_NONE) begin
      fault_stop = 1;
      flush_at   = cycle + longint'(between(5, 40));
    end
    if (b.has_redirect && !dropping) dropping = 1;
    path_pc  = b.next_pc;
    path_idx = (path_idx == 6'(`LFE_FTQ_DEPTH - 1)) ? 6'd0 : path_idx + 1'b1;
  endfunction

  function automatic void clear_fetch();
    queue.delete();
    live.delete();
    held_cont = null;
    dropping = 0;
    fault_stop = 0;
    rep_at = -1;
    rep_decode = 0;
    path_pc = new_start();
    path_idx = 6'(below(`LFE_FTQ_DEPTH));
  endfunction

  // DRIVER
  always @(negedge clk) begin
    longint now;
    now = cycle + 1;
    if (done) begin
      rst_n <= 1'b1;
      be_flush <= 1'b0;
      rep_valid <= 1'b0;
      fb_valid <= 1'b0;
      kill_valid <= 1'b0;
    end else if (reset_left > 0 || (traffic_on && now >= reset_due)) begin
      if (reset_left == 0) begin
        reset_left = between(1, 3);
        bump("resets");
      end
      reset_left--;
      if (reset_left == 0) begin
        after_reset = 1;
        reset_due   = now + longint'(reset_gap);
      end
      rst_n <= 1'b0;
      be_flush <= 1'(below(2));
      rep_valid <= 1'(below(2));
      fb_valid <= 1'(below(2));
      kill_valid <= 1'(below(2));
      uopq_free <= 6'(below(33));
    end else begin
      bit first;
      bit flush;
      bit fetch_open;
      first = after_reset;
      after_reset = 0;
      rst_n <= 1'b1;
      if (first) begin
        clear_fetch();
        quiet_until = now - 1;
      end

      // flushes and repairs
      flush = traffic_on && (resync || chance(flush_pm) || (flush_at >= 0 && now >= flush_at) ||
                             (first && seen("resets") % 2 == 0));
      be_flush <= flush;
      if (flush) begin
        if (resync) resync_sent = 1;
        resync   = 0;
        flush_at = -1;
      end
      rep_valid <= (rep_at == now);

      // micro-op queue space
      if (starve_left > 0) begin
        starve_left--;
        uopq_free <= 6'(below(16));
      end else if (traffic_on && chance(starve_pm)) begin
        starve_left = between(1, 20);
        uopq_free <= 6'(below(16));
      end else uopq_free <= 6'(between(16, `LFE_UOPQ_DEPTH));

      // kills of bundle sources
      kill_valid <= first || chance(kill_pm);
      kill_set   <= 8'(below(SourcePool));
      kill_way   <= 2'(below(SourcePool));
      // aim at bytes that predecode holds
      if (last_popped != null && chance(200)) begin
        kill_set <= last_popped.src_set;
        kill_way <= last_popped.src_way;
      end

      // new blocks enter the fetch buffer
      fetch_open = traffic_on && now > quiet_until && !fault_stop && queue.size() < QueueDepth;
      if (held_cont != null) begin
        if (now >= cont_due) begin
          queue.push_back(held_cont);
          held_cont = null;
        end
      end else if (fetch_open && (first || chance(block_pm))) begin
        add_block();
      end
      fb_valid <= queue.size() > 0;
      if (queue.size() > 0) drive_bundle(queue[0]);
    end
  end

  task automatic drive_bundle(bundle_c bundle);
    block_c b = bundle.block;
    fb_ftq_idx <= b.idx;
    fb_start_pc <= b.start_pc;
    fb_end_hoff <= b.end_hoff;
    fb_taken <= b.taken;
    fb_kind <= b.kind;
    fb_next_pc <= b.next_pc;
    fb_win_va <= bundle.cont ? b.window_base() + 64'd32 : b.window_base();
    fb_cont <= bundle.cont;
    fb_last <= bundle.cont || !b.has_cont();
    fb_exc <= bundle.cont ? b.cont_exc : b.exc;
    fb_data <= bundle.cont ? b.cont : b.window;
    fb_src_valid <= bundle.src_valid;
    fb_src_set <= bundle.src_set;
    fb_src_way <= bundle.src_way;
    fb_unfit <= bundle.unfit;
  endtask

  // MONITOR
  bit         prev_flush;
  bit         prev_reset;
  logic [5:0] prev_free;

  always @(posedge clk) begin
    if (!done) begin
      cycle++;
      monitor();
    end
  end

  function automatic void monitor();
    if (!rst_n) begin
      // the registered outputs are cleared by the first reset edge
      if (prev_reset) begin
        check(pd_valid == '0, "pd_valid high in reset");
        check(!dec_rdr_valid, "dec_rdr_valid high in reset");
      end
      if (!prev_reset && (pd_valid != '0 || dec_rdr_valid)) bump("outputs_in_first_reset_cycle");
      if (fb_pop && fb_valid) bump("pops_in_reset");
      prev_reset = 1;
      clear_fetch();
      kill_cycles.delete();
      kill_keys.delete();
      prev_flush = 0;
      resync = 0;
      resync_sent = 0;
      flush_at = -1;
      last_progress = cycle;
      return;
    end

    // after a failure, outputs are not checked until the flush that resynchronizes the model
    if (!resync && !resync_sent) begin
      if (pd_valid != '0) check_group();
      if (dec_rdr_valid) check_redirect();
    end
    prev_reset = 0;

    // pop of the head bundle
    if (fb_pop && !fb_valid) fail("fb_pop without fb_valid");
    if (cycle >= trace_from && cycle <= trace_to)
      $display(
          "TRACE %0d fl %b rep %b free %0d pop %b%s pd %b unfit %b src %b %0d/%0d rdr %b kill %b %0d/%0d",
          cycle,
          be_flush,
          rep_valid,
          uopq_free,
          fb_pop && fb_valid,
          (fb_valid && queue.size() > 0) ? $sformatf(
              " [blk %0d cont %b unfit %b src %b %0d/%0d drop %b]",
              queue[0].block.uid,
              queue[0].cont,
              fb_unfit,
              fb_src_valid,
              fb_src_set,
              fb_src_way,
              queue[0].block.dropped
          ) : "",
          pd_valid,
          pd_unfit,
          pd_src_valid,
          pd_src_set,
          pd_src_way,
          dec_rdr_valid,
          kill_valid,
          kill_set,
          kill_way
      );
    if (fb_pop && fb_valid && queue.size() > 0) begin
      bundle_c bundle = queue.pop_front();
      bundle.pop_cycle = cycle;
      bundle.unfit_at_pop = fb_unfit;
      last_popped = bundle;
      if (bundle.block.dropped || dropping && !live_has(bundle.block)) bump("bundles_dropped");
    end

    // kills mark the bundles still in the fetch buffer
    if (kill_valid) begin
      kill_cycles.push_back(cycle);
      kill_keys.push_back(int'({kill_set, kill_way}));
      foreach (queue[i]) begin
        if (queue[i].src_valid && queue[i].src_set == kill_set && queue[i].src_way == kill_way &&
            !queue[i].unfit) begin
          queue[i].unfit = 1;
          queue[i].unfit_from = cycle + 1;
        end
      end
    end
    while (kill_cycles.size() > 0 && kill_cycles[0] < cycle - 64) begin
      void'(kill_cycles.pop_front());
      void'(kill_keys.pop_front());
    end

    if (be_flush) begin
      resync_sent = 0;
      bump("flushes");
      clear_fetch();
      quiet_until = cycle + 1;
      rep_at = cycle + 1;
      last_progress = cycle;
    end else if (rep_valid) begin
      bump("repairs");
      queue.delete();
      held_cont  = null;
      dropping   = 0;
      fault_stop = 0;
      if (rep_at == cycle && rep_decode) begin
        path_pc  = rep_target;
        path_idx = rep_idx;
      end
      rep_at = -1;
      rep_decode = 0;
    end
    if (uopq_free < 16 && queue.size() > 0) bump("cycles_queue_full");

    check_deadlines();
    prev_flush = be_flush;
    prev_free  = uopq_free;
  endfunction

  function automatic bit live_has(block_c b);
    foreach (live[i]) if (live[i] == b) return 1;
    return 0;
  endfunction

  // A group formed from the head of the fetch buffer carries the fb_unfit of that cycle. Once the
  // bundle is popped, a kill of its source before the group is formed must mark it. A kill in the
  // pop cycle, in the cycle the group is formed or while it is output may or may not be seen.
  function automatic void kill_window(bundle_c bundle, longint emit, output bit must,
                                      output bit may);
    bit held = bundle.pop_cycle >= 0 && bundle.pop_cycle < emit;
    must = held ? bundle.unfit_at_pop : (bundle.unfit_from >= 0 && bundle.unfit_from <= emit);
    may  = must;
    if (!bundle.src_valid) return;
    foreach (kill_cycles[i]) begin
      if (kill_keys[i] == int'({bundle.src_set, bundle.src_way})) begin
        if (held && kill_cycles[i] > bundle.pop_cycle && kill_cycles[i] < emit) begin
          if (!must) bump("kills_on_held_bytes");
          must = 1;
        end
        if (kill_cycles[i] == emit || (held && kill_cycles[i] == bundle.pop_cycle)) may = 1;
      end
    end
    // a kill while the group sits in the output register may mark it too
    if (kill_valid && kill_set == bundle.src_set && kill_way == bundle.src_way) may = 1;
    may = may || must;
  endfunction

  function automatic void check_group();
    int     lanes = 0;
    block_c b;
    int     rest;
    int     full;
    bit     waits_for_cont;
    bit     uses_cont = 0;
    for (int i = 0; i < `LFE_LANES; i++) if (pd_valid[i]) lanes++;
    check(pd_valid == 8'((16'd1 << lanes) - 16'd1), $sformatf(
          "pd_valid %b is not packed from lane 0", pd_valid));
    if (prev_flush) begin
      fail($sformatf("pd_valid %b in the cycle after be_flush", pd_valid));
      return;
    end
    check(prev_free >= 16, $sformatf(
          "group of %0d lanes emitted while uopq_free was %0d", lanes, prev_free));
    while (live.size() > 0 && live[0].emitted == live[0].lanes.size() &&
           (!live[0].has_redirect || live[0].redirect_seen))
    void'(live.pop_front());
    if (live.size() == 0 || live[0].emitted >= live[0].lanes.size()) begin
      lane_t lane = unpack_lane(pd_lane[0+:`LFE_PDI_W]);
      fail($sformatf(
           "unexpected group of %0d lanes, first %s%s",
           lanes,
           lane_text(
               lane
           ),
           (live.size() > 0) ? {"\n    after ", live[0].text()} : ""
           ));
      return;
    end
    b = live[0];
    rest = b.lanes.size() - b.emitted;
    full = (rest < `LFE_LANES) ? rest : `LFE_LANES;
    waits_for_cont = b.emitted + lanes < b.lanes.size() && b.mixed[b.emitted+lanes];
    if (lanes > rest || (lanes < full && !waits_for_cont)) begin
      fail($sformatf(
           "group of %0d lanes, expected %0d (lanes %0d to %0d of %0d)\n    %s",
           lanes,
           full,
           b.emitted,
           b.emitted + full - 1,
           b.lanes.size(),
           b.text()
           ));
      return;
    end
    for (int i = 0; i < lanes; i++) begin
      lane_t seen_lane = unpack_lane(pd_lane[i*`LFE_PDI_W+:`LFE_PDI_W]);
      lane_t expected = b.lanes[b.emitted+i];
      if (seen_lane != expected) begin
        fail($sformatf(
             "lane %0d\n    expected %s\n    seen     %s\n    %s",
             i,
             lane_text(
                 expected
             ),
             lane_text(
                 seen_lane
             ),
             b.text()
             ));
        return;
      end
      checks++;
      if (b.mixed[b.emitted+i]) uses_cont = 1;
      count_lane(b, expected);
    end
    check_source(b, uses_cont);
    b.emitted += lanes;
    last_progress = cycle;
    if (b.emitted == b.lanes.size()) begin
      if (b.lanes.size() > `LFE_LANES) bump("blocks_two_groups");
      note_ready(b);
      if (!b.has_redirect || b.redirect_seen) void'(live.pop_front());
    end
  endfunction

  function automatic string recent_kills(longint emit);
    string text = "";
    foreach (kill_cycles[i]) begin
      if (kill_cycles[i] >= emit - 8)
        text = {
          text, $sformatf(" %0d:%0d/%0d", kill_cycles[i], kill_keys[i] >> 2, kill_keys[i] & 3)
        };
    end
    return text;
  endfunction

  function automatic void check_source(block_c b, bit uses_cont);
    longint emit = cycle - 1;
    bit     must_w;
    bit     may_w;
    kill_window(b.window_bundle, emit, must_w, may_w);
    if (!uses_cont || b.cont_bundle == null) begin
      bundle_c w = b.window_bundle;
      check(pd_src_valid == w.src_valid, $sformatf(
            "pd_src_valid %b, expected %b from the bundle\n    %s",
            pd_src_valid,
            w.src_valid,
            b.text()
            ));
      if (w.src_valid && pd_src_valid)
        check(pd_src_set == w.src_set && pd_src_way == w.src_way, $sformatf(
              "pd_src set %0d way %0d, expected set %0d way %0d",
              pd_src_set,
              pd_src_way,
              w.src_set,
              w.src_way
              ));
      if (w.src_valid)
        check(pd_unfit == must_w || (may_w && pd_unfit), $sformatf(
              "pd_unfit %b, expected %b for source set %0d way %0d (unfit from cycle %0d, popped in cycle %0d, group formed in cycle %0d, kills%s)\n    %s",
              pd_unfit,
              must_w,
              w.src_set,
              w.src_way,
              w.unfit_from,
              w.pop_cycle,
              emit,
              recent_kills(
                  emit
              ),
              b.text()
              ));
    end else begin
      bundle_c c = b.cont_bundle;
      bit must_c;
      bit may_c;
      bit unsafe;
      kill_window(c, emit, must_c, may_c);
      unsafe = must_w || must_c || !b.window_bundle.src_valid || !c.src_valid ||
          b.window_bundle.src_set != c.src_set || b.window_bundle.src_way != c.src_way;
      if (unsafe) bump("groups_across_sources");
      check(!unsafe || pd_unfit || !pd_src_valid, $sformatf(
            "group with a straddling instruction whose bytes come from set %0d way %0d (valid %b, unfit %b) and set %0d way %0d (valid %b, unfit %b) is marked usable: pd_src_valid %b set %0d way %0d pd_unfit %b\n    %s",
            b.window_bundle.src_set,
            b.window_bundle.src_way,
            b.window_bundle.src_valid,
            must_w,
            c.src_set,
            c.src_way,
            c.src_valid,
            must_c,
            pd_src_valid,
            pd_src_set,
            pd_src_way,
            pd_unfit,
            b.text()
            ));
    end
  endfunction

  function automatic void count_lane(block_c b, lane_t lane);
    int offset = int'(lane.pc - b.window_base());
    if (lane.exc != `LFE_EXC_NONE) begin
      bump(lane.exc_upper ? "lanes_continuation_fault" : "lanes_first_window_fault");
      return;
    end
    if (offset == 30 && !lane.rvc) begin
      logic [63:0] upper = b.window_base() + 64'd32;
      bump("straddles");
      if (upper[5:0] == 0) bump("straddles_line");
      if (upper[11:0] == 0) bump("straddles_page");
    end
    if (lane.rvc) begin
      logic [15:0] raw = b.half_at(offset);
      logic [31:0] x;
      bump($sformatf("lanes_rvc_q%0d", raw[1:0]));
      if (!rvc_expand(raw, x)) bump("lanes_rvc_reserved");
    end else bump("lanes_32bit");
  endfunction

  function automatic void note_ready(block_c b);
    longint needed = b.window_bundle.pop_cycle;
    if (b.needs_cont && b.cont_bundle != null) begin
      if (b.cont_bundle.pop_cycle < 0) return;
      if (b.cont_bundle.pop_cycle > needed) needed = b.cont_bundle.pop_cycle;
    end
    if (needed < 0 || b.emitted < b.lanes.size()) return;
    b.ready_cycle = (needed > cycle) ? needed : cycle;
  endfunction

  function automatic void check_redirect();
    block_c    b = null;
    redirect_t seen_rdr;
    seen_rdr.idx = dec_rdr_idx;
    seen_rdr.slot = dec_rdr_slot;
    seen_rdr.at = dec_rdr_at;
    seen_rdr.pc = dec_rdr_pc;
    seen_rdr.target = dec_rdr_target;
    seen_rdr.end_hoff = dec_rdr_end_hoff;
    seen_rdr.taken = dec_rdr_taken;
    seen_rdr.kind = dec_rdr_kind;
    if (prev_flush) begin
      fail({"decode redirect in the cycle after be_flush: ", redirect_text(seen_rdr)});
      return;
    end
    foreach (live[i]) if (b == null && live[i].has_redirect && !live[i].redirect_seen) b = live[i];
    if (b == null) begin
      if (!be_flush)
        fail({
             "unexpected decode redirect: ",
             redirect_text(seen_rdr),
             (live.size() > 0) ? {"\n    oldest pending ", live[0].text()} : ""
             });
      return;
    end
    if (seen_rdr != b.redirect) begin
      fail($sformatf(
           "decode redirect\n    expected %s\n    seen     %s\n    %s",
           redirect_text(
               b.redirect
           ),
           redirect_text(
               seen_rdr
           ),
           b.text()
           ));
      return;
    end
    check(
        b.window_bundle.pop_cycle >= 0 && b.window_bundle.pop_cycle < cycle &&
              (!b.needs_cont || (b.cont_bundle.pop_cycle >= 0 && b.cont_bundle.pop_cycle < cycle)),
        {"decode redirect before the bytes it depends on were popped\n    ", b.text()});
    checks++;
    b.redirect_seen = 1;
    last_progress   = cycle;
    bump(b.redirect.at ? "redirects_at" : "redirects_branch");
    bump({"redirects_", b.scenario});
    if (is_jal_kind(
            b.redirect.kind
        ) && (b.kind != b.redirect.kind || b.end_hoff != b.redirect.end_hoff))
      bump("redirects_unpredicted_jal");
    if (!be_flush) begin
      rep_at = cycle + longint'(between(1, 3));
      rep_decode = 1;
      rep_target = b.redirect.target;
      rep_idx = (b.redirect.at && b.redirect.slot == 0) ? b.idx :
          (b.idx == 6'(`LFE_FTQ_DEPTH - 1)) ? 6'd0 : b.idx + 1'b1;
    end
    if (b.emitted == b.lanes.size()) live.delete(0);
  endfunction

  function automatic void check_deadlines();
    foreach (live[i]) begin
      block_c b = live[i];
      if (b.ready_cycle < 0 && b.emitted == b.lanes.size()) note_ready(b);
      if (b.has_redirect && !b.redirect_seen && b.ready_cycle >= 0 &&
          cycle > b.ready_cycle + RedirectLimit) begin
        fail($sformatf(
             "no decode redirect within %0d cycles of its block being consumed\n    expected %s\n    %s",
             RedirectLimit,
             redirect_text(
                 b.redirect
             ),
             b.text()
             ));
        b.redirect_seen = 1;
      end
    end
    if (live.size() == 0) last_progress = cycle;
    else if (cycle - last_progress > ProgressLimit) begin
      block_c b = live[0];
      fail($sformatf(
           "watchdog: no lane or redirect in %0d cycles; waiting for lane %0d of %0d%s\n    %s",
           ProgressLimit,
           b.emitted,
           b.lanes.size(),
           (b.emitted < b.lanes.size()) ? {": ", lane_text(
               b.lanes[b.emitted]
           )} : "",
           b.text()
           ));
      last_progress = cycle;
    end
  endfunction

  // Scenarios that every seed must reach, so that a quiet run cannot pass.
  function automatic void coverage_checks();
    string needed[$] = '{
        "lanes_rvc_q0",
        "lanes_rvc_q1",
        "lanes_rvc_q2",
        "lanes_rvc_reserved",
        "lanes_32bit",
        "lanes_first_window_fault",
        "lanes_continuation_fault",
        "straddles",
        "straddles_line",
        "straddles_page",
        "blocks_two_groups",
        "redirects_branch",
        "redirects_at",
        "redirects_wrong_kind",
        "redirects_non_transfer",
        "redirects_wrong_target",
        "redirects_sequential_end",
        "redirects_default",
        "redirects_unpredicted_jal",
        "blocks_continuation_unused",
        "bundles_dropped",
        "cycles_queue_full",
        "kills_on_held_bytes",
        "flushes",
        "repairs",
        "resets"
    };
    foreach (needed[i]) check(seen(needed[i]) > 0, {"scenario never reached: ", needed[i]});
  endfunction

  // SEQUENCE
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", traffic_cycles)) traffic_cycles = 40000;
    rng_state = 64'h5851_f42d_4c95_7f2d ^ (longint'(seed) * 64'h9e37_79b9_7f4a_7c15);
    void'(rand64());
    pick_knobs();
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    flush_at = -1;
    rep_at = -1;
    reset_due = 0;
    traffic_on = 1;
    $display(
        "predecode seed %0d: block %0d, rvc %0d, straddle %0d, fault %0d, cont fault %0d, flush %0d, kill %0d, starve %0d per mille",
        seed, block_pm, rvc_pm, straddle_pm, fault_pm, cont_fault_pm, flush_pm, kill_pm, starve_pm);

    while (cycle < longint'(traffic_cycles) && failures < MaxFailures) @(posedge clk);
    traffic_on = 0;
    while (reset_left != 0) @(posedge clk);
    for (int i = 0; i < DrainLimit && live.size() > 0; i++) @(posedge clk);
    repeat (10) @(posedge clk);
    done = 1;
    foreach (live[i]) begin
      if (live[i].emitted < live[i].lanes.size() || (live[i].has_redirect && !live[i].redirect_seen))
        fail({"at end of test, output still pending for ", live[i].text()});
    end
    coverage_checks();
    foreach (count[name]) $display("  %-28s %0d", name, count[name]);
    if (failures == 0) begin
      $display("predecode seed %0d: %0d passed, 0 failed", seed, checks);
      $finish;
    end else begin
      $display("TEST FAILED predecode seed %0d: %0d passed, %0d failed", seed, checks, failures);
      $fatal(1);
    end
  end

  // WATCHDOG
  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 40000;
    repeat (limit + DrainLimit + 1000) @(posedge clk);
    $display("TEST FAILED predecode seed %0d: watchdog expired at cycle %0d", seed, cycle);
    $fatal(1);
  end

  final
    if (!done)
      $display("TEST FAILED predecode seed %0d: simulation ended early at cycle %0d", seed, cycle);

endmodule
