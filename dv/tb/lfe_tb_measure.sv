`include "lfe_defs.vh"

module lfe_tb_measure (
    input logic                              clk,
    input logic                              rst_n,
    input logic [            `LFE_LANES-1:0] uop_valid,
    input logic                              uop_ready,
    input logic [  `LFE_LANES*`LFE_VA_W-1:0] uop_pc,
    input logic [`LFE_LANES*`LFE_SLOT_W-1:0] uop_slot,
    input logic                              redirect_valid,
    input logic                              redirect_ftq_valid,
    input logic [       `LFE_RDR_KIND_W-1:0] redirect_kind,
    input logic [           `LFE_XFER_W-1:0] redirect_xfer,
    input logic                              tc_disable,
    input logic                              off_path,            // a mispredicted micro-op is out
    input int                                next_record,         // next correct-path record
    input logic [                       4:0] trace_uops,
    input logic [                       3:0] decode_uops,
    input logic                              block_taken,
    input logic                              block_taken2,
    input logic                              trace_hit,
    input logic                              trace_hit2,
    input logic                              trace_partial,
    input logic                              trace_partial2,
    input logic                              pair,
    input logic                              p1b_override,
    input logic                              lk_conflict,
    input logic                              train_yield,
    input logic                              rd_conflict,
    input logic                              train2,
    input logic                              override,
    input logic                              decode_redirect,
    input logic                              name_restart,
    input logic                              tag_refused,
    input logic                              fetch_miss,
    input logic                              itlb_wait,
    input logic                              ftq_unfetched,
    input logic                              ftq_full,
    input logic                              train,
    input logic                              btb_train_drop,
    input logic                              tage_train_drop
);
  import lfe_tb_ref_pkg::*;

  // CAUSES, IN PRIORITY ORDER
  typedef enum int {
    CAUSE_RENAME,
    CAUSE_WRONG_PATH,
    CAUSE_MISS,
    CAUSE_BACKEND,
    CAUSE_DECODE,
    CAUSE_MISMATCH,
    CAUSE_OVERRIDE,
    CAUSE_REFUSAL,
    CAUSE_P1B_OVERRIDE,
    CAUSE_LOOKUP,
    CAUSE_YIELD,
    CAUSE_DATA,
    CAUSE_PARTIAL,
    CAUSE_FTQ,
    CAUSE_SHORT_TRACE,
    CAUSE_SHORT_WINDOW,
    CAUSE_SWITCH,
    CAUSE_WINDOW_GAP,
    CAUSE_FETCH_WAIT,
    CAUSES
  } cause_t;

  typedef enum int {
    KIND_COND,
    KIND_INDIRECT,
    KIND_RETURN,
    KIND_OTHER,
    KINDS
  } kind_t;

  typedef enum int {
    PATH_NONE,
    PATH_TRACE,
    PATH_WINDOW
  } path_t;

  // queue write of one cycle
  typedef struct {
    int    uops;
    path_t path;
    path_t newest;  // path of the newest group written up to this cycle
    bit    taken;   // fetch took a block since that group
  } write_t;

  typedef struct {
    longint unsigned cycles;
    longint unsigned uops;
    longint unsigned histogram[`LFE_LANES+1];
    longint unsigned cause_cycles[CAUSES];
    longint unsigned cause_slots[CAUSES];
    longint unsigned mispredicts[KINDS];
    longint unsigned blocks;
    longint unsigned trace_blocks;
    longint unsigned partials;
    longint unsigned trace_uops;
    longint unsigned window_uops;
    longint unsigned overrides;
    longint unsigned refusals;
    longint unsigned trains;
    longint unsigned btb_drops;
    longint unsigned tage_drops;
    longint unsigned pairs;
    longint unsigned p1b_overrides;
    longint unsigned lk_conflicts;     // cycles with a trace-fill tag write in the way
    longint unsigned train_yields;
    longint unsigned rd_conflicts;
    longint unsigned conflict_cycles;  // cycles with any of the three
  } tally_t;

  // Phase markers of a program: csrwi mscratch, 1 opens its hot phase and csrwi mscratch, 0
  // closes it.
  localparam bit [31:0] HotOpen = 32'h3400_d073;
  localparam bit [31:0] HotClose = 32'h3400_5073;

  lfe_tb_board board;
  bit pairs_built = 0;
  tally_t tally;
  tally_t at_last_commit;
  longint unsigned snapshot_edge = 0;

  // events seen in the open cycle, and since the last correct-path transfer
  bit stall_now;
  bit named_now;
  bit [CAUSES-1:0] pending;
  int override_credit = 0;
  int refusal_credit = 0;
  int p1b_credit = 0;
  int lookup_credit = 0;
  int yield_credit = 0;
  int data_credit = 0;
  bit [63:0] starts_now[$];
  longint unsigned last_checked = 0;

  // queue writes of the last two cycles, newest first
  write_t written[2];
  path_t newest_path = PATH_NONE;
  bit taken_since_write = 0;

  // hot phase of a program and its override check
  bit override_check = 0;
  bit print_cycles = 0;
  bit hot = 0;
  int record_seen = 0;
  bit hot_seen = 0;
  bit last_tc_disable = 0;
  bit hot_starts[bit [63:0]];
  longint unsigned hot_overrides = 0;
  longint unsigned hot_redirects = 0;
  longint unsigned hot_allowance = 0;
  longint unsigned hot_cycles = 0;

  initial begin
    if ($test$plusargs("override_check")) override_check = 1;
    if ($test$plusargs("trace_account")) print_cycles = 1;
  end

  function automatic kind_t kind_of(logic [`LFE_XFER_W-1:0] xfer);
    case (xfer)
      `LFE_XFER_COND: return KIND_COND;
      `LFE_XFER_JALR, `LFE_XFER_ICALL: return KIND_INDIRECT;
      `LFE_XFER_RET, `LFE_XFER_CORET: return KIND_RETURN;
      default: return KIND_OTHER;
    endcase
  endfunction

  // ONE CAUSE PER CYCLE
  // The first condition in enum order that holds wins. Events other than a wrong path and a
  // rename stall hold from their cycle up to the next cycle that transfers a correct-path
  // micro-op. An override, a refused lookup, a held lookup or a held trace read accounts for
  // one cycle at most, because each costs exactly one bubble, and a P1B override for two.
  function automatic cause_t attribute(bit wrong_path);
    if (stall_now) return CAUSE_RENAME;
    if (wrong_path) return CAUSE_WRONG_PATH;
    if (pending[CAUSE_MISS]) return CAUSE_MISS;
    if (pending[CAUSE_BACKEND]) return CAUSE_BACKEND;
    if (pending[CAUSE_DECODE]) return CAUSE_DECODE;
    if (pending[CAUSE_MISMATCH]) return CAUSE_MISMATCH;
    if (override_credit > 0) begin
      override_credit--;
      return CAUSE_OVERRIDE;
    end
    if (refusal_credit > 0) begin
      refusal_credit--;
      return CAUSE_REFUSAL;
    end
    if (p1b_credit > 0) begin
      p1b_credit--;
      return CAUSE_P1B_OVERRIDE;
    end
    if (lookup_credit > 0) begin
      lookup_credit--;
      return CAUSE_LOOKUP;
    end
    if (yield_credit > 0) begin
      yield_credit--;
      return CAUSE_YIELD;
    end
    if (data_credit > 0) begin
      data_credit--;
      return CAUSE_DATA;
    end
    if (pending[CAUSE_PARTIAL]) return CAUSE_PARTIAL;
    if (pending[CAUSE_FTQ]) return CAUSE_FTQ;
    return queue_cause();
  endfunction

  // SHORT QUEUE
  // With rename always ready, a short queue offers only the group written in the cycle before,
  // which was collected two negative edges back. A trace block held behind older window blocks
  // costs no cycle of its own, because their groups are written meanwhile.
  function automatic cause_t queue_cause();
    write_t offered = written[1];
    if (offered.path == PATH_TRACE) return CAUSE_SHORT_TRACE;
    if (offered.path == PATH_WINDOW) return CAUSE_SHORT_WINDOW;
    if (offered.newest == PATH_TRACE && offered.taken) return CAUSE_SWITCH;
    if (offered.newest == PATH_WINDOW) return CAUSE_WINDOW_GAP;
    return CAUSE_FETCH_WAIT;
  endfunction

  // TRANSFERS OF THIS EDGE
  // Sampled before the edge's updates. The correct-path lanes are the first ones of the
  // group, so the block starts among them are known once the back end has taken the group.
  always @(posedge clk) begin
    starts_now.delete();
    if (rst_n && uop_valid[0] && uop_ready && !redirect_valid) begin
      for (int lane = 0; lane < `LFE_LANES; lane++) begin
        if (uop_valid[lane] && uop_slot[lane*`LFE_SLOT_W+:`LFE_SLOT_W] == '0)
          starts_now.push_back(uop_pc[lane*`LFE_VA_W+:`LFE_VA_W]);
        else starts_now.push_back('1);
      end
    end
  end

  // CYCLE ACCOUNTING
  // Runs between edges: the cycle that ended at the last edge is closed with the back end's
  // view of that edge, then the events of the new cycle are collected.
  always @(negedge clk) begin
    longint unsigned edge_number;
    longint unsigned checked;
    int delivered;
    cause_t cause;

    if (board != null && !rst_n) begin
      pending = '0;
      clear_credits();
      stall_now = 0;
      named_now = 0;
      last_checked = board.uops_checked;
      foreach (written[i]) written[i] = '{0, PATH_NONE, PATH_NONE, 1'b0};
      newest_path = PATH_NONE;
      taken_since_write = 0;
    end else if (board != null) begin
      edge_number = board.cycle;
      checked = board.uops_checked;
      delivered = int'(checked - last_checked);
      if (delivered > `LFE_LANES) begin
        board.fail($sformatf("accounting: %0d micro-ops at one edge", delivered));
        delivered = `LFE_LANES;
      end
      last_checked = checked;

      if (board.first_redirect_edge != 0 && edge_number > board.first_redirect_edge) begin
        tally.cycles++;
        tally.uops += longint'(delivered);
        tally.histogram[delivered]++;
        if (delivered < `LFE_LANES) begin
          cause = attribute(off_path);
          tally.cause_cycles[cause]++;
          tally.cause_slots[cause] += longint'(`LFE_LANES) - longint'(delivered);
          if (print_cycles)
            $display("@%0d accounting: %0d micro-ops, %s (%0d written)", edge_number, delivered,
                     cause.name(), written[1].uops);
        end
        if (hot) hot_cycles++;
        if (edge_number == board.last_commit_edge) begin
          at_last_commit = tally;
          snapshot_edge  = edge_number;
        end
      end
      if (delivered > 0) begin
        pending = '0;
        clear_credits();
      end

      track_hot(delivered);
      collect();
    end
  end

  function automatic void clear_credits();
    override_credit = 0;
    refusal_credit = 0;
    p1b_credit = 0;
    lookup_credit = 0;
    yield_credit = 0;
    data_credit = 0;
  endfunction

  // EVENTS OF THE CYCLE THAT STARTS AT THIS EDGE
  // A back-end redirect flushes the events of the path it removes, and the events of its own
  // cycle belong to that path too.
  function automatic void collect();
    int uops = int'(trace_uops) + int'(decode_uops);

    written[1] = written[0];
    if (uops != 0) begin
      newest_path = trace_uops != 0 ? PATH_TRACE : PATH_WINDOW;
      taken_since_write = block_taken;
    end else if (block_taken) begin
      taken_since_write = 1;
    end
    written[0] = '{uops, uops == 0 ? PATH_NONE : newest_path, newest_path, taken_since_write};

    stall_now = uop_valid[0] && !uop_ready;
    named_now = redirect_valid && redirect_ftq_valid;
    if (named_now) begin
      pending = '0;
      clear_credits();
      pending[CAUSE_BACKEND] = 1;
    end else begin
      if (fetch_miss || itlb_wait) pending[CAUSE_MISS] = 1;
      if (decode_redirect) pending[CAUSE_DECODE] = 1;
      if (name_restart) pending[CAUSE_MISMATCH] = 1;
      if (trace_partial || trace_partial2) pending[CAUSE_PARTIAL] = 1;
      if (!ftq_unfetched || ftq_full) pending[CAUSE_FTQ] = 1;
      if (override) override_credit++;
      if (tag_refused) refusal_credit++;
      if (p1b_override) p1b_credit += 2;
      // LK_CONFLICTS counts a cycle with both holds once, and so does the accounting.
      if (lk_conflict) lookup_credit++;
      else if (train_yield) yield_credit++;
      if (rd_conflict) data_credit++;
    end

    if (redirect_valid && redirect_ftq_valid && redirect_kind == `LFE_RDR_BRANCH)
      tally.mispredicts[kind_of(redirect_xfer)]++;
    tally.blocks += longint'(block_taken) + longint'(block_taken2);
    tally.trace_blocks += longint'(trace_hit) + longint'(trace_hit2);
    tally.partials += longint'(trace_partial) + longint'(trace_partial2);
    tally.trace_uops += longint'(trace_uops);
    tally.window_uops += longint'(decode_uops);
    if (override) tally.overrides++;
    if (tag_refused) tally.refusals++;
    tally.trains += longint'(train) + longint'(train2);
    if (btb_train_drop) tally.btb_drops++;
    if (tage_train_drop) tally.tage_drops++;
    if (pair) tally.pairs++;
    if (p1b_override) tally.p1b_overrides++;
    if (lk_conflict) tally.lk_conflicts++;
    if (train_yield && !lk_conflict) tally.train_yields++;
    if (rd_conflict) tally.rd_conflicts++;
    if (lk_conflict || train_yield || rd_conflict) tally.conflict_cycles++;

    if (hot && override) hot_overrides++;
    if (hot && redirect_valid && redirect_ftq_valid) hot_redirects++;
  endfunction

  // HOT PHASE
  // Opened and closed by the marker records as the correct path passes them. Every TC_DISABLE
  // change starts a new set of block starts, because the lines are cleared and the micro-BTB
  // learns the new blocks again.
  function automatic void track_hot(int delivered);
    if (next_record < record_seen) record_seen = next_record;
    while (record_seen < next_record && record_seen < board.gold.size()) begin
      if (board.gold.records[record_seen].raw == HotOpen) begin
        hot = 1;
        hot_seen = 1;
      end
      if (board.gold.records[record_seen].raw == HotClose) hot = 0;
      record_seen++;
    end
    if (tc_disable != last_tc_disable) begin
      hot_allowance += 2 * longint'(hot_starts.size());
      hot_starts.delete();
      last_tc_disable = tc_disable;
    end
    if (!hot) return;
    for (int lane = 0; lane < delivered && lane < starts_now.size(); lane++) begin
      if (starts_now[lane] != '1) hot_starts[starts_now[lane]] = 1;
    end
  endfunction

  // P1 OVERRIDES IN THE HOT PHASE
  // Each start may override once for each of its two paths, and once more after each
  // back-end redirect, whose repair can leave a wrong-path block in the micro-BTB.
  function automatic void check_overrides(string name);
    longint unsigned limit;
    if (!override_check) return;
    if (!hot_seen) begin
      board.fail("override check: the program has no hot phase");
      return;
    end
    limit = hot_allowance + 2 * longint'(hot_starts.size()) + hot_redirects;
    $display("%s: hot phase %0d cycles, %0d P1 overrides, limit %0d (%0d back-end redirects)",
             name, hot_cycles, hot_overrides, limit, hot_redirects);
    if (hot_overrides > limit) begin
      board.fail($sformatf("%0d P1 overrides in the hot phase, limit %0d", hot_overrides, limit));
    end
  endfunction

  function automatic string list(longint unsigned values[], int first, int count);
    string text = "";
    for (int i = first; i < first + count; i++) begin
      text = {text, i == first ? "" : ",", $sformatf("%0d", values[i])};
    end
    return text;
  endfunction

  // ACCOUNTING TABLE OF THE RUN
  // The wrong-path column is folded into the back-end column.
  function automatic void report_accounting(bit tc_disable_run, bit pair_disable_run);
    tally_t t = at_last_commit;
    longint unsigned histogram[] = new[`LFE_LANES + 1];
    longint unsigned causes[] = new[CAUSES - 1];
    longint unsigned slots[] = new[CAUSES - 1];
    longint unsigned kinds[] = new[KINDS];
    longint unsigned full_cycles;
    longint unsigned attributed = 0;
    int column;

    if (snapshot_edge != board.last_commit_edge) begin
      board.fail("accounting: no snapshot at the last commit");
      return;
    end
    foreach (histogram[i]) histogram[i] = t.histogram[i];
    foreach (kinds[i]) kinds[i] = t.mispredicts[i];
    for (int i = 0; i < CAUSES; i++) begin
      column = i == CAUSE_BACKEND ? CAUSE_WRONG_PATH : i > CAUSE_BACKEND ? i - 1 : i;
      causes[column] += t.cause_cycles[i];
      slots[column] += t.cause_slots[i];
      attributed += t.cause_cycles[i];
    end
    full_cycles = t.histogram[`LFE_LANES];

    if (t.cycles != board.last_commit_edge - board.first_redirect_edge)
      board.fail($sformatf(
                 "accounting: %0d cycles, the window holds %0d",
                 t.cycles,
                 board.last_commit_edge - board.first_redirect_edge
                 ));
    if (attributed + full_cycles != t.cycles)
      board.fail($sformatf(
                 "accounting: %0d cycles attributed and %0d full, of %0d",
                 attributed,
                 full_cycles,
                 t.cycles
                 ));
    if (t.uops != board.uops_committed)
      board.fail($sformatf(
                 "accounting: %0d correct-path micro-ops delivered, %0d committed",
                 t.uops,
                 board.uops_committed
                 ));

    $display(
        "ACCOUNT %s tc_disable=%0d pair_disable=%0d pair_obs=%0d cycles=%0d uops=%0d histogram=%s causes=%s slots=%s mispredicts=%s blocks=%0d trace_blocks=%0d partials=%0d trace_uops=%0d window_uops=%0d overrides=%0d refusals=%0d trains=%0d btb_drops=%0d tage_drops=%0d pairs=%0d p1b_overrides=%0d lk_conflicts=%0d train_yields=%0d rd_conflicts=%0d conflict_cycles=%0d",
        board.name, tc_disable_run, pair_disable_run, pairs_built, t.cycles, t.uops, list(
        histogram, 0, `LFE_LANES + 1), list(causes, 0, CAUSES - 1), list(slots, 0, CAUSES - 1),
        list(kinds, 0, KINDS), t.blocks, t.trace_blocks, t.partials, t.trace_uops, t.window_uops,
        t.overrides, t.refusals, t.trains, t.btb_drops, t.tage_drops, t.pairs, t.p1b_overrides,
        t.lk_conflicts, t.train_yields, t.rd_conflicts, t.conflict_cycles);
  endfunction

  // One line per run, read by the measurement summary.
  function automatic void report(bit tc_disable_run, bit pair_disable_run);
    longint unsigned cycles;
    real upc;
    int low;
    int high;
    real mean;
    int trace_high;
    real trace_mean;

    cycles = board.last_commit_edge > board.first_redirect_edge ?
        board.last_commit_edge - board.first_redirect_edge : 0;
    upc = cycles == 0 ? 0.0 : real'(board.uops_committed) / real'(cycles);
    low = 0;
    high = 0;
    mean = 0.0;
    foreach (board.hit_latency[i]) begin
      if (i == 0 || board.hit_latency[i] < low) low = board.hit_latency[i];
      if (board.hit_latency[i] > high) high = board.hit_latency[i];
      mean += real'(board.hit_latency[i]);
    end
    if (board.hit_latency.size() != 0) mean /= real'(board.hit_latency.size());
    trace_high = 0;
    trace_mean = 0.0;
    foreach (board.trace_latency[i]) begin
      if (board.trace_latency[i] > trace_high) trace_high = board.trace_latency[i];
      trace_mean += real'(board.trace_latency[i]);
    end
    if (board.trace_latency.size() != 0) trace_mean /= real'(board.trace_latency.size());
    $display(
        "MEASURE %s tc_disable=%0d pair_disable=%0d uops=%0d cycles=%0d upc=%0.3f hit_redirects=%0d hit_min=%0d hit_mean=%0.2f hit_max=%0d trace_redirects=%0d trace_mean=%0.2f trace_max=%0d",
        board.name, tc_disable_run, pair_disable_run, board.uops_committed, cycles, upc, board.hit_latency.size(),
        low, mean, high, board.trace_latency.size(), trace_mean, trace_high);
    report_accounting(tc_disable_run, pair_disable_run);
  endfunction

endmodule
