`include "lfe_defs.vh"

module lfe_tcache_tb;
  import lfe_tcache_model_pkg::*;

  localparam int QueueDepth = 4;
  localparam int LogKeep = 600;
  localparam int NameWindow = 14;  // blocks back from the newest that a redirect may name
  localparam longint PhaseCycles = 5000;

  // DUT PORTS
  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  logic [               `LFE_CTX_W-1:0] ctx = '0;
  logic                                 tc_disable = 1'b0;
  logic                                 fence_clear = 1'b0;
  logic                                 lk_valid = 1'b0;
  logic                                 lk_prio = 1'b0;
  logic                                 adv = 1'b0;
  logic [                `LFE_VA_W-1:0] lk_pc = '0;
  wire                                  lk_ready;
  logic [          `LFE_TAGE_SLOTS-1:0] p1_pred = '0;
  wire                                  p1_hit;
  wire                                  p1_partial;
  wire  [            `LFE_TC_WAY_W-1:0] p1_way;
  wire  [            `LFE_TC_SET_W-1:0] p1_set;
  wire  [            `LFE_TC_LEN_W-1:0] p1_len;
  wire  [           `LFE_TC_PATH_W-1:0] p1_path;
  wire  [   `LFE_XRECS*`LFE_XREC_W-1:0] p1_xrec;
  wire  [    `LFE_XRECS*`LFE_VA_W-1:0] p1_xret;
  wire  [              `LFE_XFER_W-1:0] p1_exit_kind;
  wire                                  p1_exit_taken;
  wire  [                `LFE_VA_W-1:0] p1_exit_next;
  wire  [                `LFE_VA_W-1:0] p1_exit_fall;
  wire  [                          3:0] p1_exit_end;
  logic                                 lkb_valid = 1'b0;
  logic                                 advb = 1'b0;
  logic [                `LFE_VA_W-1:0] lkb_pc = '0;
  logic [          `LFE_TAGE_SLOTS-1:0] p1b_pred = '0;
  wire                                  p1b_hit;
  wire                                  p1b_partial;
  wire  [            `LFE_TC_WAY_W-1:0] p1b_way;
  wire  [            `LFE_TC_SET_W-1:0] p1b_set;
  wire  [            `LFE_TC_LEN_W-1:0] p1b_len;
  wire  [           `LFE_TC_PATH_W-1:0] p1b_path;
  wire  [   `LFE_XRECS*`LFE_XREC_W-1:0] p1b_xrec;
  wire  [    `LFE_XRECS*`LFE_VA_W-1:0] p1b_xret;
  wire  [              `LFE_XFER_W-1:0] p1b_exit_kind;
  wire                                  p1b_exit_taken;
  wire  [                `LFE_VA_W-1:0] p1b_exit_next;
  wire  [                `LFE_VA_W-1:0] p1b_exit_fall;
  wire  [                          3:0] p1b_exit_end;
  logic                                 rd_valid = 1'b0;
  logic [            `LFE_TC_SET_W-1:0] rd_set = '0;
  logic [            `LFE_TC_WAY_W-1:0] rd_way = '0;
  logic [           `LFE_TC_NAME_W-1:0] rd_name = '0;
  logic                                 rd_mark = 1'b0;
  wire                                  rd_ok;
  wire  [  `LFE_TC_UOPS*`LFE_TCU_W-1:0] rd_uops;
  logic                                 rdb_valid = 1'b0;
  logic [            `LFE_TC_SET_W-1:0] rdb_set = '0;
  logic [            `LFE_TC_WAY_W-1:0] rdb_way = '0;
  logic [           `LFE_TC_NAME_W-1:0] rdb_name = '0;
  logic                                 rdb_mark = 1'b0;
  wire                                  rdb_ok;
  wire  [  `LFE_TC_UOPS*`LFE_TCU_W-1:0] rdb_uops;
  wire                                  rd_conflict_event;
  wire                                  wr_valid;
  wire                                  wr_ready;
  wire  [               `LFE_TFL_W-1:0] wr_line;
  wire                                  wr_abort;
  logic                                 kill_valid = 1'b0;
  logic [            `LFE_IC_SET_W-1:0] kill_set = '0;
  logic [            `LFE_IC_WAY_W-1:0] kill_way = '0;
  wire  [            `LFE_TC_LINES-1:0] chg_vec;
  wire                                  fill_event;
  wire                                  kill_event;
  logic [               `LFE_LANES-1:0] fl_valid = '0;
  logic [    `LFE_LANES*`LFE_UOP_W-1:0] fl_uop = '0;
  logic                                 fl_src_valid = 1'b0;
  logic [            `LFE_IC_SET_W-1:0] fl_src_set = '0;
  logic [            `LFE_IC_WAY_W-1:0] fl_src_way = '0;
  logic                                 fl_unfit = 1'b0;
  logic                                 fl_gap = 1'b0;
  logic                                 tr_valid = 1'b0;
  logic [           `LFE_FTQ_IDX_W-1:0] tr_idx = '0;
  logic                                 rep_valid = 1'b0;
  logic                                 rep_none = 1'b0;
  logic [           `LFE_FTQ_IDX_W-1:0] rep_idx = '0;
  logic [              `LFE_SLOT_W-1:0] rep_slot = '0;
  logic                                 rep_at = 1'b0;
  logic                                 be_flush = 1'b0;
  wire                                  drop_event;
  // I-cache valid bits for the trace-cache checker, {set, way}
  logic [`LFE_IC_SETS*`LFE_IC_WAYS-1:0] ic_valid = '0;

  always #5 clk = ~clk;

  lfe_tcache u_tcache (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx          (ctx),
      .tc_disable   (tc_disable),
      .fence_clear  (fence_clear),
      .lk_valid     (lk_valid),
      .lk_prio      (lk_prio),
      .adv          (adv),
      .lk_pc        (lk_pc),
      .lk_ready     (lk_ready),
      .p1_pred      (p1_pred),
      .p1_hit       (p1_hit),
      .p1_partial   (p1_partial),
      .p1_way       (p1_way),
      .p1_set       (p1_set),
      .p1_len       (p1_len),
      .p1_path      (p1_path),
      .p1_xrec      (p1_xrec),
      .p1_xret      (p1_xret),
      .p1_exit_kind (p1_exit_kind),
      .p1_exit_taken(p1_exit_taken),
      .p1_exit_next (p1_exit_next),
      .p1_exit_fall (p1_exit_fall),
      .p1_exit_end  (p1_exit_end),
      .lkb_valid     (lkb_valid),
      .advb          (advb),
      .lkb_pc        (lkb_pc),
      .p1b_pred      (p1b_pred),
      .p1b_hit       (p1b_hit),
      .p1b_partial   (p1b_partial),
      .p1b_way       (p1b_way),
      .p1b_set       (p1b_set),
      .p1b_len       (p1b_len),
      .p1b_path      (p1b_path),
      .p1b_xrec      (p1b_xrec),
      .p1b_xret      (p1b_xret),
      .p1b_exit_kind (p1b_exit_kind),
      .p1b_exit_taken(p1b_exit_taken),
      .p1b_exit_next (p1b_exit_next),
      .p1b_exit_fall (p1b_exit_fall),
      .p1b_exit_end  (p1b_exit_end),
      .rd_valid     (rd_valid),
      .rd_set       (rd_set),
      .rd_way       (rd_way),
      .rd_name      (rd_name),
      .rd_mark      (rd_mark),
      .rd_ok        (rd_ok),
      .rd_uops      (rd_uops),
      .rdb_valid    (rdb_valid),
      .rdb_set      (rdb_set),
      .rdb_way      (rdb_way),
      .rdb_name     (rdb_name),
      .rdb_mark     (rdb_mark),
      .rdb_ok       (rdb_ok),
      .rdb_uops     (rdb_uops),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_line      (wr_line),
      .kill_valid   (kill_valid),
      .kill_set     (kill_set),
      .kill_way     (kill_way),
      .chg_vec      (chg_vec),
      .wr_abort     (wr_abort),
      .sel_hold     (),
      .fill_event   (fill_event),
      .kill_event   (kill_event),
      .rd_conflict_event(rd_conflict_event)
  );

  lfe_tfill #(
      .QUEUE_DEPTH(QueueDepth)
  ) u_tfill (
      .clk         (clk),
      .rst_n       (rst_n),
      .tc_disable  (tc_disable),
      .fence_clear (fence_clear),
      .ctx         (ctx),
      .fl_valid    (fl_valid),
      .fl_uop      (fl_uop),
      .fl_src_valid(fl_src_valid),
      .fl_src_set  (fl_src_set),
      .fl_src_way  (fl_src_way),
      .fl_unfit    (fl_unfit),
      .fl_gap      (fl_gap),
      .tr_valid    (tr_valid),
      .tr_idx      (tr_idx),
      .tr2_valid   (1'b0),
      .tr2_idx     ({`LFE_FTQ_IDX_W{1'b0}}),
      .rep_valid   (rep_valid),
      .rep_none    (rep_none),
      .rep_idx     (rep_idx),
      .rep_slot    (rep_slot),
      .rep_at      (rep_at),
      .be_flush    (be_flush),
      .kill_valid  (kill_valid),
      .kill_set    (kill_set),
      .kill_way    (kill_way),
      .wr_valid    (wr_valid),
      .wr_ready    (wr_ready),
      .wr_line     (wr_line),
      .wr_abort    (wr_abort),
      .drop_event  (drop_event)
  );

  // RANDOM NUMBERS, PROGRAM AND MODELS
  rng_c         rng;
  prog_c        prog;
  board_c       board;
  fill_model_c  fill;
  cache_model_c cache;
  int           seed;
  int           traffic_cycles;
  string        test_name;
  bit           directed;
  bit           done;
  bit           traffic_on;

  // KNOBS
  int           group_gap_pm;  // idle cycle between groups
  int           redirect_pm;  // back-end redirect per cycle
  int           decode_pm;  // decode repair at the end of a block
  int           trace_pm;  // trace block between window blocks
  int           mismatch_pm;  // trace block whose read fails its name check
  int           fault_pm;  // fetch fault at a block start
  int           forward_pm;  // group from forwarded fill data
  int           unfit_pm;  // group marked unfit
  int           kill_pm;  // kill per cycle
  int           kill_target_pm;  // a kill aims at a recorded location
  int           fence_pm;  // fence.i or sfence.vma per 10000 cycles
  int           disable_pm;  // TC_DISABLE change per 10000 cycles
  int           lookup_pm;  // lookup per cycle
  int           stall_pm;  // P0 stall per lookup
  int           squash_pm;  // P0 replaced without adv
  int           prio_storm_pm;  // start of a run of lk_prio lookups per 10000 cycles
  int           read_pm;  // data read per cycle
  int           read_random_pm;  // read of a random set, way and name
  int           mark_pm;  // read with the mark set
  int           reset_gap_min;
  int           reset_gap_max;
  int           ctx_change_pm;
  int           repeat_pm;  // lookup of the last start again

  // SECOND LOOKUP AND READ
  // These ports draw from their own random stream, so that tests with the ports idle see the
  // traffic they saw before the ports existed.
  rng_c         rngb;
  int           pair_pm;  // second lookup per cycle
  int           stallb_pm;  // P0B stall per second lookup
  int           squashb_pm;  // P0B replaced without advb
  int           self_pm;  // second lookup of the start looked up beside it
  int           readb_pm;  // second data read per cycle
  int           burst_pm;  // start of a self-pairing burst per 1000 cycles
  int           event_read_pm;  // read of an entry whose line met a kill or clear
  int           aim_install_pm;  // I-cache replacement of a pending entry's source per 1000
  bit           kill_from_invalidation;
  bit           fence_is_i;

  function automatic void pick_pair_knobs();
    bit on = test_name == "" || test_name == "pair_self" || test_name == "pair_inval";
    pair_pm = (on && !rngb.chance(300)) ? rngb.between(300, 950) : 0;
    stallb_pm = rngb.between(50, 300);
    squashb_pm = rngb.between(20, 150);
    self_pm = rngb.between(100, 600);
    readb_pm = on ? rngb.between(200, 800) : 0;
    burst_pm = 0;
    event_read_pm = 0;
    aim_install_pm = 0;
  endfunction

  function automatic void pick_knobs(bit busy);
    group_gap_pm = busy ? rng.between(0, 200) : rng.between(200, 600);
    redirect_pm = rng.between(2, busy ? 30 : 12);
    decode_pm = rng.between(10, 60);
    trace_pm = rng.between(10, 80);
    mismatch_pm = rng.between(100, 400);
    fault_pm = rng.between(2, 12);
    forward_pm = rng.between(10, 60);
    unfit_pm = rng.between(5, 40);
    kill_pm = busy ? rng.between(5, 40) : rng.between(0, 8);
    kill_target_pm = rng.between(300, 800);
    fence_pm = rng.between(2, 20);
    disable_pm = rng.between(1, 8);
    lookup_pm = rng.between(300, 950);
    stall_pm = rng.between(50, 300);
    squash_pm = rng.between(20, 150);
    prio_storm_pm = rng.between(5, 40);
    read_pm = rng.between(200, 800);
    read_random_pm = rng.between(20, 150);
    mark_pm = rng.between(10, 100);
    reset_gap_min = rng.between(3000, 6000);
    reset_gap_max = reset_gap_min + rng.between(1000, 6000);
    ctx_change_pm = rng.between(50, 300);
  endfunction

  // I-CACHE LOCATIONS
  // Code line VA[63:6] by I-cache set and way; the set is VA[13:6] as for PA equal to VA.
  va_t ic_tag[`LFE_IC_SETS][`LFE_IC_WAYS];
  bit ic_v[`LFE_IC_SETS][`LFE_IC_WAYS];
  int kill_queue[$];  // {set, way} to broadcast, one per cycle
  bit kill_unfit_queue[$];  // the kill came from an invalidation, not an install

  function automatic int ic_set_of(va_t pc);
    return int'(pc[13:6]);
  endfunction

  function automatic int ic_lookup(va_t pc);
    int set = ic_set_of(pc);
    for (int w = 0; w < `LFE_IC_WAYS; w++)
    if (ic_v[set][w] && ic_tag[set][w] == (pc >> 6)) return w;
    return -1;
  endfunction

  function automatic void ic_clear();
    foreach (ic_v[s, w]) ic_v[s][w] = 0;
  endfunction

  // An install that replaces a valid line broadcasts its kill before the new bytes are used.
  function automatic int ic_install(va_t pc);
    int set = ic_set_of(pc);
    int way = -1;
    for (int w = 0; w < `LFE_IC_WAYS && way < 0; w++) if (!ic_v[set][w]) way = w;
    if (way < 0) begin
      way = rng.below(`LFE_IC_WAYS);
      kill_queue.push_back(set * `LFE_IC_WAYS + way);
    end
    ic_v[set][way]   = 1;
    ic_tag[set][way] = pc >> 6;
    board.bump("ic_installs");
    return way;
  endfunction

  // STREAM STATE
  typedef struct {
    uop_t   u;
    longint arrive;
    bit     trace;
  } logged_t;

  va_t           walk_pc;
  va_t           call_stack                                               [$];
  int            next_idx;
  longint        seq_next;
  logged_t       log_uops                                                 [$];
  group_c        out_groups                                               [$];
  longint        out_ready;  // first cycle in which the head group may go
  bit            stream_stopped;  // a fault waits for its redirect
  longint        resume_at;
  longint        install_hold;
  int            blocks_sent;

  // pending redirects
  longint        be_cycle;
  logged_t       be_named;
  bit            be_none;
  logic    [1:0] be_kind;
  va_t           be_target;
  longint        dec_cycle;
  logged_t       dec_named;
  longint        trc_cycle;
  int            trc_idx;
  va_t           trc_start;
  longint        fault_redirect_at;
  logged_t       fault_named;
  longint        disable_fall_at;
  longint        reset_due;
  int            reset_left;
  bit            after_reset;
  int            resets;

  function automatic void stream_restart(va_t pc, int idx);
    out_groups.delete();
    walk_pc = pc;
    next_idx = idx;
    stream_stopped = 0;
  endfunction

  function automatic uop_t make_uop(insn_t s, int idx, int slot, bit taken, va_t next_pc);
    uop_t u;
    u.pc = s.pc;
    u.idx = idx;
    u.slot = slot;
    u.instr = s.instr;
    u.rvc = s.len == 2;
    u.ptaken = taken;
    u.ptarget = next_pc;
    u.exc = s.illegal ? `LFE_EXC_ILLEGAL : `LFE_EXC_NONE;
    u.exc_upper = 0;
    u.fu = s.fu;
    u.imm = s.illegal ? 32'd0 : s.imm;
    u.xfer = s.illegal ? `LFE_XFER_NONE : s.xfer;
    u.seq = seq_next++;
    return u;
  endfunction

  // Walks one window block from walk_pc along the predicted path.
  function automatic void walk_block(int idx, ref uop_t uops[$]);
    va_t window = walk_pc & ~64'd31;
    int  conds = 0;
    uops.delete();
    for (int slot = 0; slot < `LFE_MAX_BLOCK_INSNS; slot++) begin
      insn_t s;
      bit taken = 0;
      va_t next_pc;
      bit stop = 0;
      if (!prog.code.exists(walk_pc)) begin
        board.fail($sformatf("testbench: walked off the program at 0x%016h", walk_pc));
        walk_pc = prog.funcs[0];
        return;
      end
      s = prog.code[walk_pc];
      next_pc = walk_pc + va_t'(s.len);
      if (!s.illegal) begin
        case (s.xfer)
          `LFE_XFER_COND: taken = rng.chance(s.bias);
          `LFE_XFER_JAL: taken = 1;
          `LFE_XFER_CALL, `LFE_XFER_ICALL, `LFE_XFER_CORET: taken = 1;
          `LFE_XFER_JALR, `LFE_XFER_RET: taken = 1;
          default: taken = 0;
        endcase
        if (taken) begin
          case (s.xfer)
            `LFE_XFER_COND, `LFE_XFER_JAL: next_pc = s.target;
            `LFE_XFER_CALL: begin
              call_stack.push_back(walk_pc + va_t'(s.len));
              next_pc = s.target;
            end
            `LFE_XFER_JALR: next_pc = prog.any_start_in(prog.region_of(walk_pc));
            `LFE_XFER_ICALL: begin
              call_stack.push_back(walk_pc + va_t'(s.len));
              next_pc = prog.funcs[rng.below(prog.funcs.size())];
            end
            default: begin
              // RET and CORET
              if (call_stack.size() > 0) next_pc = call_stack.pop_back();
              else next_pc = prog.funcs[rng.below(prog.funcs.size())];
              if (s.xfer == `LFE_XFER_CORET) call_stack.push_back(walk_pc + va_t'(s.len));
            end
          endcase
          if (call_stack.size() > 24) void'(call_stack.pop_front());
          stop = 1;
        end
      end
      uops.push_back(make_uop(s, idx, slot, taken, next_pc));
      if (!taken && s.xfer == `LFE_XFER_COND && !s.illegal) begin
        conds++;
        if (conds >= 3 && rng.chance(500)) stop = 1;
      end
      if (walk_pc + va_t'(s.len) >= window + 32) stop = 1;
      walk_pc = next_pc;
      if (stop) break;
    end
  endfunction

  function automatic group_c new_group(longint ready);
    group_c g = new();
    g.src_valid = 1;
    g.unfit = 0;
    g.gap = 0;
    g.kill_seen = 0;
    g.cycle = ready;
    return g;
  endfunction

  function automatic void log_uop(uop_t u, longint arrive, bit trace);
    logged_t e;
    e.u = u;
    e.arrive = arrive;
    e.trace = trace;
    log_uops.push_back(e);
    if (log_uops.size() > LogKeep) void'(log_uops.pop_front());
  endfunction

  // Generates the next FTQ block: a window block as groups, a trace block, or a fault.
  function automatic void gen_block(longint now, bit after_trace);
    uop_t uops[$];
    int idx = next_idx;
    next_idx = (next_idx + 1) % `LFE_FTQ_DEPTH;
    blocks_sent++;

    if (!after_trace && rng.chance(trace_pm)) begin
      // trace block: its micro-ops bypass the fill unit
      va_t start = walk_pc;
      walk_block(idx, uops);
      foreach (uops[i]) log_uop(uops[i], now, 1);
      board.bump("trace_blocks");
      if (rng.chance(mismatch_pm) && trc_cycle == Never) begin
        trc_cycle = now + longint'(rng.between(2, 4));
        trc_idx = idx;
        trc_start = start;
        stream_stopped = 1;
      end else begin
        // delivered now, so no group enters the queue in this cycle
        tr_valid = 1'b1;
        tr_idx = `LFE_FTQ_IDX_W'(idx);
        gen_block(now, 1);
        if (out_groups.size() > 0) out_groups[0].gap = 1;
      end
      return;
    end

    if (rng.chance(fault_pm)) begin
      group_c g = new_group(now);
      insn_t  s = prog.code[walk_pc];
      uop_t   u = make_uop(s, idx, 0, 0, walk_pc);
      u.instr = '0;
      u.rvc = 0;
      u.fu = `LFE_FU_NONE;
      u.imm = '0;
      u.xfer = `LFE_XFER_NONE;
      u.exc = rng.chance(500) ? `LFE_EXC_PAGE : `LFE_EXC_ACCESS;
      g.uops.push_back(u);
      g.src_valid = 0;
      out_groups.push_back(g);
      stream_stopped = 1;
      board.bump("faults");
      return;
    end

    walk_block(idx, uops);
    for (int first = 0; first < uops.size(); first += `LFE_LANES) begin
      group_c g = new_group(now);
      va_t line_pc = uops[first].pc;
      int way;
      for (int k = first; k < uops.size() && k < first + `LFE_LANES; k++) g.uops.push_back(uops[k]);
      // the last lane may straddle into the next I-cache line
      way = ic_lookup(line_pc);
      if (way < 0) begin
        way = ic_install(line_pc);
        install_hold = now + 3;
        g.src_valid = !rng.chance(300);
      end
      g.src_set = ic_set_of(line_pc);
      g.src_way = way;
      begin
        uop_t last = g.uops[$];
        va_t  last_end = last.pc + (last.rvc ? 64'd1 : 64'd3);
        if ((last_end >> 6) != (line_pc >> 6)) begin
          int way2 = ic_lookup(last_end);
          if (way2 < 0) void'(ic_install(last_end));
          g.unfit = 1;
          board.bump("straddle_two_lines");
        end
      end
      if (rng.chance(forward_pm)) g.src_valid = 0;
      if (rng.chance(unfit_pm)) g.unfit = 1;
      out_groups.push_back(g);
    end
  endfunction

  // Picks a delivered micro-op for a back-end redirect, often inside the open fill line.
  function automatic int pick_named(longint now);
    int cand[$];
    int newest_idx_count = 0;
    int blocks = 0;
    int last_idx = -1;
    for (int i = log_uops.size() - 1; i >= 0 && blocks <= NameWindow; i--) begin
      if (log_uops[i].u.idx != last_idx) begin
        blocks++;
        last_idx = log_uops[i].u.idx;
      end
      if (log_uops[i].arrive <= now - 2) cand.push_back(i);
    end
    if (cand.size() == 0) return -1;
    if (fill.open && rng.chance(600)) begin
      // every position of the open line, and the micro-op just before it
      longint first = fill.open_uops[0].seq;
      longint last = fill.open_uops[$].seq;
      int near[$];
      foreach (cand[j])
      if (log_uops[cand[j]].u.seq >= first - 1 && log_uops[cand[j]].u.seq <= last + 1)
        near.push_back(cand[j]);
      if (near.size() > 0) return near[rng.below(near.size())];
    end
    if (fill.open && rng.chance(300)) begin
      // a trace block delivered after the open line
      int after[$];
      foreach (cand[j])
      if (log_uops[cand[j]].trace && log_uops[cand[j]].u.seq > fill.open_uops[$].seq)
        after.push_back(cand[j]);
      if (after.size() > 0) return after[rng.below(after.size())];
    end
    return cand[rng.below(cand.size()<24?cand.size() : 24)];
  endfunction

  // A restart PC that does not continue the open line, for repairs whose outcome the
  // specification leaves free.
  function automatic va_t restart_pc(va_t wanted, bit avoid);
    va_t pc = wanted;
    if (!prog.code.exists(pc)) pc = prog.starts[rng.below(prog.starts.size())];
    if (avoid && fill.open) begin
      while (pc == fill.open_uops[$].ptarget) pc = prog.starts[rng.below(prog.starts.size())];
    end
    return pc;
  endfunction

  function automatic void truncate_log(longint seq, bit keep_named);
    while (log_uops.size() > 0 &&
           (log_uops[$].u.seq > seq || (!keep_named && log_uops[$].u.seq == seq)))
    void'(log_uops.pop_back());
  endfunction

  function automatic void new_ctx();
    ctx = {
      4'(rng.chance(500) ? `LFE_SATP_SV39 : `LFE_SATP_SV48), 2'(rng.below(2)), 16'(rng.below(4))
    };
  endfunction

  // STREAM DRIVER
  bit     drv_rep_back;
  longint drv_rep_seq;
  bit     drv_rep_trace;
  longint trc_seq;
  group_c drv_group;  // group driven in this cycle, for the monitor

  function automatic void start_back_redirect(longint now, int pick, bit fault);
    logged_t e = log_uops[pick];
    be_cycle = now;
    be_named = e;
    be_none  = !fault && rng.chance(40);
    if (fault) be_kind = `LFE_RDR_AT;
    else if (e.u.xfer != `LFE_XFER_NONE) be_kind = rng.chance(700) ? `LFE_RDR_BRANCH : `LFE_RDR_AT;
    else be_kind = rng.chance(400) ? `LFE_RDR_AFTER : `LFE_RDR_AT;
    board.bump("redirects_back");
  endfunction

  function automatic void apply_back_repair(longint now);
    uop_t u = be_named.u;
    va_t  target;
    int   idx;
    bit   free_outcome;
    rep_valid = 1'b1;
    rep_none = be_none;
    rep_idx = `LFE_FTQ_IDX_W'(u.idx);
    rep_slot = `LFE_SLOT_W'(u.slot);
    rep_at = be_kind == `LFE_RDR_AT;
    drv_rep_back = 1;
    drv_rep_seq = be_none ? Never : u.seq;
    drv_rep_trace = !be_none && be_named.trace;
    case (be_kind)
      `LFE_RDR_BRANCH:
      target = (u.xfer == `LFE_XFER_COND) ?
          (u.ptaken ? uop_fall(u) : u.pc + {{32{u.imm[31]}}, u.imm}) :
          prog.starts[rng.below(prog.starts.size())];
      `LFE_RDR_AFTER: target = uop_fall(u);
      default: target = rng.chance(700) ? u.pc : prog.starts[rng.below(prog.starts.size())];
    endcase
    if (u.exc == `LFE_EXC_PAGE || u.exc == `LFE_EXC_ACCESS)
      target = prog.funcs[rng.below(prog.funcs.size())];
    free_outcome = fill.open && (be_none || u.seq > fill.open_uops[$].seq);
    target =
        restart_pc(be_none ? prog.starts[rng.below(prog.starts.size())] : target, free_outcome);
    idx = (be_kind == `LFE_RDR_AT && u.slot == 0) ? u.idx : (u.idx + 1) % `LFE_FTQ_DEPTH;
    if (be_none) begin
      idx = rng.below(`LFE_FTQ_DEPTH);
      log_uops.delete();
    end else truncate_log(u.seq, be_kind != `LFE_RDR_AT);
    stream_restart(target, idx);
    resume_at = now + longint'(rng.between(3, 6));
    be_cycle = Never;
    fault_redirect_at = Never;
    if (rng.chance(ctx_change_pm)) new_ctx();
    if (be_kind == `LFE_RDR_BRANCH) board.bump("repair_branch");
    else if (be_kind == `LFE_RDR_AFTER) board.bump("repair_after");
    else board.bump("repair_at");
  endfunction

  function automatic void drive_group(group_c g, longint now);
    fl_valid = '0;
    fl_uop   = '0;
    foreach (g.uops[k]) begin
      fl_valid[k] = 1'b1;
      fl_uop[k*`LFE_UOP_W+:`LFE_UOP_W] = pack_uop(g.uops[k]);
      log_uop(g.uops[k], now, 0);
    end
    fl_src_valid = g.src_valid;
    fl_src_set = `LFE_IC_SET_W'(g.src_set);
    fl_src_way = `LFE_IC_WAY_W'(g.src_way);
    fl_unfit = g.unfit;
    fl_gap = g.gap;
    g.cycle = now;
    drv_group = g;
  endfunction

  function automatic void apply_decode_repair(longint now);
    rep_valid = 1'b1;
    rep_none = 1'b0;
    rep_idx = `LFE_FTQ_IDX_W'(dec_named.u.idx);
    rep_slot = `LFE_SLOT_W'(dec_named.u.slot);
    rep_at = 1'b0;
    drv_rep_back = 0;
    drv_rep_seq = dec_named.u.seq;
    dec_cycle = Never;
    resume_at = now + longint'(rng.between(3, 5));
    board.bump("repair_decode");
  endfunction

  function automatic void drive_stream(longint now, bit first);
    bit quiet;
    if (first) begin
      log_uops.delete();
      stream_restart(prog.starts[rng.below(prog.starts.size())], rng.below(`LFE_FTQ_DEPTH));
      be_cycle = Never;
      dec_cycle = Never;
      trc_cycle = Never;
      fault_redirect_at = Never;
      resume_at = now;
      install_hold = now;
    end

    // back-end redirect: be_flush now, repair in the next cycle
    if (be_cycle == Never && dec_cycle == Never && trc_cycle == Never && !first &&
        (fault_redirect_at == now || (traffic_on && rng.below(
            1000
        ) < redirect_pm))) begin
      int pick = -1;
      if (fault_redirect_at == now) begin
        foreach (log_uops[i]) if (log_uops[i].u.seq == fault_named.u.seq) pick = i;
      end else pick = pick_named(now);
      if (pick >= 0) start_back_redirect(now, pick, fault_redirect_at == now);
      else if (fault_redirect_at == now) fault_redirect_at = now + 1;
    end
    if (be_cycle == now) be_flush = 1'b1;
    else if (be_cycle != Never && be_cycle == now - 1) apply_back_repair(now);

    // decode repair, named micro-op already delivered with its corrected exit
    if (dec_cycle == now) apply_decode_repair(now);

    // trace name-mismatch repair, restarts at the trace block's start in the same entry
    if (trc_cycle == now) begin
      rep_valid = 1'b1;
      rep_none = 1'b0;
      rep_idx = `LFE_FTQ_IDX_W'(trc_idx);
      rep_slot = '0;
      rep_at = 1'b1;
      drv_rep_back = 0;
      drv_rep_seq = trc_seq;
      truncate_log(trc_seq, 0);
      stream_restart(trc_start, trc_idx);
      resume_at = now + longint'(rng.between(3, 5));
      trc_cycle = Never;
      board.bump("repair_trace");
    end

    // groups
    quiet = rep_valid || dec_cycle != Never || trc_cycle != Never || !traffic_on ||
        (disable_fall_at != Never && now >= disable_fall_at - 2 && now <= disable_fall_at + 2);
    if (out_groups.size() == 0 && !stream_stopped && !quiet && now >= resume_at &&
        be_cycle == Never) begin
      longint seq_before = seq_next;
      gen_block(now, 0);
      if (trc_cycle != Never) trc_seq = seq_before;
    end
    if (!quiet && !tr_valid && out_groups.size() > 0 && now >= resume_at && now >= install_hold &&
        kill_queue.size() == 0 && (first || !rng.chance(
            group_gap_pm
        ))) begin
      group_c g = out_groups.pop_front();
      bit block_end = out_groups.size() == 0 || out_groups[0].uops[0].slot == 0;
      drive_group(g, now);
      if (g.uops[$].exc == `LFE_EXC_PAGE || g.uops[$].exc == `LFE_EXC_ACCESS) begin
        fault_redirect_at = now + longint'(rng.between(2, 8));
        fault_named = log_uops[$];
      end else if (block_end && out_groups.size() == 0 && be_cycle == Never && rng.chance(
              decode_pm
          )) begin
        dec_cycle = now + longint'(rng.below(2));
        dec_named = log_uops[$];
        if (dec_cycle == now) apply_decode_repair(now);
      end
    end
  endfunction

  // KILLS, FENCES AND THE CHICKEN BIT
  longint disable_quiet_until;

  function automatic void kill_target(output int set, output int way);
    int pick = rng.below(4);
    set = rng.below(`LFE_IC_SETS);
    way = rng.below(`LFE_IC_WAYS);
    if (pick == 0 && fill.open && fill.open_set.size() > 0) begin
      int i = rng.below(fill.open_set.size());
      set = fill.open_set[i];
      way = fill.open_way[i];
    end else if (pick == 1 && fill.queue.size() > 0) begin
      line_t l = fill.queue[rng.below(fill.queue.size())].line;
      int i = rng.below(l.nsrc);
      set = l.src_set[i];
      way = l.src_way[i];
    end else if (pick == 2 && out_groups.size() > 0) begin
      set = out_groups[0].src_set;
      way = out_groups[0].src_way;
    end else begin
      int line = cache.any_valid_line(rng);
      if (line >= 0 && cache.lines[line].nsrc > 0) begin
        int i = rng.below(cache.lines[line].nsrc);
        set = cache.lines[line].src_set[i];
        way = cache.lines[line].src_way[i];
      end
    end
  endfunction

  function automatic void drive_kills(longint now, bit first);
    int set = -1;
    int way = -1;
    bit invalidation = 0;
    kill_from_invalidation = 0;
    if (aim_install_pm > 0 && traffic_on && rngb.chance(aim_install_pm)) aim_install();
    if (kill_queue.size() > 0) begin
      int k = kill_queue.pop_front();
      set = k / `LFE_IC_WAYS;
      way = k % `LFE_IC_WAYS;
      board.bump("kills_install");
    end else if (first || (traffic_on && rng.below(1000) < kill_pm)) begin
      if (rng.below(1000) < kill_target_pm) begin
        kill_target(set, way);
        if (event_read_pm > 0 && rngb.chance(500)) entry_source(set, way);
      end else begin
        set = rng.below(`LFE_IC_SETS);
        way = rng.below(`LFE_IC_WAYS);
      end
      invalidation   = 1;
      ic_v[set][way] = 0;
      board.bump("kills_invalidation");
    end
    if (set < 0) return;
    kill_from_invalidation = invalidation;
    kill_valid = 1'b1;
    kill_set   = `LFE_IC_SET_W'(set);
    kill_way   = `LFE_IC_WAY_W'(way);
    // bytes read from the location before the kill are marked unfit on their way to F3
    if (invalidation) begin
      foreach (out_groups[i])
      if (out_groups[i].src_set == set && out_groups[i].src_way == way) out_groups[i].unfit = 1;
    end
    // The group entering the queue in the kill cycle is marked unfit by predecode, and the
    // fill unit must also catch it alone.
    if (drv_group != null && drv_group.src_set == set && drv_group.src_way == way && rng.chance(
            500
        )) begin
      drv_group.unfit = 1;
      fl_unfit = 1'b1;
    end
  endfunction

  function automatic void mark_in_flight_unfit();
    foreach (out_groups[i]) out_groups[i].unfit = 1;
    if (drv_group != null) begin
      drv_group.unfit = 1;
      fl_unfit = 1'b1;
    end
  endfunction

  function automatic void drive_fences(longint now, bit first);
    fence_is_i = 0;
    if (first ? resets % 2 == 1 : (traffic_on && rng.below(10000) < fence_pm)) begin
      fence_clear = 1'b1;
      if (rng.chance(500)) begin
        ic_clear();
        fence_is_i = 1;
        board.bump("fence_i");
      end else board.bump("sfence_vma");
      mark_in_flight_unfit();
    end
    if (disable_fall_at == now) begin
      tc_disable = 1'b0;
      disable_fall_at = Never;
      board.bump("tc_disable_fall");
    end else if (!tc_disable && disable_fall_at == Never && traffic_on && rng.below(
            10000
        ) < disable_pm) begin
      tc_disable = 1'b1;
      disable_fall_at = now + longint'(rng.between(20, 600));
      disable_quiet_until = disable_fall_at + 2;
      mark_in_flight_unfit();
      board.bump("tc_disable_rise");
    end
  endfunction

  // LOOKUPS, AS NEXT-PC SELECT DRIVES THEM
  bit tb_p0_valid;
  bit tb_p1_valid;
  int prio_left;
  bit drove_lookup;
  bit drove_adv;

  va_t last_lookup_pc = '0;

  function automatic va_t pick_lookup_pc();
    int pick;
    if (repeat_pm > 0 && last_lookup_pc != '0 && rng.chance(repeat_pm)) return last_lookup_pc;
    pick = rng.below(100);
    if (pick < 55) begin
      int line = cache.any_valid_line(rng);
      if (line >= 0) return cache.lines[line].start;
    end
    if (pick < 70 && fill.queue.size() > 0)
      return fill.queue[rng.below(fill.queue.size())].line.start;
    if (pick < 92) return prog.starts[rng.below(prog.starts.size())];
    return {rng.next()} & ~64'd1;
  endfunction

  // FETCH READS, AS THE FETCH SEQUENCER DRIVES THEM
  typedef struct {
    int     set;
    int     way;
    name_t  name;
    bit     mark;
    longint made;
    bit     second;  // written from P1B
    int     events;  // kills and clears of its line since it was made
  } entry_t;
  entry_t entries[$];

  localparam int EventKill = 1;  // I-cache fill replacing a source
  localparam int EventInval = 2;  // L2 invalidation of a source
  localparam int EventFence = 4;  // fence.i

  // events of the entry each read names, looked at when its result arrives
  int rd_entry_events;
  bit rd_entry_second;
  int rdb_entry_events;
  bit rdb_entry_second;
  int rd_entry_events_last = 0;
  bit rd_entry_second_last;
  int rdb_entry_events_last = 0;
  bit rdb_entry_second_last;

  function automatic int pick_entry(rng_c r, bit want_event);
    if (entries.size() == 0) return -1;
    if (want_event) begin
      int hit[$];
      foreach (entries[i]) if (entries[i].events != 0) hit.push_back(i);
      if (hit.size() > 0) return hit[r.below(hit.size())];
    end
    return r.below(entries.size());
  endfunction

  // SELF-PAIRING BURSTS
  // Both lookups name one start every cycle, as a loop line that pairs with itself does, and
  // both reads fetch its line whenever an entry names it.
  longint burst_until = Never;
  va_t    burst_pc;
  int     burst_line;
  logic [2:0] burst_pred;
  int     self_run;

  function automatic void start_burst(longint now);
    for (int tries = 0; tries < 8; tries++) begin
      int line = cache.any_valid_line(rngb);
      if (line >= 0 && cache.lines[line].ctx == ctx) begin
        burst_line = line;
        burst_pc = cache.lines[line].start;
        burst_pred = {1'(rngb.below(2)), cache.lines[line].path[1:0]};
        burst_until = now + longint'(rngb.between(100, 300));
        board.bump("self_pair_bursts");
        return;
      end
    end
  endfunction

  function automatic int burst_entry();
    for (int i = entries.size() - 1; i >= 0; i--)
    if (entries[i].set * Ways + entries[i].way == burst_line) return i;
    return -1;
  endfunction

  function automatic void pick_read();
    int event_pick = -1;
    rd_entry_events = 0;
    if (burst_until == Never && event_read_pm > 0 && rngb.chance(event_read_pm)) begin
      event_pick = pick_entry(rngb, 1);
      if (event_pick >= 0 && entries[event_pick].events == 0) event_pick = -1;
    end
    if (burst_until != Never && burst_entry() >= 0) begin
      int i = burst_entry();
      rd_set  = `LFE_TC_SET_W'(entries[i].set);
      rd_way  = `LFE_TC_WAY_W'(entries[i].way);
      rd_name = entries[i].name;
      rd_mark = entries[i].mark;
    end else if (event_pick >= 0) begin
      // the FTQ's mark is left off, so that the unit's own checks refuse the read
      int i = event_pick;
      rd_set  = `LFE_TC_SET_W'(entries[i].set);
      rd_way  = `LFE_TC_WAY_W'(entries[i].way);
      rd_name = entries[i].name;
      rd_mark = 1'b0;
      rd_entry_events = entries[i].events;
      rd_entry_second = entries[i].second;
      entries.delete(i);
    end else if (entries.size() > 0 && !rng.chance(read_random_pm)) begin
      int i = rng.below(entries.size());
      rd_set  = `LFE_TC_SET_W'(entries[i].set);
      rd_way  = `LFE_TC_WAY_W'(entries[i].way);
      rd_name = entries[i].name;
      rd_mark = entries[i].mark;
      if (rng.chance(300)) entries.delete(i);
    end else begin
      int line = rng.chance(700) ? cache.any_valid_line(rng) : rng.below(Lines);
      if (line < 0) line = rng.below(Lines);
      rd_set = `LFE_TC_SET_W'(line / Ways);
      rd_way = `LFE_TC_WAY_W'(line % Ways);
      rd_name = cache.has_data[line] && rng.chance(800) ? cache.data[line].name :
          name_t'({rng.next(), rng.next()});
      rd_mark = rng.chance(mark_pm);
    end
    rd_valid = 1'b1;
  endfunction

  function automatic void pick_readb();
    int i;
    rdb_entry_events = 0;
    if (burst_until != Never && burst_entry() >= 0) i = burst_entry();
    else i = pick_entry(rngb, event_read_pm > 0 && rngb.chance(event_read_pm));
    if (i >= 0 && !rngb.chance(100)) begin
      rdb_set  = `LFE_TC_SET_W'(entries[i].set);
      rdb_way  = `LFE_TC_WAY_W'(entries[i].way);
      rdb_name = entries[i].name;
      rdb_mark = entries[i].mark;
      if (entries[i].events != 0 && event_read_pm > 0) begin
        rdb_mark = 1'b0;
        rdb_entry_events = entries[i].events;
        rdb_entry_second = entries[i].second;
        entries.delete(i);
      end else if (burst_until == Never && rngb.chance(300)) entries.delete(i);
    end else begin
      int line = rngb.chance(700) ? cache.any_valid_line(rngb) : rngb.below(Lines);
      if (line < 0) line = rngb.below(Lines);
      rdb_set = `LFE_TC_SET_W'(line / Ways);
      rdb_way = `LFE_TC_WAY_W'(line % Ways);
      rdb_name = cache.has_data[line] && rngb.chance(800) ? cache.data[line].name :
          name_t'({rngb.next(), rngb.next()});
      rdb_mark = rngb.chance(100);
    end
    rdb_valid = 1'b1;
  endfunction

  // A start beside the last one has its tag but another set, so the last lookup's ways must
  // never match it.
  va_t last_lookupb_pc = '0;

  function automatic va_t pick_lookupb_pc();
    int pick = rngb.below(100);
    if (pick < 25 && last_lookupb_pc != '0)
      return {last_lookupb_pc[63:7], 6'(rngb.next()), 1'b0};
    if (pick < 60) begin
      int line = cache.any_valid_line(rngb);
      if (line >= 0) return cache.lines[line].start;
    end
    if (pick < 75 && fill.queue.size() > 0)
      return fill.queue[rngb.below(fill.queue.size())].line.start;
    if (pick < 95) return prog.starts[rngb.below(prog.starts.size())];
    return {rngb.next()} & ~64'd1;
  endfunction

  // A source location of a pending trace entry's line, if it names a valid one.
  function automatic void entry_source(inout int set, inout int way);
    int pick;
    int line;
    int k;
    if (entries.size() == 0) return;
    pick = rngb.below(entries.size());
    line = entries[pick].set * Ways + entries[pick].way;
    if (!cache.valid[line] || cache.lines[line].nsrc == 0) return;
    k = rngb.below(cache.lines[line].nsrc);
    set = cache.lines[line].src_set[k];
    way = cache.lines[line].src_way[k];
  endfunction

  // An I-cache fill that replaces a source location of a pending trace entry's line.
  function automatic void aim_install();
    int i;
    int line;
    int set;
    int way;
    if (entries.size() == 0) return;
    i = rngb.below(entries.size());
    line = entries[i].set * Ways + entries[i].way;
    if (!cache.valid[line] || cache.lines[line].nsrc == 0) return;
    set = cache.lines[line].src_set[0];
    way = cache.lines[line].src_way[0];
    ic_tag[set][way] = {8'hee, 56'(rngb.next())} & ~64'd63;
    kill_queue.push_back(set * `LFE_IC_WAYS + way);
    board.bump("ic_installs_aimed");
  endfunction

  // DRIVER
  bit drive_first;
  bit or_chg_mark;
  bit orb_chg_mark;
  bit tb_p0b_valid;
  bit tb_p1b_valid;
  bit drove_lookupb;
  bit drove_advb;

  always @(negedge clk) begin
    longint now;
    bit want_lookup;
    bit want_adv;
    bit want_lookupb;
    bit want_advb;
    now = board.cycle + 1;
    drv_group = null;
    fl_valid = '0;
    fl_gap = 1'b0;
    fl_unfit = 1'b0;
    tr_valid = 1'b0;
    rep_valid = 1'b0;
    rep_none = 1'b0;
    rep_at = 1'b0;
    be_flush = 1'b0;
    kill_valid = 1'b0;
    fence_clear = 1'b0;
    rd_valid = 1'b0;
    rd_mark = 1'b0;
    rdb_valid = 1'b0;
    rdb_mark = 1'b0;
    drv_rep_back = 0;
    drv_rep_seq = Never;
    drv_rep_trace = 0;

    // the pipeline registers of next-PC select follow the last edge
    if (drove_adv) begin
      tb_p1_valid = tb_p0_valid;
      tb_p0_valid = 0;
    end
    if (drove_lookup) tb_p0_valid = 1;
    drove_adv = 0;
    drove_lookup = 0;
    adv = 1'b0;
    lk_valid = 1'b0;
    lk_prio = 1'b0;
    if (drove_advb) begin
      tb_p1b_valid = tb_p0b_valid;
      tb_p0b_valid = 0;
    end
    if (drove_lookupb) tb_p0b_valid = 1;
    drove_advb = 0;
    drove_lookupb = 0;
    advb = 1'b0;
    lkb_valid = 1'b0;

    if (done) begin
      rst_n = 1'b1;
    end else if (reset_left > 0 || (traffic_on && now >= reset_due)) begin
      if (reset_left == 0) begin
        reset_left = rng.between(1, 4);
        resets++;
      end
      reset_left--;
      if (reset_left == 0) begin
        after_reset = 1;
        reset_due   = now + longint'(rng.between(reset_gap_min, reset_gap_max));
      end
      rst_n = 1'b0;
      // every valid input is ignored in reset
      fl_valid = `LFE_LANES'(rng.next()) & 8'h0f;
      fl_uop = `LFE_LANES * `LFE_UOP_W'({32{rng.next()}});
      rep_valid = 1'(rng.below(2));
      be_flush = 1'(rng.below(2));
      kill_valid = 1'(rng.below(2));
      kill_set = `LFE_IC_SET_W'(rng.next());
      fence_clear = 1'(rng.below(2));
      lk_valid = 1'(rng.below(2));
      lk_prio = 1'(rng.below(2));
      lk_pc = rng.next();
      adv = 1'(rng.below(2));
      rd_valid = 1'(rng.below(2));
      rd_set = `LFE_TC_SET_W'(rng.next());
      if (pair_pm > 0 || readb_pm > 0) begin
        lkb_valid = 1'(rngb.below(2));
        lkb_pc = rngb.next();
        advb = 1'(rngb.below(2));
        rdb_valid = 1'(rngb.below(2));
        rdb_set = `LFE_TC_SET_W'(rngb.next());
      end
      tb_p0b_valid = 0;
      tb_p1b_valid = 0;
      burst_until = Never;
      tc_disable = 1'b0;
      disable_fall_at = Never;
      tb_p0_valid = 0;
      tb_p1_valid = 0;
      entries.delete();
      kill_queue.delete();
      out_groups.delete();
      ic_clear();
      prio_left = 0;
    end else begin
      drive_first = after_reset;
      after_reset = 0;
      rst_n = 1'b1;
      drive_stream(now, drive_first);
      drive_kills(now, drive_first);
      drive_fences(now, drive_first);

      // lookup and the advance of P0
      want_adv = tb_p0_valid && !rng.chance(stall_pm);
      want_lookup = drive_first || rep_valid || (traffic_on && rng.chance(lookup_pm));
      if (tb_p0_valid && !want_adv && want_lookup && !rep_valid && !rng.chance(squash_pm))
        want_lookup = 0;
      if (prio_left > 0) prio_left--;
      else if (traffic_on && rng.below(10000) < prio_storm_pm) prio_left = rng.between(5, 60);
      lk_prio = rep_valid || (prio_left > 0 && want_lookup);
      lk_pc = pick_lookup_pc();
      if (want_lookup) last_lookup_pc = lk_pc;
      adv = want_adv;
      if (want_adv || rng.chance(150)) p1_pred = `LFE_TAGE_SLOTS'(rng.next());

      // second lookup and the advance of P0B
      want_advb = tb_p0b_valid && !rngb.chance(stallb_pm);
      want_lookupb = traffic_on && rngb.chance(pair_pm);
      if (tb_p0b_valid && !want_advb && want_lookupb && !rngb.chance(squashb_pm))
        want_lookupb = 0;
      lkb_pc = rngb.chance(self_pm) ? lk_pc : pick_lookupb_pc();
      if (want_advb || rngb.chance(150)) p1b_pred = `LFE_TAGE_SLOTS'(rngb.next());

      // self-pairing burst
      if (burst_until != Never && (now >= burst_until || !traffic_on)) burst_until = Never;
      else if (burst_until == Never && traffic_on && rngb.chance(burst_pm)) start_burst(now);
      if (burst_until != Never) begin
        want_lookup = 1;
        want_adv = tb_p0_valid;
        want_lookupb = 1;
        want_advb = tb_p0b_valid;
        lk_pc = burst_pc;
        lkb_pc = burst_pc;
        p1_pred = burst_pred;
        p1b_pred = burst_pred;
        lk_prio = rep_valid;
        adv = want_adv;
      end
      advb = want_advb;

      // fetch reads
      if (drive_first || (traffic_on && (burst_until != Never || rng.chance(read_pm))))
        pick_read();
      or_chg_mark = rng.chance(500);
      if (traffic_on && (burst_until != Never || rngb.chance(readb_pm))) pick_readb();
      orb_chg_mark = rngb.chance(500);

      #1;
      lk_valid = want_lookup && lk_ready;
      drove_lookup = lk_valid;
      drove_adv = want_adv;
      lkb_valid = want_lookupb && lk_ready;
      drove_lookupb = lkb_valid;
      if (lkb_valid) last_lookupb_pc = lkb_pc;
      drove_advb = want_advb;
      if (rd_valid && or_chg_mark && chg_vec[{rd_set, rd_way}]) rd_mark = 1'b1;
      if (rdb_valid && orb_chg_mark && chg_vec[{rdb_set, rdb_way}]) rdb_mark = 1'b1;
    end
  end

  // MONITOR
  always @(posedge clk) begin
    fill_obs_t  f;
    cache_obs_t c;
    if (!done) begin
      board.cycle++;
      f.rst_n = rst_n;
      f.tc_disable = tc_disable;
      f.fence_clear = fence_clear;
      f.ctx = ctx;
      f.rep_valid = rep_valid;
      f.rep_none = rep_none;
      f.rep_idx = int'(rep_idx);
      f.rep_slot = int'(rep_slot);
      f.rep_back = drv_rep_back;
      f.rep_seq = drv_rep_seq;
      f.rep_trace = drv_rep_trace;
      f.be_flush = be_flush;
      f.kill_valid = kill_valid;
      f.kill_set = int'(kill_set);
      f.kill_way = int'(kill_way);
      f.wr_valid = wr_valid;
      f.wr_ready = wr_ready;
      f.wr_line = wr_line;
      f.wr_abort = wr_abort;
      f.drop_event = drop_event;

      c.rst_n = rst_n;
      c.ctx = ctx;
      c.tc_disable = tc_disable;
      c.fence_clear = fence_clear;
      c.lk_valid = lk_valid;
      c.lk_prio = lk_prio;
      c.adv = adv;
      c.lk_pc = lk_pc;
      c.lk_ready = lk_ready;
      c.p1_pred = p1_pred;
      c.p1_hit = p1_hit;
      c.p1_partial = p1_partial;
      c.p1_way = int'(p1_way);
      c.p1_set = int'(p1_set);
      c.p1_len = int'(p1_len);
      c.p1_path = p1_path;
      c.p1_xrec = p1_xrec;
      c.p1_xret = p1_xret;
      c.p1_exit_kind = p1_exit_kind;
      c.p1_exit_taken = p1_exit_taken;
      c.p1_exit_next = p1_exit_next;
      c.p1_exit_fall = p1_exit_fall;
      c.p1_exit_end = p1_exit_end;
      c.lkb_valid = lkb_valid;
      c.advb = advb;
      c.lkb_pc = lkb_pc;
      c.p1b_pred = p1b_pred;
      c.p1b.hit = p1b_hit;
      c.p1b.partial = p1b_partial;
      c.p1b.way = int'(p1b_way);
      c.p1b.set = int'(p1b_set);
      c.p1b.len = int'(p1b_len);
      c.p1b.path = p1b_path;
      c.p1b.xrec = p1b_xrec;
      c.p1b.xret = p1b_xret;
      c.p1b.exit_kind = p1b_exit_kind;
      c.p1b.exit_taken = p1b_exit_taken;
      c.p1b.exit_next = p1b_exit_next;
      c.p1b.exit_fall = p1b_exit_fall;
      c.p1b.exit_end = p1b_exit_end;
      c.rdb_valid = rdb_valid;
      c.rdb_set = int'(rdb_set);
      c.rdb_way = int'(rdb_way);
      c.rdb_name = rdb_name;
      c.rdb_mark = rdb_mark;
      c.rdb_ok = rdb_ok;
      c.rdb_uops = rdb_uops;
      c.rd_conflict_event = rd_conflict_event;
      c.rd_valid = rd_valid;
      c.rd_set = int'(rd_set);
      c.rd_way = int'(rd_way);
      c.rd_name = rd_name;
      c.rd_mark = rd_mark;
      c.rd_ok = rd_ok;
      c.rd_uops = rd_uops;
      c.wr_valid = wr_valid;
      c.wr_ready = wr_ready;
      c.wr_line = wr_line;
      c.wr_abort = wr_abort;
      c.kill_valid = kill_valid;
      c.kill_set = int'(kill_set);
      c.kill_way = int'(kill_way);
      c.chg_vec = chg_vec;
      c.fill_event = fill_event;
      c.kill_event = kill_event;

      fill.step(f, (rst_n && fl_valid != '0) ? drv_group : null);
      note_events();
      cache.step(c);
      note_covers();

      // the FTQ's trace entries: written from P1, marked by chg_vec
      if (!rst_n) entries.delete();
      else begin
        foreach (entries[i]) if (chg_vec[entries[i].set*Ways+entries[i].way]) entries[i].mark = 1;
        if (cache.p1_valid && cache.p1_first == board.cycle && p1_hit) begin
          entry_t e;
          e.set  = int'(p1_set);
          e.way  = int'(p1_way);
          e.name = {p1_path, cache.p1_line[0].start[63:1]};
          e.mark = chg_vec[{p1_set, p1_way}];
          e.made = board.cycle;
          e.second = 0;
          e.events = 0;
          entries.push_back(e);
          if (entries.size() > 16) void'(entries.pop_front());
        end
        if (cache.p1b_valid && cache.p1b_first == board.cycle && p1b_hit) begin
          entry_t e;
          e.set  = int'(p1b_set);
          e.way  = int'(p1b_way);
          e.name = {p1b_path, cache.p1b_line[0].start[63:1]};
          e.mark = chg_vec[{p1b_set, p1b_way}];
          e.made = board.cycle;
          e.second = 1;
          e.events = 0;
          entries.push_back(e);
          if (entries.size() > 16) void'(entries.pop_front());
        end
      end

      // I-cache valid bits change at the edge that ends a kill or fence.i cycle
      for (int s = 0; s < `LFE_IC_SETS; s++)
      for (int w = 0; w < `LFE_IC_WAYS; w++) ic_valid[s*`LFE_IC_WAYS+w] <= ic_v[s][w];
    end
  end

  // Kills and fence.i that meet a pending entry's line, from the model's lines before the edge.
  function automatic void note_events();
    if (!rst_n) return;
    foreach (entries[i]) begin
      int line = entries[i].set * Ways + entries[i].way;
      if (!cache.valid[line]) continue;
      if (kill_valid && cline_src(cache.lines[line], int'(kill_set), int'(kill_way)))
        entries[i].events |= kill_from_invalidation ? EventInval : EventKill;
      if (fence_clear && fence_is_i) entries[i].events |= EventFence;
    end
  endfunction

  // Reads of lines that met an event while their entry waited, by pair position and copy.
  function automatic void note_event_read(int events, bit second, bit ok, string copy);
    string which = second ? "second" : "first";
    if (events == 0) return;
    board.bump($sformatf("pair_%s_event_read_on_copy_%s", which, copy));
    if (ok) return;
    if ((events & EventKill) != 0) board.bump($sformatf("pair_%s_killed_refused", which));
    if ((events & EventInval) != 0) board.bump($sformatf("pair_%s_invalidated_refused", which));
    if ((events & EventFence) != 0) board.bump($sformatf("pair_%s_fenced_refused", which));
  endfunction

  int read_line_last = -1;
  int readb_line_last = -2;

  function automatic void note_covers();
    // results of the reads of the previous cycle
    if (rst_n) begin
      note_event_read(rd_entry_events_last, rd_entry_second_last, rd_ok, "a");
      note_event_read(rdb_entry_events_last, rdb_entry_second_last, rdb_ok, "b");
      if (rd_ok && rdb_ok && read_line_last == readb_line_last)
        board.bump("cover_two_reads_ok_one_line");
      if (p1_hit && p1b_hit && {p1_set, p1_way} == {p1b_set, p1b_way}) begin
        self_run++;
        board.bump("cover_self_pair_hits");
        if (self_run == 16) board.bump("cover_self_pair_16_cycles");
      end else self_run = 0;
      if (lk_valid && lkb_valid && lk_pc == lkb_pc) board.bump("cover_two_lookups_one_start");
    end
    rd_entry_events_last = rd_valid ? rd_entry_events : 0;
    rd_entry_second_last = rd_entry_second;
    rdb_entry_events_last = rdb_valid ? rdb_entry_events : 0;
    rdb_entry_second_last = rdb_entry_second;
    rd_entry_events = 0;
    rdb_entry_events = 0;
    read_line_last = rd_valid ? int'({rd_set, rd_way}) : -1;
    readb_line_last = rdb_valid ? int'({rdb_set, rdb_way}) : -2;

    if (rst_n && wr_valid && !wr_ready && lk_prio && lk_valid) board.bump("cover_prio_holds_write");
    if (rst_n && wr_abort) board.bump("cover_write_aborted");
    if (rst_n && kill_valid && kill_event) board.bump("cover_kill_of_valid_line");
    if (rst_n && drop_event) board.bump("cover_drop_event");
    if (rst_n && rd_valid && wr_valid) board.bump("cover_read_with_write_pending");
  endfunction

  // SCENARIOS THAT A RUN MUST REACH
  string need_covers[$];

  function automatic void coverage_checks();
    foreach (need_covers[i])
    board.check(board.seen(need_covers[i]) > 0, {"scenario never reached: ", need_covers[i]});
  endfunction

  // TESTS
  // A test is a set of knobs over the random traffic, with the scenarios it must reach.
  function automatic void apply_test();
    case (test_name)
      "": begin
        need_covers = '{
            "lines_written",
            "lines_filled",
            "p1_full_hits",
            "p1_partial_hits",
            "reads_ok",
            "reads_refused",
            "kills_install",
            "kills_invalidation",
            "cover_kill_of_valid_line",
            "queued_line_killed",
            "fence_i",
            "sfence_vma",
            "tc_disable_rise",
            "repair_branch",
            "repair_at",
            "repair_decode",
            "repair_trace",
            "group_gap",
            "close_exception",
            "group_unfit",
            "cover_back_repair_open_pos0",
            "cover_back_repair_before_open",
            "cover_write_aborted",
            "lookups_prio",
            "lookups_second_path",
            "tag_write_beside_lookup",
            "line_embeds_call",
            "p1_embedded_call_return",
            "p1b_full_hits",
            "p1b_partial_hits",
            "readsb_ok",
            "readsb_refused"
        };
      end
      "pair_self": begin
        // Bursts in which both lookups and both reads name one line in every cycle.
        burst_pm = 8;
        pair_pm = 900;
        readb_pm = 700;
        need_covers = '{
            "self_pair_bursts",
            "cover_self_pair_hits",
            "cover_self_pair_16_cycles",
            "cover_two_lookups_one_start",
            "cover_two_reads_ok_one_line",
            "tag_write_beside_two_lookups",
            "lines_filled",
            "readsb_ok"
        };
      end
      "pair_inval": begin
        // Kills, L2 invalidations and fence.i meet lines named by pending entries of both
        // lookups, and the reads of those lines leave the FTQ's mark off.
        pair_pm = 900;
        readb_pm = 600;
        event_read_pm = 700;
        aim_install_pm = 20;
        kill_pm = 60;
        kill_target_pm = 900;
        fence_pm = 60;
        disable_pm = 2;
        need_covers = '{
            "pair_first_event_read_on_copy_a",
            "pair_first_event_read_on_copy_b",
            "pair_second_event_read_on_copy_a",
            "pair_second_event_read_on_copy_b",
            "pair_first_killed_refused",
            "pair_second_killed_refused",
            "pair_first_invalidated_refused",
            "pair_second_invalidated_refused",
            "pair_first_fenced_refused",
            "pair_second_fenced_refused"
        };
      end
      "redirect_positions": begin
        redirect_pm = 60;
        decode_pm = 80;
        kill_pm = 2;
        fence_pm = 1;
        disable_pm = 0;
        group_gap_pm = 50;
        need_covers = '{
            "cover_back_repair_before_open",
            "cover_decode_repair_completing_line",
            "cover_back_repair_completing_line",
            "repair_keeps_line_trace"
        };
        // an open line holds at most seven micro-ops, because the eighth ends it
        for (int i = 0; i < LineUops - 1; i++)
        need_covers.push_back($sformatf("cover_back_repair_open_pos%0d", i));
        for (int i = 0; i < 4; i++)
        need_covers.push_back($sformatf("cover_decode_repair_open_pos%0d", i));
      end
      "decode_repair_drop": begin
        // The specification drops the open line on every repair at or before its last micro-op.
        fill.strict_decode = 1;
        decode_pm = 150;
        redirect_pm = 2;
        need_covers = '{"repair_decode", "drop_open_decode_repair"};
      end
      "prio_backpressure": begin
        prio_storm_pm = 400;
        lookup_pm = 950;
        read_pm = 900;
        group_gap_pm = 0;
        trace_pm = 5;
        redirect_pm = 3;
        need_covers = '{
            "cover_prio_holds_write",
            "queue_full_push",
            "lines_filled",
            "cover_read_with_write_pending"
        };
      end
      "kill_fence_storm": begin
        kill_pm = 120;
        kill_target_pm = 900;
        fence_pm = 200;
        disable_pm = 60;
        need_covers = '{
            "cover_write_aborted",
            "queued_line_killed",
            "open_line_killed",
            "clear_dropped_lines",
            "tc_disable_fall",
            "cover_kill_of_valid_line"
        };
      end
      "queue_strict": begin
        // The unit section queues a line closed before an exception lane in the next cycle,
        // and frees a killed line's place a cycle after the kill.
        fill.strict_kill = 1;
        fill.strict_exception = 1;
        kill_pm = 60;
        kill_target_pm = 900;
        need_covers = '{"queued_line_killed", "close_exception", "queue_full_push"};
      end
      "embedded_calls": begin
        // Calls are denser and many functions start with a conditional branch, so partial
        // hits end before, at and after a call that the line embeds.
        kill_pm = 20;
        kill_target_pm = 800;
        need_covers = '{
            "line_embeds_call",
            "p1_embedded_call_return",
            "cover_partial_before_call",
            "cover_partial_at_call",
            "cover_partial_after_call",
            "cover_kill_line_with_call"
        };
      end
      "miss_run": begin
        // Lookups come back to one start, so a line is selected as a partial hit several
        // times in a row and starts a miss run that later lookups of other starts fall into.
        repeat_pm = 750;
        lookup_pm = 900;
        stall_pm = 60;
        squash_pm = 20;
        need_covers = '{
            "lookups_second_path",
            "miss_run_later_hit_left_out",
            "miss_run_ended_by_prio",
            "p1_partial_hits",
            "p1_full_hits"
        };
      end
      "reset_traffic": begin
        reset_gap_min = 300;
        reset_gap_max = 900;
        need_covers   = '{"lines_filled", "p1_full_hits", "reads_ok"};
      end
      default: board.fail({"unknown test ", test_name});
    endcase
  endfunction

  task automatic run();
    bit busy = 1;
    rng   = new(longint'(seed));
    board = new();
    prog  = new(rng);
    if (test_name == "embedded_calls") begin
      // A function that starts without a branch gives partial hits after the call, which the
      // second path of a start otherwise makes rare.
      prog.call_pm = 50;
      prog.branch_entry_pm = 350;
    end
    prog.build(8, 30, 90);
    fill  = new(board, QueueDepth);
    cache = new(board);
    void'($value$plusargs("contract_read=%d", cache.strict_read));
    void'($value$plusargs("trace_from=%d", board.trace_from));
    void'($value$plusargs("trace_to=%d", board.trace_to));
    rngb = new(longint'(seed) + 64'd1000003);
    pick_knobs(busy);
    pick_pair_knobs();
    disable_fall_at = Never;
    disable_quiet_until = Never;
    reset_due = longint'(rng.between(2000, 6000));
    apply_test();
    traffic_on  = 1;
    after_reset = 1;
    reset_left  = 3;
    $display("tcache %s seed %0d: %0d instructions in %0d regions, %0d cycles",
             test_name == "" ? "random" : test_name, seed, prog.starts.size(),
             prog.region_first.size(), traffic_cycles);
    while (board.cycle < longint'(traffic_cycles)) begin
      @(posedge clk);
      if (board.cycle % PhaseCycles == 0) begin
        busy = !busy;
        pick_knobs(busy);
        pick_pair_knobs();
        apply_test();
      end
    end
    traffic_on = 0;
    if (tc_disable) disable_fall_at = board.cycle + 2;
    repeat (400) @(posedge clk);
    done = 1;
    fill.finish();
    coverage_checks();
    foreach (board.count[name]) $display("  %-40s %0d", name, board.count[name]);
    if (board.failures == 0) begin
      $display("tcache %s seed %0d: %0d passed, 0 failed", test_name == "" ? "random" : test_name,
               seed, board.checks);
      $finish;
    end else begin
      $display("TEST FAILED tcache %s seed %0d: %0d passed, %0d failed",
               test_name == "" ? "random" : test_name, seed, board.checks, board.failures);
      $fatal(1);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", traffic_cycles)) traffic_cycles = 30000;
    run();
  end

  // WATCHDOG
  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 30000;
    repeat (limit + 2000) @(posedge clk);
    $display("TEST FAILED tcache seed %0d: watchdog expired at cycle %0d", seed, board.cycle);
    $fatal(1);
  end

  final
    if (!done)
      $display(
          "TEST FAILED tcache seed %0d: simulation ended early at cycle %0d", seed, board.cycle
      );

endmodule
