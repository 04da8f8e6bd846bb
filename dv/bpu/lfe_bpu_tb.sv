`include "lfe_defs.vh"

module lfe_bpu_tb;
  import lfe_bpu_model_pkg::*;
  import lfe_bpu_mon_pkg::*;

  localparam int Depth = `LFE_FTQ_DEPTH;
  localparam int ReportedPerCheck = 4;
  localparam int MaxErrors = 20000;  // messages are limited per check
  localparam int Watchdog = 5000;
  localparam int FetchInFlight = 6;
  localparam int Slots = 16;

  typedef logic [`LFE_FTQ_IDX_W-1:0] idx_t;

  typedef struct {
    prog_cfg_t prog;
    int fetch_ready_pct;
    int fetch_lat_min;
    int fetch_lat_max;
    int resolve_min;
    int resolve_max;
    int commit_min;
    int commit_max;
    int commit_pct;
    int commit_stall_per_10k;  // the back end stops committing for a while
    int commit_stall_min;
    int commit_stall_max;
    int at_per_mille;
    int at_ret_per_mille;
    int after_per_mille;
    int late_slot_per_mille;  // At and After rate from slot 11 on
    int none_per_10k;
    int handler_pct;  // At that goes to the program entry rather than replaying
    int after_jump_pct;  // After whose target is a function start
    int same_cycle_commit_pct;
    int decode_with_redirect_pct;
    int reset_min;  // 0: no reset in traffic
    int reset_max;
    int first_delay_max;
    int learn_limit;  // mispredicted blocks per thousand, -1 when not checked
    int indirect_limit;  // mispredicted indirect jumps per thousand, -1 when not checked
    int phase_at;  // learn_phases: cycle of the reset that starts the second phase
    int found_per_mille;  // After or At at a call, return or co-routine that the BPU missed
    int xfer_per_mille;  // After or At at one that the BPU predicted in a trace block
    int commit2_pct;  // the entry after the head commits with it
    int fetch2_pct;  // fetch takes two trace blocks in one cycle
    bit pair_disable;
    int toggle_min;  // 0: the pair bit stays
    int toggle_max;
    int evict_per_10k;  // a trace line leaves or comes back
    int pair_steer_per_mille;  // At or After at a slot of a pair still missing its cover
    int p1_limit;  // P1 overrides per thousand blocks after warm-up, -1 when not checked
    int p1b_limit;  // P1B overrides per thousand blocks after warm-up, -1 when not checked
    bit lines_after_use;  // a start shows its line once the correct path has fetched it
    bit none_with_two_commits;  // redirects naming nothing are drawn in two-commit cycles only
    bit self_loops;  // counted loops whose bodies fill exactly one line
    bit nested_sections;  // a call-free line ahead of a line with two nested calls
    int return_rounds;  // rounds of return and co-routine functions at every slot, 0 for none
  } test_cfg_t;

  typedef struct {
    va_t pc;
    int slot;
    int unsigned len;
    kind_t kind;
    bit pred_taken;
    va_t pred_target;
  } op_t;

  typedef struct {
    bit valid;
    bit at;
    int slot;
    va_t pc;
    va_t target;
    hoff_t end_hoff;
    bit taken;
    kind_t kind;
  } dec_t;

  typedef struct {
    longint unsigned seq;
    blk_t blk;
    longint unsigned due;
  } fetch_t;

  // redirect of the back end, decided at a micro-op and sent later
  typedef struct {
    bit valid;
    bit none;
    logic [`LFE_RDR_KIND_W-1:0] kind;
    longint unsigned seq;
    int slot;
    va_t pc;
    bit rvc;
    kind_t xfer;
    bit taken;
    va_t target;
    longint unsigned due;
  } redirect_t;

  class entry_c;
    longint unsigned seq;
    blk_t blk;
    lfe_bpu_state start;  // speculative state at the block start
    lfe_bpu_state final_state;  // correct path after its last surviving micro-op
    bit taken_final;  // exit direction after corrections
    bit closed;
    bit corrected;
    bit delivered;
    longint unsigned ready_at;
    bit trace;
    tline_t line;
    logic [`LFE_GHIST_PTR_W-1:0] end_hptr;  // history pointer after its surviving pairs
    int pushes;
    int calls;  // embedded calls
    int found_slot;  // call that a decode redirect found, -1 for none
    bit pair_first;
    bit pair_second;
    va_t pushed[$];  // return addresses of its embedded calls
  endclass

  // DUT PORTS
  logic clk = 1'b0;
  logic rst_n = 1'b0;  // held from time 0, so the first rising edge is in reset
  logic s_redirect_valid;
  logic [`LFE_RDR_KIND_W-1:0] s_redirect_kind;
  logic s_redirect_ftq_valid;
  idx_t s_redirect_ftq_idx;
  logic [`LFE_SLOT_W-1:0] s_redirect_slot;
  va_t s_redirect_pc;
  logic s_redirect_rvc;
  kind_t s_redirect_xfer;
  logic s_redirect_taken;
  va_t s_redirect_target;
  logic s_commit_valid;
  idx_t s_commit_ftq_idx;
  logic bpu_wr_valid;
  logic bpu_wr_ready;
  blk_t bpu_wr_blk;
  va_t bpu_wr_fall;
  logic fetch_valid;
  logic fetch_ready;
  idx_t fetch_idx;
  blk_t fetch_blk;
  logic pf_valid;
  idx_t pf_idx;
  blk_t pf_blk;
  logic dec_rdr_valid;
  idx_t dec_rdr_idx;
  logic [`LFE_SLOT_W-1:0] dec_rdr_slot;
  logic dec_rdr_at;
  va_t dec_rdr_pc;
  va_t dec_rdr_target;
  hoff_t dec_rdr_end_hoff;
  logic dec_rdr_taken;
  kind_t dec_rdr_kind;
  logic rep_valid;
  logic rep_none;
  logic rep_snap_valid;
  va_t rep_target;
  logic rep_train;
  blk_t rep_blk;
  logic [`LFE_GHIST_PTR_W-1:0] rep_hist_ptr;
  logic [`LFE_BLK_HCNT_W-1:0] rep_hist_cnt;
  logic [`LFE_BLK_HBITS_W-1:0] rep_hist_bits;
  logic [1:0] rep_ras_op;
  va_t rep_ras_addr;
  logic rep_tc_suppress;
  idx_t rep_idx;
  logic [`LFE_SLOT_W-1:0] rep_slot;
  logic rep_at;
  logic trn_valid;
  idx_t trn_idx;
  blk_t trn_blk;
  va_t trn_fall;
  logic tc_lk_valid;
  logic tc_lk_prio;
  va_t tc_lk_pc;
  logic tc_adv;
  logic [`LFE_TAGE_SLOTS-1:0] tc_pred;
  logic override_event;
  logic tc_hit;
  logic tc_partial;
  logic [`LFE_TC_WAY_W-1:0] tc_way;
  logic [`LFE_TC_SET_W-1:0] tc_set;
  logic [`LFE_TC_LEN_W-1:0] tc_len;
  logic [`LFE_TC_PATH_W-1:0] tc_path;
  logic [`LFE_XRECS*`LFE_XREC_W-1:0] tc_xrec;
  logic [`LFE_XRECS*`LFE_VA_W-1:0] tc_xret;
  kind_t tc_exit_kind;
  logic tc_exit_taken;
  va_t tc_exit_next;
  va_t tc_exit_fall;
  logic [3:0] tc_exit_end;
  logic s_commit_second;
  logic bpu_wr2_valid;
  logic bpu_wr2_ready;
  blk_t bpu_wr2_blk;
  va_t bpu_wr2_fall;
  logic fetch2_valid;
  logic fetch2_ready;
  idx_t fetch2_idx;
  blk_t fetch2_blk;
  logic trn2_valid;
  blk_t trn2_blk;
  va_t trn2_fall;
  logic pair_disable;
  logic tc_lkb_valid;
  va_t tc_lkb_pc;
  logic tc_advb;
  logic [`LFE_TAGE_SLOTS-1:0] tc_p1b_pred;
  logic tc_p1b_hit;
  logic tc_p1b_partial;
  logic [`LFE_TC_WAY_W-1:0] tc_p1b_way;
  logic [`LFE_TC_SET_W-1:0] tc_p1b_set;
  logic [`LFE_TC_LEN_W-1:0] tc_p1b_len;
  logic [`LFE_TC_PATH_W-1:0] tc_p1b_path;
  logic [`LFE_XRECS*`LFE_XREC_W-1:0] tc_p1b_xrec;
  logic [`LFE_XRECS*`LFE_VA_W-1:0] tc_p1b_xret;
  kind_t tc_p1b_exit_kind;
  logic tc_p1b_exit_taken;
  va_t tc_p1b_exit_next;
  va_t tc_p1b_exit_fall;
  logic [3:0] tc_p1b_exit_end;
  logic pair_event;
  logic p1b_override_event;
  logic lk_conflict_event;

  always #5 clk = ~clk;

  // two-ahead ports
  localparam bit Ftq2 = 1'b1;
  localparam bit Pairs = 1'b1;
  localparam bit TwoCommits = Ftq2;

  lfe_ftq u_ftq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_commit_second     (s_commit_second),
      .bpu_wr2_valid       (bpu_wr2_valid),
      .bpu_wr2_ready       (bpu_wr2_ready),
      .bpu_wr2_blk         (bpu_wr2_blk),
      .bpu_wr2_fall        (bpu_wr2_fall),
      .fetch2_valid        (fetch2_valid),
      .fetch2_ready        (fetch2_ready),
      .fetch2_idx          (fetch2_idx),
      .fetch2_blk          (fetch2_blk),
      .trn2_valid          (trn2_valid),
      .trn2_blk            (trn2_blk),
      .trn2_fall           (trn2_fall),
      .s_redirect_valid    (s_redirect_valid),
      .s_redirect_kind     (s_redirect_kind),
      .s_redirect_ftq_valid(s_redirect_ftq_valid),
      .s_redirect_ftq_idx  (s_redirect_ftq_idx),
      .s_redirect_slot     (s_redirect_slot),
      .s_redirect_pc       (s_redirect_pc),
      .s_redirect_rvc      (s_redirect_rvc),
      .s_redirect_xfer     (s_redirect_xfer),
      .s_redirect_taken    (s_redirect_taken),
      .s_redirect_target   (s_redirect_target),
      .s_commit_valid      (s_commit_valid),
      .s_commit_ftq_idx    (s_commit_ftq_idx),
      .bpu_wr_valid        (bpu_wr_valid),
      .bpu_wr_ready        (bpu_wr_ready),
      .bpu_wr_blk          (bpu_wr_blk),
      .bpu_wr_fall         (bpu_wr_fall),
      .bpu_wr_take         (1'b0),
      .fetch_valid         (fetch_valid),
      .fetch_ready         (fetch_ready),
      .fetch_idx           (fetch_idx),
      .fetch_blk           (fetch_blk),
      .pf_valid            (pf_valid),
      .pf_ready            (1'b0),
      .pf_idx              (pf_idx),
      .pf_blk              (pf_blk),
      .dec_rdr_valid       (dec_rdr_valid),
      .dec_rdr_idx         (dec_rdr_idx),
      .dec_rdr_slot        (dec_rdr_slot),
      .dec_rdr_at          (dec_rdr_at),
      .dec_rdr_pc          (dec_rdr_pc),
      .dec_rdr_target      (dec_rdr_target),
      .dec_rdr_end_hoff    (dec_rdr_end_hoff),
      .dec_rdr_taken       (dec_rdr_taken),
      .dec_rdr_kind        (dec_rdr_kind),
      .trc_rdr_valid       (1'b0),
      .trc_rdr_idx         ('0),
      .tc_chg_vec          ('0),
      .rep_valid           (rep_valid),
      .rep_none            (rep_none),
      .rep_snap_valid      (rep_snap_valid),
      .rep_target          (rep_target),
      .rep_train           (rep_train),
      .rep_blk             (rep_blk),
      .rep_hist_ptr        (rep_hist_ptr),
      .rep_hist_cnt        (rep_hist_cnt),
      .rep_hist_bits       (rep_hist_bits),
      .rep_ras_op          (rep_ras_op),
      .rep_ras_addr        (rep_ras_addr),
      .rep_tc_suppress     (rep_tc_suppress),
      .rep_idx             (rep_idx),
      .rep_slot            (rep_slot),
      .rep_at              (rep_at),
      .trn_valid           (trn_valid),
      .trn_blk             (trn_blk),
      .trn_fall            (trn_fall)
  );

  // training index, read inside the FTQ because no unit takes it
  assign trn_idx = u_ftq.trn_idx_reg;

  lfe_npc u_npc (
      .clk            (clk),
      .rst_n          (rst_n),
      .trn2_valid        (trn2_valid),
      .trn2_blk          (trn2_blk),
      .trn2_fall         (trn2_fall),
      .pair_disable      (pair_disable),
      .ftq_wr2_valid     (bpu_wr2_valid),
      .ftq_wr2_ready     (bpu_wr2_ready),
      .ftq_wr2_blk       (bpu_wr2_blk),
      .ftq_wr2_fall      (bpu_wr2_fall),
      .tc_lkb_valid      (tc_lkb_valid),
      .tc_lkb_pc         (tc_lkb_pc),
      .tc_advb           (tc_advb),
      .tc_p1b_pred       (tc_p1b_pred),
      .tc_p1b_hit        (tc_p1b_hit),
      .tc_p1b_partial    (tc_p1b_partial),
      .tc_p1b_way        (tc_p1b_way),
      .tc_p1b_set        (tc_p1b_set),
      .tc_p1b_len        (tc_p1b_len),
      .tc_p1b_path       (tc_p1b_path),
      .tc_p1b_xrec       (tc_p1b_xrec),
      .tc_p1b_xret       (tc_p1b_xret),
      .tc_p1b_exit_kind  (tc_p1b_exit_kind),
      .tc_p1b_exit_taken (tc_p1b_exit_taken),
      .tc_p1b_exit_next  (tc_p1b_exit_next),
      .tc_p1b_exit_fall  (tc_p1b_exit_fall),
      .tc_p1b_exit_end   (tc_p1b_exit_end),
      .pair_event        (pair_event),
      .p1b_override_event(p1b_override_event),
      .lk_conflict_event (lk_conflict_event),
      .rep_valid      (rep_valid),
      .rep_none       (rep_none),
      .rep_snap_valid (rep_snap_valid),
      .rep_target     (rep_target),
      .rep_train      (rep_train),
      .rep_blk        (rep_blk),
      .rep_hist_ptr   (rep_hist_ptr),
      .rep_hist_cnt   (rep_hist_cnt),
      .rep_hist_bits  (rep_hist_bits),
      .rep_ras_op     (rep_ras_op),
      .rep_ras_addr   (rep_ras_addr),
      .rep_tc_suppress(rep_tc_suppress),
      .ftq_wr_valid   (bpu_wr_valid),
      .ftq_wr_ready   (bpu_wr_ready),
      .ftq_wr_blk     (bpu_wr_blk),
      .ftq_wr_fall    (bpu_wr_fall),
      .trn_valid      (trn_valid),
      .trn_blk        (trn_blk),
      .trn_fall       (trn_fall),
      .tc_lk_valid    (tc_lk_valid),
      .tc_lk_prio     (tc_lk_prio),
      .tc_lk_pc       (tc_lk_pc),
      .tc_lk_ready    (1'b1),
      .tc_adv         (tc_adv),
      .tc_pred        (tc_pred),
      .tc_hit         (tc_hit),
      .tc_partial     (tc_partial),
      .tc_way         (tc_way),
      .tc_set         (tc_set),
      .tc_len         (tc_len),
      .tc_path        (tc_path),
      .tc_xrec        (tc_xrec),
      .tc_xret        (tc_xret),
      .tc_exit_kind   (tc_exit_kind),
      .tc_exit_taken  (tc_exit_taken),
      .tc_exit_next   (tc_exit_next),
      .tc_exit_fall   (tc_exit_fall),
      .tc_exit_end    (tc_exit_end),
      .override_event (override_event)
  );

  // OBSERVATION POINTS
  // newest history bits below the ring pointer, as the observation checker reads them
  function automatic logic [`LFE_GHIST_OBS_W-1:0] dut_newest();
    logic [`LFE_GHIST_OBS_W-1:0] bits;
    for (int i = 0; i < `LFE_GHIST_OBS_W; i++) begin
      bits[i] = u_npc.ghist_ring_reg[(u_npc.ghist_ptr_reg-`LFE_GHIST_PTR_W'(i+1))%`LFE_GHIST_LEN];
    end
    return bits;
  endfunction

  function automatic va_t dut_ras_top();
    return u_npc.u_ras.top_addr;
  endfunction

  function automatic int dut_ras_depth();
    return int'(u_npc.u_ras.top_depth);
  endfunction

  // TESTBENCH STATE
  test_cfg_t cfg;
  lfe_bpu_prog prog;
  string test_name;
  bit pairs_off;
  int unsigned seed;
  longint unsigned run_cycles;
  longint unsigned cycle;
  int errors;
  int unsigned failures[string];
  longint unsigned covered[string];
  bit in_reset;
  bit first_after_reset;
  longint unsigned next_reset;
  longint unsigned last_commit;

  // FTQ order
  longint unsigned bpu_seq;
  longint unsigned fetch_seq;
  longint unsigned commit_seq;
  entry_c ent[longint unsigned];
  bit trn_expected;
  idx_t trn_expected_idx;

  // speculative chain of written blocks
  lfe_bpu_state fe;
  bit chain_valid;
  va_t chain_start;
  bit chain_hptr_valid;
  logic [`LFE_GHIST_PTR_W-1:0] chain_hptr;
  logic [`LFE_GHIST_PTR_W-1:0] committed_hptr;
  logic [`LFE_FOLD_W-1:0] fold_seen[string];

  // fetch
  fetch_t fpipe[$];
  longint unsigned last_due;

  // back end
  bit started;
  longint unsigned first_redirect_at;
  lfe_bpu_state arch;
  lfe_bpu_state committed;
  redirect_t pending;
  bit wrong_path;
  bit cur_valid;
  longint unsigned cur_seq;
  longint unsigned retire_q[$];
  lfe_bpu_state pending_expect;

  // After or At that follows a back-end Branch at a transfer the BPU missed
  bit follow_valid;
  redirect_t follow;
  lfe_bpu_state follow_expect;
  bit hold_valid;  // the followed entry must not commit before the follow-up is sent
  longint unsigned hold_seq;
  int turns[string];  // After, At and none take turns at each kind, place and slot

  // registered back-end redirect, applied by the FTQ in the next cycle
  redirect_t rdr_reg;
  lfe_bpu_state rdr_expect;

  // repaired state to compare in the cycle after the repair
  bit check_valid;
  string check_name;
  lfe_bpu_state check_state;

  // learning figures
  longint unsigned warm_cycle;
  longint unsigned blocks_after_warm;
  longint unsigned mispredicted_after_warm;
  longint unsigned blocks_committed;
  longint unsigned overrides;
  longint unsigned writes;
  longint unsigned commit_write_cycles;
  longint unsigned spec_pushes;
  longint unsigned commit_stall_until;
  bit trace;
  longint unsigned trace_from;

  // trace-cache stand-in
  bit p0_known;
  va_t p0_pc;
  bit p1_known;
  va_t p1_pc;
  tsel_t sel_now;
  tline_t sel_line;
  lfe_bpu_state block_after;  // speculative state after the block just checked
  int block_pushes;
  int block_calls;
  va_t block_pushed[$];
  longint unsigned trace_writes;

  // second lookup of a pair, P0B and P1B
  bit p0b_known;
  va_t p0b_pc;
  bit p1b_known;
  va_t p1b_pc;
  tsel_t selb_now;
  tline_t selb_line;
  bit cut_valid;  // P1B was shown a miss for this start
  va_t cut_pc;

  // line allocation on first use, decided at each lookup
  bit used_start[va_t];
  bit p0_shown;
  bit p1_shown;
  bit p0b_shown;
  bit p1b_shown;

  // pairs, second commits and the pair bit
  bit commit2_now;
  bit trn2_expected;
  va_t trn_expected_start;
  va_t trn2_expected_start;
  longint unsigned pairs_written;
  longint unsigned p1b_overrides;
  longint unsigned lk_conflicts;
  longint unsigned double_writes;
  longint unsigned double_takes;
  longint unsigned double_commits;
  longint unsigned overrides_after_warm;
  longint unsigned p1b_overrides_after_warm;
  longint unsigned pair_changed_at;
  longint unsigned next_toggle;
  longint unsigned next_evict;
  va_t last_return[va_t];

  // indirect jumps on the correct path after warm-up
  longint unsigned indirect_seen;
  longint unsigned indirect_missed;
  longint unsigned trace_indirect_seen;
  longint unsigned trace_indirect_missed;
  va_t itt_context[string];
  string itt_sets[string][$];

  // back-end corrections after warm-up by instruction, and decode corrections
  int unsigned missed_at[string];
  longint unsigned decode_after_warm;

  // useful bits after reset
  bit useful_check;
  longint unsigned useful_blocks;

  // cycle inputs decided before the edge
  bit send_now;
  redirect_t send;
  bit commit_now;
  dec_t dec_now;
  fetch_t dec_block;
  op_t dec_ops[$];
  bit deliver_now;
  bit empty_commit;  // an entry that the redirect empties commits in the same cycle

  // HELPERS
  function automatic int rnd(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom_range(high - low, 0));
  endfunction

  function automatic bit chance(int per_mille);
    return rnd(0, 999) < per_mille;
  endfunction

  function automatic idx_t idx_of(longint unsigned seq);
    return idx_t'(seq % longint'(Depth));
  endfunction

  function automatic void reach(string name);
    if (covered.exists(name)) covered[name]++;
    else covered[name] = 1;
  endfunction

  function automatic void fail(string check, string what);
    errors++;
    if (failures.exists(check)) failures[check]++;
    else failures[check] = 1;
    if (failures[check] <= ReportedPerCheck) begin
      $display("ERROR cycle %0d %s: %s: %s", cycle, test_name, check, what);
    end
  endfunction

  function automatic void require(bit condition, string check, string what);
    if (!condition) fail(check, what);
  endfunction

  // PREDECODE MODEL
  // The real block of a fetched entry and the decode redirect when it differs from the
  // prediction, by the rules of the predecode check.
  function automatic void predecode(blk_t blk, output op_t ops[$], output dec_t d);
    va_t a = blk_start(blk);
    va_t w = window_of(a);
    va_t pc = a;
    int slot = 0;
    int e_pred = int'(blk_end(blk));
    bit taken = blk_taken(blk);
    kind_t kind = blk_kind(blk);
    va_t next = blk_next(blk);
    ops.delete();
    d = '{default: 0};
    forever begin
      instr_t ins = prog.at(pc);
      va_t end_addr = pc + va_t'(ins.len);
      int e = int'((end_addr - w) >> 1);
      op_t op;
      op.pc = pc;
      op.slot = slot;
      op.len = ins.len;
      op.kind = ins.kind;
      op.pred_taken = 1'b0;
      op.pred_target = end_addr;

      // straddle without a continuation
      if (e == 17 && e_pred != 17) begin
        d.valid = 1'b1;
        d.at = 1'b1;
        d.slot = slot;
        d.pc = pc;
        d.target = pc;
        d.end_hoff = 5'd17;
        d.taken = 1'b0;
        d.kind = `LFE_XFER_NONE;
        return;
      end

      // a jal always ends the block
      if (ins.kind == `LFE_XFER_JAL || ins.kind == `LFE_XFER_CALL) begin
        op.pred_taken  = 1'b1;
        op.pred_target = ins.target;
        ops.push_back(op);
        if (!(e_pred == e && taken && kind == ins.kind && next == ins.target)) begin
          d.valid = 1'b1;
          d.slot = slot;
          d.pc = pc;
          d.target = ins.target;
          d.end_hoff = hoff_t'(e);
          d.taken = 1'b1;
          d.kind = ins.kind;
        end
        return;
      end

      // the predicted exit, when the instruction ending there is a transfer of its kind
      if (e == e_pred && is_transfer(
              ins.kind
          ) && ins.kind == kind && (kind == `LFE_XFER_COND || taken)) begin
        if (kind == `LFE_XFER_COND && taken && next != ins.target) begin
          op.pred_taken = 1'b1;
          op.pred_target = ins.target;
          d.valid = 1'b1;
          d.slot = slot;
          d.pc = pc;
          d.target = ins.target;
          d.end_hoff = hoff_t'(e);
          d.taken = 1'b1;
          d.kind = kind;
        end else begin
          op.pred_taken  = taken;
          op.pred_target = taken ? next : end_addr;
        end
        ops.push_back(op);
        return;
      end

      // the end of the window
      if (e >= 16) begin
        ops.push_back(op);
        if (!(e_pred == e && !taken)) begin
          d.valid = 1'b1;
          d.slot = slot;
          d.pc = pc;
          d.target = end_addr;
          d.end_hoff = hoff_t'(e);
          d.taken = 1'b0;
          d.kind = ins.kind == `LFE_XFER_COND ? `LFE_XFER_COND : `LFE_XFER_NONE;
        end
        return;
      end

      ops.push_back(op);
      pc = end_addr;
      slot++;
    end
  endfunction

  // TRACE DELIVERY
  // The first TLEN micro-ops of the line. Each one but the last leads to the next along the
  // recorded path, and the last carries the block's exit.
  function automatic void trace_ops(blk_t blk, tline_t line, output op_t ops[$]);
    int len = int'(blk[`LFE_BLK_TLEN_LSB+:`LFE_TC_LEN_W]);
    ops.delete();
    for (int i = 0; i < len; i++) begin
      op_t op;
      instr_t ins = prog.at(line.pc[i]);
      op.pc = line.pc[i];
      op.slot = i;
      op.len = ins.len;
      op.kind = ins.kind;
      if (i < len - 1) begin
        op.pred_taken  = 1'b0;
        op.pred_target = line.pc[i+1];
        for (int r = 0; r < `LFE_XRECS; r++) begin
          logic [`LFE_XREC_W-1:0] rec = blk_xrec(blk, r);
          if (rec[`LFE_XREC_VALID_BIT] && int'(rec[`LFE_XREC_POS_LSB+:`LFE_XREC_POS_W]) == i)
            op.pred_taken = rec[`LFE_XREC_TAKEN_BIT];
        end
      end else begin
        op.pred_taken  = blk_taken(blk);
        op.pred_target = blk_taken(blk) ? blk_next(blk) : line.pc[i] + va_t'(ins.len);
      end
      ops.push_back(op);
    end
  endfunction

  // TAGE's useful bits read zero until training can have set one after reset.
  function automatic void check_useful(blk_t blk);
    logic [`LFE_TAGE_META_W-1:0] meta = blk[`LFE_BLK_META_LSB+`LFE_META_TAGE_LSB+:`LFE_TAGE_META_W];
    if (!useful_check) return;
    useful_blocks++;
    require(meta[21:16] == '0 && !meta[12], "useful bits after reset", $sformatf(
            "TAGE metadata %h with useful bits set before the first commit, block %s",
            meta,
            describe(
                blk
            )
            ));
  endfunction

  // WRITTEN BLOCK CHECKS
  function automatic void check_block(blk_t blk, va_t fall, bit from_b);
    if (chain_valid)
      require(blk_start(blk) == chain_start, "block start", $sformatf(
              "expected %h, block %s", chain_start, describe(blk)));
    if (chain_hptr_valid)
      require(blk_hptr(blk) == chain_hptr, "history pointer chain", $sformatf(
              "expected %0d, block %s", chain_hptr, describe(blk)));
    if (blk[`LFE_BLK_TRACE_BIT]) check_trace_block(blk, fall, from_b);
    else check_window_block(blk, fall);
  endfunction

  function automatic void window_after(blk_t blk, va_t fall);
    logic [1:0] op = ras_action(blk_kind(blk));
    block_after = fe.copy();
    block_calls = 0;
    block_pushes = 0;
    block_pushed.delete();
    if (blk_taken(blk)) begin
      if (op == RasPush || op == RasPopPush) block_pushes = 1;
      block_after.taken_transfer(blk_end_addr(blk), blk_next(blk));
      block_after.act(op, blk_end_addr(blk));
    end
  endfunction

  function automatic void check_window_block(blk_t blk, va_t fall);
    va_t a = blk_start(blk);
    va_t w = window_of(a);
    int offset = int'(a[4:1]);
    int e = int'(blk_end(blk));
    bit taken = blk_taken(blk);
    kind_t kind = blk_kind(blk);
    va_t end_addr = w + va_t'(2 * e);
    int last_pos = offset;
    int valid_count = 0;
    bit gap = 1'b0;
    bit exit_seen = 1'b0;
    string text = describe(blk);

    require(e >= 1 && e <= 17 && e > offset, "end after start", text);
    require(a[0] == 1'b0, "start alignment", text);
    if (!taken) begin
      require(blk_next(blk) == end_addr, "not-taken next", text);
      require(kind == `LFE_XFER_NONE || kind == `LFE_XFER_COND, "not-taken kind", text);
    end else begin
      require(kind != `LFE_XFER_NONE, "taken kind", text);
    end
    require(fall == end_addr, "fall-through", $sformatf("fall %h, block %s", fall, text));
    require(blk_hcnt(blk) == int'(taken), "pair count", text);
    if (taken) begin
      require(blk_hbits(blk) [1:0] == pair_of(end_addr, blk_next(blk)), "exit pair", text);
    end

    // transfer records, in program order
    for (int r = 0; r < `LFE_XRECS; r++) begin
      logic [`LFE_XREC_W-1:0] rec = blk_xrec(blk, r);
      int p = int'(rec[`LFE_XREC_POS_LSB+:`LFE_XREC_POS_W]);
      kind_t rkind = rec[`LFE_XREC_KIND_LSB+:`LFE_XFER_W];
      if (!rec[`LFE_XREC_VALID_BIT]) begin
        gap = 1'b1;
        continue;
      end
      valid_count++;
      require(!gap, "records packed", text);
      require(!exit_seen, "record after the exit", text);
      require(p > last_pos && p <= e, "record position", text);
      last_pos = p;
      if (rec[`LFE_XREC_TAKEN_BIT]) begin
        exit_seen = 1'b1;
        require(taken && p == e && rkind == kind, "exit record", text);
        require(rec[`LFE_XREC_HBITS_LSB+:2] == pair_of(end_addr, blk_next(blk)), "exit record pair",
                text);
      end else if (p == e) begin
        require(rkind == `LFE_XFER_COND && !taken, "not-taken exit record", text);
      end else begin
        require(rkind == `LFE_XFER_COND, "record kind", text);
      end
    end
    if (taken) require(exit_seen, "exit record", text);
    window_after(blk, fall);

    // returns take the stack top
    if (taken && (kind == `LFE_XFER_RET || kind == `LFE_XFER_CORET) && fe.depth > 0) begin
      reach("return predicted from the stack");
      require(blk_next(blk) == fe.top(), "return target", $sformatf(
              "stack top %h depth %0d, block %s", fe.top(), fe.depth, text));
    end

    check_fold(blk);
  endfunction

  // Folded histories are a function of the newest history bits.
  function automatic void check_fold(blk_t blk);
    string key = $sformatf("%h", fe.hist[FoldHistW-1:0]);
    if (fold_seen.exists(key)) begin
      if (fold_seen[key] != blk_fold(blk)) begin
        fail("fold snapshot", $sformatf(
             "same 256-bit history, fold %h earlier, %h now, block %s",
             fold_seen[key],
             blk_fold(
                 blk
             ),
             describe(
                 blk
             )
             ));
      end else begin
        reach("fold snapshot compared");
      end
    end else begin
      fold_seen[key] = blk_fold(blk);
    end
  endfunction

  // A trace block is the selection presented in P1, with the jalr exit's target and pair
  // from P1's own sources.
  function automatic void check_trace_block(blk_t blk, va_t fall, bit from_b);
    string text = describe(blk);
    tsel_t sel = from_b ? selb_now : sel_now;
    tline_t line = from_b ? selb_line : sel_line;
    bit known = from_b ? p1b_known : p1_known;
    va_t stage_pc = from_b ? p1b_pc : p1_pc;
    kind_t kind = blk_kind(blk);
    lfe_bpu_state after = fe.copy();
    int pairs = 0;
    logic [`LFE_BLK_HBITS_W-1:0] hbits = '0;
    int calls = 0;
    va_t last_push = '0;
    va_t pushed[$];

    if (!(sel.hit && known && sel.start == blk_start(blk))) begin
      fail("trace block without a hit", $sformatf(
           "%s start %h hit %0d, block %s", from_b ? "P1B" : "P1", stage_pc, sel.hit, text));
      window_after(blk, fall);
      return;
    end
    require(blk[`LFE_BLK_TSET_LSB+:`LFE_TC_SET_W] == line.set &&
                blk[`LFE_BLK_TWAY_LSB+:`LFE_TC_WAY_W] == line.way &&
                int'(blk[`LFE_BLK_TLEN_LSB+:`LFE_TC_LEN_W]) == sel.len &&
                blk[`LFE_BLK_TPATH_LSB+:`LFE_TC_PATH_W] == line.path &&
                blk[`LFE_BLK_TPARTIAL_BIT] == sel.partial, "trace line fields", $sformatf(
            "set %0d way %0d len %0d path %b partial %0d expected, block %s",
            line.set,
            line.way,
            sel.len,
            line.path,
            sel.partial,
            text
            ));
    require(kind == sel.exit_kind && blk_taken(blk) == sel.exit_taken, "trace exit", $sformatf(
            "kind %s taken %0d expected, block %s", kind_name(sel.exit_kind), sel.exit_taken, text));

    // records in slot order, with the actions they take
    for (int r = 0; r < `LFE_XRECS; r++) begin
      logic [`LFE_XREC_W-1:0] rec = blk_xrec(blk, r);
      logic [`LFE_XREC_W-1:0] want = sel.xrec[r*`LFE_XREC_W+:`LFE_XREC_W];
      bit is_exit = r == sel.records - 1 && sel.exit_kind != `LFE_XFER_NONE;
      if (r >= sel.records) begin
        require(!rec[`LFE_XREC_VALID_BIT], "trace records", text);
        continue;
      end
      if (is_exit && is_jalr_kind(sel.exit_kind)) begin
        want[`LFE_XREC_HBITS_LSB+:2] = pair_of(line.rec_fall[r], blk_next(blk));
      end
      require(rec == want, "trace records", $sformatf(
              "record %0d %h, expected %h, block %s", r, rec, want, text));
      if (sel.rec_taken[r]) begin
        hbits[2*pairs+:2] = want[`LFE_XREC_HBITS_LSB+:2];
        pairs++;
        after.hist = append(after.hist, want[`LFE_XREC_HBITS_LSB+:2]);
      end
      if (!is_exit && line.rec_kind[r] == `LFE_XFER_CALL) begin
        after.push(line.rec_fall[r]);
        last_push = line.rec_fall[r];
        pushed.push_back(line.rec_fall[r]);
        calls++;
      end
    end
    require(blk_hcnt(blk) == pairs && blk_hbits(blk) == hbits, "trace pairs", $sformatf(
            "%0d pairs %b expected, block %s", pairs, hbits, text));

    // exit target
    if (!is_jalr_kind(sel.exit_kind)) begin
      require(blk_next(blk) == sel.exit_next, "trace next", $sformatf(
              "next %h expected, block %s", sel.exit_next, text));
    end else if ((kind == `LFE_XFER_RET || kind == `LFE_XFER_CORET) && calls > 0) begin
      // A return after an embedded call takes the block's last push, which differs from the
      // stack top only at depth 63.
      reach("trace block returning to its own push");
      require(blk_next(blk) == last_push, "return target", $sformatf(
              "last embedded push %h, block %s", last_push, text));
    end else if ((kind == `LFE_XFER_RET || kind == `LFE_XFER_CORET) && after.depth > 0) begin
      reach("return predicted from the stack");
      require(blk_next(blk) == after.top(), "return target", $sformatf(
              "stack top %h depth %0d, block %s", after.top(), after.depth, text));
    end
    if (sel.exit_taken && (ras_action(kind) == RasPush || ras_action(kind) == RasPopPush)) begin
      require(fall == sel.exit_fall, "trace push address", $sformatf(
              "fall %h, expected %h, block %s", fall, sel.exit_fall, text));
    end
    if (sel.exit_taken) after.act(ras_action(kind), sel.exit_fall);
    block_after = after;
    block_calls = calls;
    block_pushed = pushed;
    block_pushes = calls + int'(sel.exit_taken && (ras_action(kind) == RasPush ||
                                                    ras_action(kind) == RasPopPush));
    reach($sformatf("trace block with %0d embedded calls", calls));
    if (sel.partial) begin
      for (int r = 0; r < line.records; r++) begin
        if (line.rec_kind[r] != `LFE_XFER_CALL) continue;
        if (sel.len - 1 < line.rec_slot[r]) reach("partial hit ending before an embedded call");
        else if (sel.len - 1 == line.rec_slot[r] + 1)
          reach("partial hit ending just after an embedded call");
        else reach("partial hit ending later than an embedded call");
      end
    end
    if (block_pushes == 3) reach("trace block with three pushes");
    check_fold(blk);
  endfunction

  // EXPECTED REPAIRS
  function automatic void set_check(string name, lfe_bpu_state state);
    check_valid = 1'b1;
    check_name = name;
    check_state = state.copy();
    fe = state.copy();
  endfunction

  function automatic void run_check();
    logic [`LFE_GHIST_OBS_W-1:0] seen = dut_newest();
    if (!check_valid) return;
    check_valid = 1'b0;
    reach({"checked ", check_name});
    if (seen != check_state.newest()) begin
      fail({"history after ", check_name}, $sformatf(
           "newest 64 bits %h, expected %h", seen, check_state.newest()));
    end
    if (dut_ras_depth() != check_state.depth || dut_ras_top() != check_state.top()) begin
      fail({"return stack after ", check_name}, $sformatf(
           "top %h depth %0d, expected top %h depth %0d",
           dut_ras_top(),
           dut_ras_depth(),
           check_state.top(),
           check_state.depth
           ));
    end
    if (check_state.depth >= 33) reach("repair with a chain deeper than 32");
    if (check_state.depth == 63) reach("repair at depth 63");
    if (check_state.top_overwritten()) reach("repair with a top overwritten by a deeper chain");
  endfunction

  function automatic int live_pushes();
    int count = 0;
    for (longint unsigned s = commit_seq; s < bpu_seq; s++) if (ent.exists(s)) count += ent[s].pushes;
    return count;
  endfunction

  function automatic string pair_place(entry_c e);
    return e.pair_second ? "a pair's second block" : "a pair's first block";
  endfunction

  // BACK END
  function automatic void close_entry(longint unsigned seq);
    if (!ent.exists(seq) || ent[seq].closed) return;
    ent[seq].closed = 1'b1;
    retire_q.push_back(seq);
  endfunction

  function automatic void decide(redirect_t r);
    pending = r;
    pending.valid = 1'b1;
    pending.due = cycle + longint'(rnd(cfg.resolve_min, cfg.resolve_max));
    pending_expect = arch.copy();
    wrong_path = 1'b1;
    if (ent.exists(r.seq)) ent[r.seq].final_state = arch.copy();
  endfunction

  function automatic string redirect_name(logic [`LFE_RDR_KIND_W-1:0] kind);
    case (kind)
      `LFE_RDR_AT: return "At";
      `LFE_RDR_AFTER: return "After";
      default: return "Branch";
    endcase
  endfunction

  function automatic int next_turn(string key, int choices);
    if (!turns.exists(key)) turns[key] = 0;
    turns[key]++;
    return (turns[key] - 1) % choices;
  endfunction

  // After (0), At (1) or neither (2) at a transfer. A redirect whose cover is still missing goes
  // first, and the seed only picks between two missing ones, so that each combination is reached
  // at its first chance rather than at a turn that the random path may never give it.
  function automatic int steer(string key, string after_goal, string at_goal);
    bit need_after = !covered.exists(after_goal);
    bit need_at = !covered.exists(at_goal);
    if (need_after && need_at) return rnd(0, 1);
    if (need_after) return 0;
    if (need_at) return 1;
    return next_turn(key, 3);
  endfunction

  // A call, return or co-routine ahead in the block that the BPU missed and the back end or
  // decode will find.
  function automatic bit missed_ahead(longint unsigned seq, op_t ops[$], int from);
    for (int j = from + 1; j < ops.size(); j++) begin
      if (ras_action(ops[j].kind) != RasNone &&
          (!ops[j].pred_taken || (ent.exists(seq) && ent[seq].found_slot == ops[j].slot)))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // An After at a call, return or co-routine executes it, so its return-stack action and its
  // history pair both hold. An At squashes it.
  function automatic void transfer_redirect(longint unsigned seq, op_t op, redirect_t r, bit after,
                                            string how);
    string place = ent.exists(seq) && ent[seq].trace ? "trace" : "window";
    bit taken;
    va_t next;
    instr_t ins;
    if (after) begin
      prog.execute(op.pc, arch, cfg.prog, taken, next, ins);
      if (taken) arch.taken_transfer(op.pc + va_t'(op.len), next);
      arch.act(ras_action(op.kind), op.pc + va_t'(op.len));
      r.kind   = `LFE_RDR_AFTER;
      r.taken  = taken;
      r.target = next;
    end else begin
      r.kind   = `LFE_RDR_AT;
      r.xfer   = `LFE_XFER_NONE;
      r.target = op.pc;
    end
    arch.next_pc = r.target;
    reach($sformatf("%s at %s %s in a %s block at slot %0d", redirect_name(r.kind), how,
                    kind_name(op.kind), place, op.slot));
    decide(r);
  endfunction

  function automatic void execute_ops(longint unsigned seq, op_t ops[$]);
    foreach (ops[i]) begin
      op_t op = ops[i];
      redirect_t r;
      bit taken;
      va_t next;
      instr_t ins;
      lfe_bpu_state prior;  // correct path before the micro-op
      bit keep_slot;
      if (!started || wrong_path) return;
      if (op.pc != arch.next_pc) begin
        fail("delivered stream", $sformatf(
             "micro-op at %h (entry %0d slot %0d), correct path expects %h",
             op.pc,
             seq,
             op.slot,
             arch.next_pc
             ));
        // resynchronise through a redirect that names nothing
        r = '{default: 0};
        r.none = 1'b1;
        pending = r;
        pending.valid = 1'b1;
        pending.due = cycle + 1;
        wrong_path = 1'b1;
        return;
      end
      if (cfg.lines_after_use) used_start[op.pc] = 1'b1;
      if (!cur_valid || cur_seq != seq) begin
        if (cur_valid) close_entry(cur_seq);
        cur_valid = 1'b1;
        cur_seq   = seq;
        if (ent.exists(seq) && ent[seq].pair_second) reach("pair's second block on the correct path");
      end

      r = '{default: 0};
      r.seq = seq;
      r.slot = op.slot;
      r.pc = op.pc;
      r.rvc = op.len == 2;
      r.xfer = op.kind;

      // A call that a decode redirect found, and one that the BPU predicted in a trace block,
      // take whichever of After and At is still missing, and then After, At or neither in turn,
      // so that the program moves on.
      if (ras_action(op.kind) != RasNone && (cfg.found_per_mille > 0 || cfg.xfer_per_mille > 0)) begin
        bit found = ent.exists(seq) && ent[seq].found_slot == op.slot;
        bit in_trace = ent.exists(seq) && ent[seq].trace;
        string place = in_trace ? "trace" : "window";
        string key = $sformatf("%s %s %0d", kind_name(op.kind), place, op.slot);
        string how = found ? "a found" : "a predicted";
        string goal = $sformatf("at %s %s in a %s block at slot %0d", how, kind_name(op.kind),
                                 place, op.slot);
        int choice = 2;
        if (found && chance(cfg.found_per_mille))
          choice = steer({"found ", key}, {"After ", goal}, {"At ", goal});
        else if (!found && in_trace && op.pred_taken && chance(cfg.xfer_per_mille))
          choice = steer({"predicted ", key}, {"After ", goal}, {"At ", goal});
        if (choice < 2) begin
          transfer_redirect(seq, op, r, choice == 0, how);
          return;
        end
      end

      // Random restarts wait until a missed transfer in the block has been found, or they
      // would move it off its slot.
      keep_slot = (cfg.found_per_mille > 0 || cfg.xfer_per_mille > 0) && missed_ahead(seq, ops, i);

      // an After or At at a slot of a pair's block whose repair has not been checked yet
      if (!keep_slot && cfg.pair_steer_per_mille > 0 && ent.exists(seq) &&
          (ent[seq].pair_first || ent[seq].pair_second)) begin
        string which = pair_place(ent[seq]);
        bit need_after = !covered.exists($sformatf("After repair at slot %0d of %s", op.slot, which));
        bit need_at = !covered.exists($sformatf("At repair at slot %0d of %s", op.slot, which));
        if ((need_after || need_at) && chance(cfg.pair_steer_per_mille)) begin
          bit after = need_after && (!need_at || rnd(0, 1) == 0);
          if (is_transfer(op.kind)) begin
            transfer_redirect(seq, op, r, after, "a steered");
            return;
          end
          if (!after) begin
            r.kind = `LFE_RDR_AT;
            r.xfer = `LFE_XFER_NONE;
            r.target = op.pc;
            arch.next_pc = r.target;
            decide(r);
            return;
          end
          prog.execute(op.pc, arch, cfg.prog, taken, next, ins);
          r.kind = `LFE_RDR_AFTER;
          r.target = next;
          arch.next_pc = next;
          decide(r);
          return;
        end
      end

      // exceptions, interrupts and replays squash the micro-op
      if (!keep_slot && (chance(
              cfg.at_per_mille
          ) || (op.slot >= 11 && chance(
              cfg.late_slot_per_mille
          )) || (op.kind == `LFE_XFER_RET && chance(
              cfg.at_ret_per_mille
          )))) begin
        r.kind = `LFE_RDR_AT;
        r.xfer = `LFE_XFER_NONE;
        if (rnd(0, 99) < cfg.handler_pct) begin
          r.target = prog.entry;
          arch.stack.delete();
        end else begin
          r.target = op.pc;
        end
        arch.next_pc = r.target;
        decide(r);
        return;
      end

      if (cfg.found_per_mille > 0) prior = arch.copy();
      prog.execute(op.pc, arch, cfg.prog, taken, next, ins);
      if (op.kind == `LFE_XFER_JALR || op.kind == `LFE_XFER_ICALL) count_indirect(seq, op, next);
      if (taken) arch.taken_transfer(op.pc + va_t'(op.len), next);
      arch.act(ras_action(op.kind), op.pc + va_t'(op.len));
      arch.next_pc = next;

      // a non-transfer may restart fetch after itself
      if (op.kind == `LFE_XFER_NONE && !op.pred_taken && !keep_slot && (chance(
              cfg.after_per_mille
          ) || (op.slot >= 11 && chance(
              cfg.late_slot_per_mille
          )))) begin
        r.kind = `LFE_RDR_AFTER;
        r.target = rnd(0, 99) < cfg.after_jump_pct ?
            prog.func_start[rnd(0, prog.func_start.size()-1)] : next;
        if (r.target != next) arch.stack.delete();
        arch.next_pc = r.target;
        decide(r);
        return;
      end

      if (taken != op.pred_taken || next != op.pred_target) begin
        if (cycle >= warm_cycle) begin
          string key = $sformatf("%h %s", op.pc, kind_name(op.kind));
          if (missed_at.exists(key)) missed_at[key]++;
          else missed_at[key] = 1;
        end
        r.kind   = `LFE_RDR_BRANCH;
        r.taken  = taken;
        r.target = next;
        if (ent.exists(seq)) ent[seq].corrected = 1'b1;
        decide(r);
        // The Branch finds a return, co-routine or indirect call, and an After or an At
        // follows while its cover is missing, then the three take turns.
        if (ras_action(op.kind) != RasNone && !op.pred_taken && cfg.found_per_mille > 0 &&
            chance(cfg.found_per_mille)) begin
          string goal = $sformatf("after a Branch at a found %s in a %s block at slot %0d",
                                   kind_name(op.kind),
                                   ent.exists(seq) && ent[seq].trace ? "trace" : "window", op.slot);
          int choice = steer($sformatf("Branch %s %0d", kind_name(op.kind), op.slot),
                             {"After ", goal}, {"At ", goal});
          bit after = choice == 0;
          if (choice < 2) begin
            follow = r;
            follow_expect = after ? arch.copy() : prior.copy();
            if (after) begin
              follow.kind = `LFE_RDR_AFTER;
            end else begin
              follow.kind = `LFE_RDR_AT;
              follow.xfer = `LFE_XFER_NONE;
              follow.taken = 1'b0;
              follow.target = op.pc;
            end
            follow_expect.next_pc = follow.target;
            follow_valid = 1'b1;
            hold_valid = 1'b1;
            hold_seq = seq;
            reach({redirect_name(follow.kind), " ", goal});
          end
        end
        return;
      end
    end
    if (cur_valid && cur_seq == seq && ent.exists(seq)) ent[seq].final_state = arch.copy();
  endfunction

  // The limit holds only when every context of the warm program has an ITT entry of its own,
  // so a fifth context in one four-way set is a fault of the stimulus.
  function automatic void check_itt_entry(va_t a, logic [31:0] hist, va_t target);
    logic [9:0] fi = '0;
    logic [8:0] fa = '0;
    logic [7:0] fb = '0;
    logic [19:0] address = {a[21:6], a[4:1]};
    logic [17:0] folds;
    logic [5:0] set;
    logic [13:0] tag;
    string place;
    string owner;
    for (int i = 0; i < 32; i++) begin
      fi[i%10] ^= hist[i];
      fa[i%9]  ^= hist[i];
      fb[i%8]  ^= hist[i];
    end
    folds = {fa, fb, 1'b0};
    set = address[5:0] ^ address[11:6] ^ address[17:12] ^ {4'b0, address[19:18]} ^ fi[5:0] ^
        {2'b0, fi[9:6]};
    tag = a[35:22] ^ {10'b0, a[39:36]} ^ folds[13:0] ^ {10'b0, folds[17:14]} ^
        {3'b0, a[12:6], a[4:1]};
    place = $sformatf("bank %0d set %0d", a[5], set);
    owner = $sformatf("tag %h target %h", tag, target);
    foreach (itt_sets[place][i]) if (itt_sets[place][i] == owner) return;
    itt_sets[place].push_back(owner);
    if (itt_sets[place].size() > 4) begin
      string held = "";
      foreach (itt_sets[place][i]) held = {held, i == 0 ? "" : ", ", itt_sets[place][i]};
      fail("stimulus", $sformatf("ITT %s holds %s (block %h history %h)", place, held, a, hist));
    end
  endfunction

  // An indirect jump's prediction is the next PC of its block as written, so a jump that is
  // not its block's predicted exit counts as missed.
  function automatic void count_indirect(longint unsigned seq, op_t op, va_t next);
    bit missed = !op.pred_taken || op.pred_target != next;
    bit in_trace = ent.exists(seq) && ent[seq].trace;
    if (cfg.indirect_limit >= 0 && ent.exists(seq) && op.pred_taken) begin
      // every block start and history that ends in the jump must name one target
      string key = $sformatf("%h %h", blk_start(ent[seq].blk), ent[seq].start.hist[31:0]);
      if (itt_context.exists(key) && itt_context[key] != next) begin
        fail("stimulus", $sformatf(
             "block %h with history %h jumps to %h and to %h",
             blk_start(ent[seq].blk),
             ent[seq].start.hist[31:0],
             itt_context[key],
             next
             ));
      end
      itt_context[key] = next;
      if (cycle >= warm_cycle) check_itt_entry(blk_start(ent[seq].blk), ent[seq].start.hist[31:0], next);
    end
    if (op.pred_taken) reach(in_trace ? "indirect exit of a trace block" : "indirect exit of a window block");
    if (cycle < warm_cycle) return;
    indirect_seen++;
    if (missed) indirect_missed++;
    if (in_trace && op.slot == ent[seq].line.len - 1) begin
      trace_indirect_seen++;
      if (missed) trace_indirect_missed++;
    end
  endfunction

  // History pointer after a redirect at a slot. In a trace block the taken records before the
  // slot keep their pairs, and in a window block only the exit can be taken.
  function automatic logic [`LFE_GHIST_PTR_W-1:0] hptr_after(blk_t blk, int slot, bit taken);
    int pairs = int'(taken);
    if (blk[`LFE_BLK_TRACE_BIT]) begin
      for (int r = 0; r < `LFE_XRECS; r++) begin
        logic [`LFE_XREC_W-1:0] rec = blk_xrec(blk, r);
        if (rec[`LFE_XREC_VALID_BIT] && rec[`LFE_XREC_TAKEN_BIT] &&
            int'(rec[`LFE_XREC_POS_LSB+:`LFE_XREC_POS_W]) < slot)
          pairs++;
      end
    end
    return blk_hptr(blk) + `LFE_GHIST_PTR_W'(2 * pairs);
  endfunction

  // INPUT DECISIONS
  function automatic void decide_inputs();
    send_now = 1'b0;
    commit_now = 1'b0;
    dec_now = '{default: 0};
    deliver_now = 1'b0;
    empty_commit = 1'b0;

    // redirect
    if (!started) begin
      if (cycle >= first_redirect_at) begin
        send_now = 1'b1;
        send = '{default: 0};
        send.none = 1'b1;
      end
    end else if (pending.valid && cycle >= pending.due) begin
      send_now = 1'b1;
      send = pending;
    end else if (!pending.valid && !cfg.none_with_two_commits && rnd(0, 9999) < cfg.none_per_10k) begin
      send_now = 1'b1;
      send = '{default: 0};
      send.none = 1'b1;
    end

    // the named entry closes with the redirect, and may commit in the same cycle with its
    // corrected exit
    if (send_now && !send.none && ent.exists(send.seq)) begin
      ent[send.seq].taken_final = send.kind != `LFE_RDR_AT && send.taken;
      ent[send.seq].end_hptr = hptr_after(ent[send.seq].blk, send.slot, send.kind != `LFE_RDR_AT && send.taken);
      if (send.kind == `LFE_RDR_AT && send.slot == 0) begin
        // an At after a Branch at the same micro-op removes the entry that the Branch closed
        if (ent[send.seq].closed && retire_q.size() > 0 && retire_q[$] == send.seq) begin
          void'(retire_q.pop_back());
          ent[send.seq].closed = 1'b0;
        end
        if (send.seq == commit_seq && retire_q.size() == 0 && rnd(
                0, 99
            ) < cfg.same_cycle_commit_pct && cycle >= ent[send.seq].ready_at) begin
          retire_q.push_back(send.seq);
          ent[send.seq].closed = 1'b1;
          empty_commit = 1'b1;
          reach("At at slot 0 committed in the same cycle");
        end
      end else begin
        close_entry(send.seq);
      end
    end

    // commit
    if (rnd(0, 9999) < cfg.commit_stall_per_10k) begin
      commit_stall_until = cycle + longint'(rnd(cfg.commit_stall_min, cfg.commit_stall_max));
    end
    if (started && retire_q.size() > 0) begin
      longint unsigned head = retire_q[0];
      if (head != commit_seq) begin
        fail("model", $sformatf(
             "oldest finished entry %0d, oldest uncommitted %0d", head, commit_seq));
        void'(retire_q.pop_front());
      end else if (empty_commit || (!(hold_valid && head == hold_seq) &&
                                    cycle >= ent[head].ready_at && cycle >= commit_stall_until &&
                                    rnd(
              0, 99
          ) < cfg.commit_pct)) begin
        if (send_now && !send.none && send.seq == head)
          reach("commit of the entry being redirected");
        if (send_now && send.none) reach("commit with a redirect naming nothing");
        commit_now = 1'b1;
      end
    end
    commit2_now = 1'b0;
    if (TwoCommits && commit_now && !empty_commit && retire_q.size() > 1) begin
      longint unsigned second = retire_q[1];
      if (second == commit_seq + 1 && !(hold_valid && second == hold_seq) &&
          cycle >= ent[second].ready_at && rnd(0, 99) < cfg.commit2_pct) begin
        commit2_now = 1'b1;
        if (send_now && send.none) reach("redirect naming nothing with two commits");
        if (send_now && !send.none && send.seq == second)
          reach("commit of the second entry while it is redirected");
      end
    end

    if (cfg.none_with_two_commits && started && commit2_now && !send_now && !pending.valid &&
        rnd(0, 9999) < cfg.none_per_10k) begin
      send_now = 1'b1;
      send = '{default: 0};
      send.none = 1'b1;
      reach("redirect naming nothing with two commits");
    end

    // a redirect naming nothing restarts after the committed path
    if (send_now && send.none) begin
      if (!started) send.target = prog.entry;
      else if (commit2_now && ent[commit_seq+1].final_state != null)
        send.target = ent[commit_seq+1].final_state.next_pc;
      else if (commit_now && ent[commit_seq].final_state != null)
        send.target = ent[commit_seq].final_state.next_pc;
      else send.target = committed.next_pc;
    end

    // predecode of the oldest fetched block
    if (started && fpipe.size() > 0 && cycle >= fpipe[0].due) begin
      if (ent.exists(fpipe[0].seq) && ent[fpipe[0].seq].trace) begin
        trace_ops(fpipe[0].blk, ent[fpipe[0].seq].line, dec_ops);
        dec_now.valid = 1'b0;
      end else begin
        predecode(fpipe[0].blk, dec_ops, dec_now);
      end
      dec_block = fpipe[0];
      if (send_now && dec_now.valid && rnd(0, 99) >= cfg.decode_with_redirect_pct) begin
        dec_now.valid = 1'b0;
      end
      deliver_now = !send_now;
      if (send_now && dec_now.valid) reach("decode redirect in the cycle of a back-end redirect");
    end
  endfunction

  function automatic void drive_inputs();
    s_redirect_valid = send_now;
    s_redirect_kind = send.kind;
    s_redirect_ftq_valid = send_now && !send.none;
    s_redirect_ftq_idx = idx_of(send.seq);
    s_redirect_slot = `LFE_SLOT_W'(send.slot);
    s_redirect_pc = send.pc;
    s_redirect_rvc = send.rvc;
    s_redirect_xfer = send.xfer;
    s_redirect_taken = send.taken;
    s_redirect_target = send.target;
    s_commit_valid = commit_now;
    s_commit_ftq_idx = idx_of(commit_seq);
    s_commit_second = commit2_now;
    dec_rdr_valid = dec_now.valid;
    dec_rdr_idx = idx_of(dec_block.seq);
    dec_rdr_slot = `LFE_SLOT_W'(dec_now.slot);
    dec_rdr_at = dec_now.at;
    dec_rdr_pc = dec_now.pc;
    dec_rdr_target = dec_now.target;
    dec_rdr_end_hoff = dec_now.end_hoff;
    dec_rdr_taken = dec_now.taken;
    dec_rdr_kind = dec_now.kind;
    fetch_ready = started && fpipe.size() < FetchInFlight && rnd(0, 99) < cfg.fetch_ready_pct;
    fetch2_ready = fetch_ready && fpipe.size() + 1 < FetchInFlight && bpu_seq - fetch_seq >= 2 &&
        ent.exists(fetch_seq) && ent.exists(fetch_seq + 1) && ent[fetch_seq].trace &&
        ent[fetch_seq+1].trace && rnd(0, 99) < cfg.fetch2_pct;
    pair_disable = cfg.pair_disable;
    drive_trace_cache();
  endfunction

  // A line is allocated when its start is first fetched on the correct path. Whether it is
  // there is fixed at the lookup, so the selection stays put while the block waits in P1.
  function automatic bit line_shown(va_t start);
    return !cfg.lines_after_use || used_start.exists(start);
  endfunction

  // The stand-in presents the stored line of the block in P1, selected by TAGE's predictions.
  function automatic void drive_trace_cache();
    sel_now  = '{default: 0};
    sel_line = '{default: 0};
    if (cfg.prog.line_pct > 0 && p1_known && p1_shown && prog.line_at(p1_pc, sel_line)) begin
      sel_now = select_line(sel_line, tc_pred);
    end
    tc_hit = sel_now.hit;
    tc_partial = sel_now.partial;
    tc_way = sel_line.way;
    tc_set = sel_line.set;
    tc_len = `LFE_TC_LEN_W'(sel_now.len);
    tc_path = sel_line.path;
    tc_xrec = sel_now.xrec;
    tc_xret = sel_now.xret;
    tc_exit_kind = sel_now.exit_kind;
    tc_exit_taken = sel_now.exit_taken;
    tc_exit_next = sel_now.exit_next;
    tc_exit_fall = sel_now.exit_fall;
    tc_exit_end = sel_now.exit_end;

    // second tag copy, the same lines
    selb_now  = '{default: 0};
    selb_line = '{default: 0};
    if (cfg.prog.line_pct > 0 && p1b_known && p1b_shown && prog.line_at(p1b_pc, selb_line)) begin
      selb_now = select_line(selb_line, tc_p1b_pred);
    end
    tc_p1b_hit = selb_now.hit;
    tc_p1b_partial = selb_now.partial;
    tc_p1b_way = selb_line.way;
    tc_p1b_set = selb_line.set;
    tc_p1b_len = `LFE_TC_LEN_W'(selb_now.len);
    tc_p1b_path = selb_line.path;
    tc_p1b_xrec = selb_now.xrec;
    tc_p1b_xret = selb_now.xret;
    tc_p1b_exit_kind = selb_now.exit_kind;
    tc_p1b_exit_taken = selb_now.exit_taken;
    tc_p1b_exit_next = selb_now.exit_next;
    tc_p1b_exit_fall = selb_now.exit_fall;
    tc_p1b_exit_end = selb_now.exit_end;
  endfunction

  function automatic void junk_inputs();
    s_redirect_valid = rnd(0, 1) != 0;
    s_redirect_kind = `LFE_RDR_KIND_W'($urandom);
    s_redirect_ftq_valid = rnd(0, 1) != 0;
    s_redirect_ftq_idx = idx_t'(rnd(0, Depth - 1));
    s_redirect_slot = `LFE_SLOT_W'($urandom);
    s_redirect_pc = {$urandom, $urandom};
    s_redirect_rvc = rnd(0, 1) != 0;
    s_redirect_xfer = kind_t'($urandom);
    s_redirect_taken = rnd(0, 1) != 0;
    s_redirect_target = {$urandom, $urandom};
    s_commit_valid = rnd(0, 1) != 0;
    s_commit_ftq_idx = idx_t'(rnd(0, Depth - 1));
    dec_rdr_valid = rnd(0, 1) != 0;
    dec_rdr_idx = idx_t'(rnd(0, Depth - 1));
    dec_rdr_slot = `LFE_SLOT_W'($urandom);
    dec_rdr_at = rnd(0, 1) != 0;
    dec_rdr_pc = {$urandom, $urandom};
    dec_rdr_target = {$urandom, $urandom};
    dec_rdr_end_hoff = hoff_t'($urandom);
    dec_rdr_taken = rnd(0, 1) != 0;
    dec_rdr_kind = kind_t'($urandom);
    fetch_ready = rnd(0, 1) != 0;
    s_commit_second = rnd(0, 1) != 0;
    fetch2_ready = fetch_ready && rnd(0, 1) != 0;
    pair_disable = cfg.pair_disable;
    p1_known = 1'b0;
    p1b_known = 1'b0;
    drive_trace_cache();
  endfunction

  // MODEL RESET
  function automatic void reset_models();
    bpu_seq = 0;
    fetch_seq = 0;
    commit_seq = 0;
    ent.delete();
    trn_expected = 1'b0;
    fe.clear();
    spec_pushes = 0;
    chain_valid = 1'b0;
    chain_hptr_valid = 1'b0;
    committed_hptr = '0;
    fpipe.delete();
    last_due = 0;
    started  = 1'b0;
    arch.clear();
    committed.clear();
    pending = '{default: 0};
    wrong_path = 1'b0;
    cur_valid = 1'b0;
    retire_q.delete();
    rdr_reg = '{default: 0};
    follow_valid = 1'b0;
    hold_valid = 1'b0;
    check_valid = 1'b0;
    p0_known = 1'b0;
    p1_known = 1'b0;
    p0b_known = 1'b0;
    p1b_known = 1'b0;
    cut_valid = 1'b0;
    used_start.delete();
    commit2_now = 1'b0;
    trn2_expected = 1'b0;
    useful_check = 1'b1;
  endfunction

  // ONE CYCLE
  // Inputs change at the falling edge, outputs are sampled just after, and the models take
  // the step of the next rising edge.
  task automatic run_cycle(input bit reset_now);
    @(negedge clk);
    rst_n = !reset_now;
    if (reset_now) begin
      junk_inputs();
      #1;
      // Unit ports have no reset rule of their own, so these are only counted. The inputs
      // driven in reset must leave no trace, which the cycles after reset show.
      if (rep_valid) reach("reset: rep_valid high");
      if (trn_valid) reach("reset: trn_valid high");
      if (fetch_valid) reach("reset: fetch_valid high");
      if (bpu_wr_ready) reach("reset: bpu_wr_ready high");
      if (trn2_valid) reach("reset: trn2_valid high");
      if (fetch2_valid) reach("reset: fetch2_valid high");
      reset_models();
      in_reset = 1'b1;
      first_redirect_at = cycle + 1 + longint'(rnd(0, cfg.first_delay_max));
      last_commit = cycle;
      cycle++;
      return;
    end
    if (in_reset) begin
      first_after_reset = 1'b1;
      in_reset = 1'b0;
    end
    decide_inputs();
    drive_inputs();
    #1;
    cycle_checks();
    edge_updates();
    first_after_reset = 1'b0;
    cycle++;
  endtask

  function automatic void cycle_checks();
    bit rep_expected = rdr_reg.valid || dec_now.valid;
    longint unsigned count = bpu_seq - commit_seq;

    run_check();

    require(rep_valid == rep_expected, "repair valid", $sformatf(
            "rep_valid %0d, expected %0d", rep_valid, rep_expected));
    require(bpu_wr_ready == (count != longint'(Depth) && !rep_valid), "write ready", $sformatf(
            "bpu_wr_ready %0d with %0d entries, rep_valid %0d", bpu_wr_ready, count, rep_valid));
    if (Ftq2) begin
      require(bpu_wr2_ready == (count + 2 <= longint'(Depth) && !rep_valid), "second write ready",
              $sformatf("bpu_wr2_ready %0d with %0d entries, rep_valid %0d", bpu_wr2_ready, count,
                        rep_valid));
      require(!bpu_wr2_valid || bpu_wr_valid, "second write alone", "bpu_wr2_valid without bpu_wr_valid");
      require(!pair_event || (bpu_wr_valid && bpu_wr_ready), "pair event without a write",
              "pair_event high with no block written");
      require(!p1b_override_event || !(bpu_wr2_valid && bpu_wr2_ready), "P1B override keeps a younger block",
              "p1b_override_event with a second block written");
      if (cfg.pair_disable && cycle >= pair_changed_at + 2) begin
        require(!tc_lkb_valid, "pair with pairs disabled", $sformatf(
                "second lookup of %h, pair_disable high since cycle %0d", tc_lkb_pc, pair_changed_at));
      end
    end
    if (!rep_valid) begin
      require(fetch_valid == (fetch_seq != bpu_seq), "fetch valid", $sformatf(
              "fetch_valid %0d, %0d unfetched", fetch_valid, bpu_seq - fetch_seq));
      if (fetch_valid && fetch_seq != bpu_seq) begin
        require(fetch_idx == idx_of(fetch_seq), "fetch order", $sformatf(
                "fetch_idx %0d, expected %0d", fetch_idx, idx_of(fetch_seq)));
        if (Ftq2) begin
          require(fetch2_valid == (bpu_seq - fetch_seq >= 2), "second fetch valid", $sformatf(
                  "fetch2_valid %0d, %0d unfetched", fetch2_valid, bpu_seq - fetch_seq));
        end
        if (fetch2_valid && bpu_seq - fetch_seq >= 2) begin
          require(fetch2_idx == idx_of(fetch_seq + 1), "second fetch order", $sformatf(
                  "fetch2_idx %0d, expected %0d", fetch2_idx, idx_of(fetch_seq + 1)));
          if (ent.exists(fetch_seq + 1)) begin
            require(fetch2_blk == ent[fetch_seq+1].blk, "second fetch block", $sformatf(
                    "entry %0d read %s, written %s", fetch_seq + 1, describe(fetch2_blk),
                    describe(ent[fetch_seq+1].blk)));
          end
        end
        if (ent.exists(fetch_seq)) begin
          require(fetch_blk == ent[fetch_seq].blk, "fetch block", $sformatf(
                  "entry %0d read %s, written %s",
                  fetch_seq,
                  describe(
                      fetch_blk
                  ),
                  describe(
                      ent[fetch_seq].blk
                  )
                  ));
        end
      end
    end
    require(trn_valid == trn_expected, "training read-out", $sformatf(
            "trn_valid %0d, expected %0d", trn_valid, trn_expected));
    if (trn_valid && trn_expected) begin
      require(trn_idx == trn_expected_idx, "training order", $sformatf(
              "trn_idx %0d, expected %0d", trn_idx, trn_expected_idx));
      require(blk_start(trn_blk) == trn_expected_start, "training block", $sformatf(
              "trn_blk starts at %h, committed entry at %h", blk_start(trn_blk), trn_expected_start));
    end
    require(trn2_valid == trn2_expected, "second training read-out", $sformatf(
            "trn2_valid %0d, expected %0d", trn2_valid, trn2_expected));
    if (trn2_valid && trn2_expected) begin
      require(blk_start(trn2_blk) == trn2_expected_start, "second training block", $sformatf(
              "trn2_blk starts at %h, second committed entry at %h", blk_start(trn2_blk),
              trn2_expected_start));
    end
    if (!started) require(!bpu_wr_valid, "idle before the first redirect", "P1 wrote a block");

    // P1B was shown a miss, so the pair must be cut after its first block
    if (Pairs && p1b_known && cfg.prog.line_pct > 0 && !selb_now.hit) begin
      cut_valid = 1'b1;
      cut_pc = p1b_pc;
    end
    if (pair_event) pairs_written++;
    if (p1b_override_event) begin
      p1b_overrides++;
      if (cycle >= warm_cycle) p1b_overrides_after_warm++;
      reach("P1B override");
    end
    if (lk_conflict_event) lk_conflicts++;
    if (override_event && cycle >= warm_cycle) overrides_after_warm++;
    if (count == longint'(Depth)) reach("FTQ full");
    if (override_event) overrides++;
  endfunction

  function automatic void trace_cycle();
    string line = $sformatf("cycle %0d", cycle);
    if (send_now) begin
      line = {
        line,
        $sformatf(
            " | redirect %s entry %0d slot %0d pc %h taken %0d target %h",
            send.none ? "none" : (send.kind == `LFE_RDR_AT ? "At" :
                                  (send.kind == `LFE_RDR_AFTER ? "After" : "Branch")),
            send.seq,
            send.slot,
            send.pc,
            send.taken,
            send.target
        )
      };
    end
    if (dec_now.valid) begin
      line = {
        line,
        $sformatf(
            " | decode entry %0d at %0d slot %0d end %0d taken %0d %s target %h",
            dec_block.seq,
            dec_now.at,
            dec_now.slot,
            dec_now.end_hoff,
            dec_now.taken,
            kind_name(
                dec_now.kind
            ),
            dec_now.target
        )
      };
    end
    if (rep_valid) begin
      line = {
        line,
        $sformatf(
            " | rep none %0d idx %0d ptr %0d cnt %0d bits %b ras %0d target %h",
            rep_none,
            rep_idx,
            rep_hist_ptr,
            rep_hist_cnt,
            rep_hist_bits,
            rep_ras_op,
            rep_target
        )
      };
    end
    if (commit_now) line = {line, $sformatf(" | commit %0d", commit_seq)};
    if (bpu_wr_valid && bpu_wr_ready) begin
      line = {line, $sformatf(" | write %0d %s", bpu_seq, describe(bpu_wr_blk))};
    end
    if (fetch_valid && fetch_ready && !rep_valid)
      line = {line, $sformatf(" | take %0d", fetch_seq)};
    if (override_event) line = {line, " | override"};
    line = {
      line,
      $sformatf(" | ring ptr %0d ras %h/%0d", u_npc.ghist_ptr_reg, dut_ras_top(), dut_ras_depth())
    };
    $display("%s", line);
  endfunction

  // A written block joins the speculative chain.
  function automatic void write_block(blk_t blk, va_t fall, bit from_b);
    entry_c e = new();
    check_block(blk, fall, from_b);
    e.seq = bpu_seq;
    e.blk = blk;
    e.start = fe.copy();
    e.taken_final = blk_taken(blk);
    e.final_state = null;
    e.trace = blk[`LFE_BLK_TRACE_BIT];
    e.end_hptr = blk_hptr(blk) + `LFE_GHIST_PTR_W'(2 * blk_hcnt(blk));
    e.line = from_b ? selb_line : sel_line;
    e.pushes = block_pushes;
    e.calls = block_calls;
    e.pushed = block_pushed;
    e.found_slot = -1;
    if (from_b) note_pair(e);
    if (cut_valid) begin
      if (!from_b && blk_start(blk) == cut_pc && ent.exists(bpu_seq - 1) && ent[bpu_seq-1].trace &&
          blk_next(ent[bpu_seq-1].blk) == cut_pc)
        reach("pair cut after its first block at a P1B trace miss");
      cut_valid = 1'b0;
    end
    note_return(e);
    ent[bpu_seq] = e;
    spec_pushes += block_pushes;
    fe = block_after;
    if (e.trace) trace_writes++;
    check_useful(blk);
    chain_valid = 1'b1;
    chain_start = blk_next(blk);
    chain_hptr = blk_hptr(blk) + `LFE_GHIST_PTR_W'(2 * blk_hcnt(blk));
    chain_hptr_valid = 1'b1;
    writes++;
    bpu_seq++;
  endfunction

  // The second block of a pair follows a trace block with no return-stack action.
  function automatic void note_pair(entry_c e);
    entry_c first;
    kind_t kind;
    e.pair_second = 1'b1;
    reach("pair written");
    if (!ent.exists(bpu_seq - 1)) begin
      fail("pair rule", $sformatf("second block %s has no first block", describe(e.blk)));
      return;
    end
    first = ent[bpu_seq-1];
    first.pair_first = 1'b1;
    kind = blk_kind(first.blk);
    require(first.trace && first.calls == 0 && !(blk_taken(first.blk) && ras_action(kind) != RasNone),
            "pair rule", $sformatf("first block %s, second %s", describe(first.blk), describe(e.blk)));
    if (blk_start(first.blk) == blk_start(e.blk)) reach("pair of a line with itself");
    if (e.calls > 0) reach("pair whose second block has embedded calls");
    if (e.calls > 1) reach("pair whose second block has two embedded calls");
    if (covered.exists("pairs turned on")) reach("pair written after pairs were turned on again");
  endfunction

  // Returns that go to another site than before, and to an address that a pair's second
  // block pushed one or two blocks earlier.
  function automatic void note_return(entry_c e);
    kind_t kind = blk_kind(e.blk);
    va_t pc = blk_end_addr(e.blk);
    if (!(blk_taken(e.blk) && (kind == `LFE_XFER_RET || kind == `LFE_XFER_CORET))) return;
    if (last_return.exists(pc) && last_return[pc] != blk_next(e.blk))
      reach("return to another site than the one before");
    last_return[pc] = blk_next(e.blk);
    for (longint unsigned back = 1; back <= 2 && back <= bpu_seq; back++) begin
      if (!ent.exists(bpu_seq - back) || !ent[bpu_seq-back].pair_second) continue;
      foreach (ent[bpu_seq-back].pushed[i]) begin
        if (ent[bpu_seq-back].pushed[i] == blk_next(e.blk))
          reach("return to an address that a pair's second block pushed");
      end
    end
  endfunction

  function automatic void edge_updates();
    bit writes_now = bpu_wr_valid && bpu_wr_ready;
    bit writes2_now = writes_now && bpu_wr2_valid && bpu_wr2_ready;
    bit take_now = fetch_valid && fetch_ready && !rep_valid;
    bit take2_now = take_now && fetch2_valid && fetch2_ready;
    op_t ops[$];

    if (trace && cycle >= trace_from) trace_cycle();

    // P0 and P1 of the trace lookup
    if (tc_adv) begin
      p1_known = p0_known;
      p1_pc = p0_pc;
      p1_shown = p0_shown;
    end
    if (tc_lk_valid) begin
      p0_known = 1'b1;
      p0_pc = tc_lk_pc;
      p0_shown = line_shown(tc_lk_pc);
    end
    if (tc_advb) begin
      p1b_known = p0b_known;
      p1b_pc = p0b_pc;
      p1b_shown = p0b_shown;
      p0b_known = 1'b0;
    end
    if (tc_lkb_valid) begin
      p0b_known = 1'b1;
      p0b_pc = tc_lkb_pc;
      p0b_shown = line_shown(tc_lkb_pc);
    end

    // COMMIT
    trn_expected = commit_now;
    trn_expected_idx = idx_of(commit_seq);
    trn2_expected = commit2_now;
    if (commit_now) begin
      if (commit2_now) begin
        double_commits++;
        reach("two entries committed in one cycle");
        if (writes2_now) reach("two commits and two writes in one cycle");
      end
      if (writes_now) commit_write_cycles++;
      for (int n = 0; n < (commit2_now ? 2 : 1); n++) begin
        entry_c e = ent[commit_seq];
        if (n == 0) trn_expected_start = blk_start(e.blk);
        else trn2_expected_start = blk_start(e.blk);
        useful_check = 1'b0;
        void'(retire_q.pop_front());
        committed = e.final_state != null ? e.final_state.copy() : committed;
        committed_hptr = e.end_hptr;
        blocks_committed++;
        if (cycle >= warm_cycle) begin
          blocks_after_warm++;
          if (e.corrected) mispredicted_after_warm++;
        end
        if (commit_seq >= 4) ent.delete(commit_seq - 4);
        commit_seq++;
      end
      last_commit = cycle;
    end

    // REPAIR
    if (rep_valid) begin
      longint unsigned new_bpu;
      if (rdr_reg.valid) begin
        chain_start = rdr_reg.target;
        if (rdr_reg.none) begin
          new_bpu = commit_seq;
          set_check("repair naming nothing", committed);
          chain_hptr = committed_hptr;
          chain_hptr_valid = 1'b1;
        end else begin
          bit remove = rdr_reg.kind == `LFE_RDR_AT && rdr_reg.slot == 0;
          string name = rdr_reg.kind == `LFE_RDR_AT ? "At" :
              (rdr_reg.kind == `LFE_RDR_AFTER ? "After" : "Branch");
          reach($sformatf("%s repair at slot %0d", name, rdr_reg.slot));
          if (live_pushes() >= 33) reach("restore with 33 or more live pushes");
          if (spec_pushes >= 128) reach("restore after the buffer wrapped");
          new_bpu = remove ? rdr_reg.seq : rdr_reg.seq + 1;
          if (ent.exists(rdr_reg.seq)) begin
            entry_c e = ent[rdr_reg.seq];
            if (e.pair_first || e.pair_second) begin
              reach($sformatf("%s repair at slot %0d of %s", name, rdr_reg.slot, pair_place(e)));
              reach($sformatf("%s repair of %s", name, pair_place(e)));
              if (e.pair_second && e.calls > 0)
                reach($sformatf("%s repair of a pair's second block with embedded calls", name));
            end
            if (e.trace) begin
              if (e.calls > 0) begin
                reach($sformatf("%s repair at slot %0d of a block with embedded calls", name,
                                rdr_reg.slot));
                if (live_pushes() >= 64) reach("repair with 64 or more live pushes");
              end
            end
            chain_hptr = e.end_hptr;
            chain_hptr_valid = 1'b1;
          end
          set_check({name, " repair"}, rdr_expect);
        end
      end else if (dec_now.valid) begin
        entry_c e = ent[dec_block.seq];
        lfe_bpu_state s = e.start.copy();
        va_t end_addr = window_of(blk_start(e.blk)) + va_t'({dec_now.end_hoff, 1'b0});
        bit remove = dec_now.at && dec_now.slot == 0;
        if (dec_now.taken) begin
          s.taken_transfer(end_addr, dec_now.target);
          s.act(ras_action(dec_now.kind), end_addr);
        end
        reach(dec_now.at ? "decode At repair" : "decode Branch repair");
        if (!dec_now.at && ras_action(dec_now.kind) != RasNone) e.found_slot = dec_now.slot;
        if (cycle >= warm_cycle) decode_after_warm++;
        e.corrected = 1'b1;
        e.taken_final = dec_now.taken;
        new_bpu = remove ? dec_block.seq : dec_block.seq + 1;
        chain_start = dec_now.target;
        chain_hptr = blk_hptr(e.blk) + (dec_now.taken ? `LFE_GHIST_PTR_W'(2) : '0);
        e.end_hptr = chain_hptr;
        chain_hptr_valid = 1'b1;
        set_check(dec_now.at ? "decode At repair" : "decode Branch repair", s);
        // the corrected micro-ops reach the back end with the redirect
        if (!remove && deliver_now) begin
          ops = dec_ops;
          execute_ops(dec_block.seq, ops);
        end
      end else begin
        new_bpu = bpu_seq;
      end
      if (new_bpu < commit_seq) new_bpu = commit_seq;
      for (longint unsigned s = new_bpu; s < bpu_seq; s++) ent.delete(s);
      bpu_seq = new_bpu;
      if (fetch_seq > bpu_seq) fetch_seq = bpu_seq;
      chain_valid = 1'b1;
      fpipe.delete();
      if (bpu_wr_valid && bpu_wr_ready) fail("write in a repair cycle", "the FTQ took a block");
      writes_now = 1'b0;
      writes2_now = 1'b0;
    end else if (deliver_now && !dec_now.valid) begin
      // DELIVERY
      ops = dec_ops;
      void'(fpipe.pop_front());
      execute_ops(dec_block.seq, ops);
    end

    // WRITE
    // A pair's second block is the older of the cycle's writes, and the younger is P1's.
    if (writes_now) write_block(bpu_wr_blk, bpu_wr_fall, pair_event);
    if (writes2_now) begin
      double_writes++;
      reach("two blocks written in one cycle");
      require(pair_event, "second write without a pair", "bpu_wr2_valid taken with pair_event low");
      write_block(bpu_wr2_blk, bpu_wr2_fall, 1'b0);
    end

    // FETCH TAKE
    if (take2_now) begin
      double_takes++;
      reach("two blocks taken by fetch in one cycle");
    end
    for (int n = 0; n < (take2_now ? 2 : take_now ? 1 : 0); n++) begin
      if (!send_now && ent.exists(fetch_seq)) begin
        fetch_t f;
        f.seq = fetch_seq;
        f.blk = ent[fetch_seq].blk;
        f.due = cycle + longint'(rnd(cfg.fetch_lat_min, cfg.fetch_lat_max));
        if (f.due <= last_due) f.due = last_due + 1;
        last_due = f.due;
        ent[fetch_seq].delivered = 1'b1;
        ent[fetch_seq].ready_at = f.due + longint'(rnd(cfg.commit_min, cfg.commit_max));
        fpipe.push_back(f);
      end
      fetch_seq++;
    end

    // BACK-END REDIRECT, sampled at this edge
    if (send_now) begin
      fpipe.delete();
      rdr_reg = send;
      rdr_reg.valid = 1'b1;
      if (send.none) begin
        if (!started)
          reach(
              first_after_reset ? "redirect in the first cycle after reset" :
                            "first redirect after reset");
        if (!started) committed.next_pc = prog.entry;
        started = 1'b1;
        rdr_expect = committed.copy();
        arch = committed.copy();
        retire_q.delete();
        for (longint unsigned s = commit_seq; s < bpu_seq; s++) begin
          if (ent.exists(s)) ent[s].closed = 1'b1;
        end
      end else begin
        rdr_expect = pending_expect.copy();
        reach({
              "sent ",
              send.kind == `LFE_RDR_AT ? "At" : (send.kind == `LFE_RDR_AFTER ? "After" : "Branch")
              });
      end
      pending = '{default: 0};
      wrong_path = 1'b0;
      cur_valid = 1'b0;
      if (send.none) begin
        follow_valid = 1'b0;
        hold_valid = 1'b0;
      end else if (follow_valid && send.seq == follow.seq && send.slot == follow.slot &&
                   send.kind == `LFE_RDR_BRANCH) begin
        // the back end names the same micro-op again, and the path after it is wrong
        pending = follow;
        pending.valid = 1'b1;
        pending.due = cycle + longint'(rnd(1, 4));
        pending_expect = follow_expect.copy();
        arch = follow_expect.copy();
        if (ent.exists(follow.seq)) ent[follow.seq].final_state = follow_expect.copy();
        wrong_path = 1'b1;
        follow_valid = 1'b0;
      end else if (hold_valid && send.seq == hold_seq && !follow_valid) begin
        hold_valid = 1'b0;
      end
    end else begin
      rdr_reg = '{default: 0};
    end
  endfunction

  // TESTS
  function automatic prog_cfg_t default_prog();
    prog_cfg_t c;
    c.funcs = 24;
    c.body_min = 6;
    c.body_max = 28;
    c.rvc_pct = 55;
    c.w_fill = 50;
    c.w_cond_fwd = 14;
    c.w_cond_back = 4;
    c.w_jal = 3;
    c.w_call = 8;
    c.w_icall = 2;
    c.w_jalr = 2;
    c.w_coret = 1;
    c.w_ret_mid = 1;
    c.biased_pct = 60;
    c.bias_per_mille = 980;
    c.random_per_mille = 500;
    c.recursion = 1'b1;
    c.rec_calls = 1;
    c.rec_min = 1;
    c.rec_max = 12;
    c.rec_list.delete();
    c.pad_max = 24;
    c.base = 64'h0000_0000_8007_e000;
    return c;
  endfunction

  function automatic void configure();
    cfg.prog = default_prog();
    cfg.fetch_ready_pct = 80;
    cfg.fetch_lat_min = 3;
    cfg.fetch_lat_max = 6;
    cfg.resolve_min = 1;
    cfg.resolve_max = 12;
    cfg.commit_min = 2;
    cfg.commit_max = 30;
    cfg.commit_pct = 90;
    cfg.commit_stall_per_10k = 5;
    cfg.commit_stall_min = 60;
    cfg.commit_stall_max = 300;
    cfg.at_per_mille = 5;
    cfg.at_ret_per_mille = 0;
    cfg.after_per_mille = 3;
    cfg.late_slot_per_mille = 0;
    cfg.none_per_10k = 5;
    cfg.handler_pct = 20;
    cfg.after_jump_pct = 30;
    cfg.same_cycle_commit_pct = 50;
    cfg.decode_with_redirect_pct = 50;
    cfg.reset_min = 0;
    cfg.reset_max = 0;
    cfg.first_delay_max = 3;
    cfg.learn_limit = -1;
    cfg.indirect_limit = -1;
    cfg.phase_at = 0;
    cfg.found_per_mille = 0;
    cfg.xfer_per_mille = 0;
    cfg.commit2_pct = 50;
    cfg.fetch2_pct = 60;
    cfg.toggle_min = 0;
    cfg.toggle_max = 0;
    cfg.evict_per_10k = 0;
    cfg.pair_steer_per_mille = 0;
    cfg.p1_limit = -1;
    cfg.p1b_limit = -1;
    cfg.lines_after_use = 1'b0;
    cfg.none_with_two_commits = 1'b0;
    cfg.self_loops = 1'b0;
    cfg.nested_sections = 1'b0;
    cfg.return_rounds = 0;
    cfg.prog.shape = ShapeRandom;
    cfg.prog.sections = 0;
    cfg.prog.line_pct = 0;
    cfg.prog.first_cond_pct = 0;

    case (test_name)
      "random": ;
      "slots": begin
        // long straight runs of compressed code, so blocks reach 16 instructions
        cfg.prog.rvc_pct = 97;
        cfg.prog.w_fill = 300;
        cfg.prog.body_min = 20;
        cfg.prog.body_max = 60;
        cfg.at_per_mille = 20;
        cfg.after_per_mille = 20;
        cfg.late_slot_per_mille = 150;
        cfg.handler_pct = 0;
      end
      "deep_calls": begin
        cfg.prog.rec_calls = 2;
        cfg.prog.rec_min = 20;
        cfg.prog.rec_max = 90;
        cfg.commit_min = 40;
        cfg.commit_max = 120;
        cfg.resolve_min = 4;
        cfg.resolve_max = 30;
        cfg.at_ret_per_mille = 20;
      end
      "ras_wrap": begin
        cfg.prog.funcs = 4;
        cfg.prog.body_min = 2;
        cfg.prog.body_max = 6;
        cfg.prog.w_call = 0;
        cfg.prog.w_icall = 0;
        cfg.prog.w_coret = 0;
        cfg.prog.w_ret_mid = 0;
        cfg.prog.rec_calls = 1;
        cfg.prog.rec_list = '{40, 70, 33, 64, 32, 96, 41};
        cfg.commit_min = 60;
        cfg.commit_max = 150;
        cfg.resolve_min = 2;
        cfg.resolve_max = 40;
        cfg.at_per_mille = 2;
        cfg.at_ret_per_mille = 25;
        cfg.after_per_mille = 0;
        cfg.none_per_10k = 1;
        cfg.handler_pct = 0;
      end
      "backpressure": begin
        // commit as soon as allowed, every cycle, with lookups running
        cfg.prog.funcs = 48;
        cfg.prog.w_cond_fwd = 24;
        cfg.fetch_ready_pct = 100;
        cfg.fetch_lat_min = 2;
        cfg.fetch_lat_max = 3;
        cfg.resolve_min = 1;
        cfg.resolve_max = 3;
        cfg.commit_min = 0;
        cfg.commit_max = 0;
        cfg.commit_pct = 100;
        cfg.commit_stall_per_10k = 0;
        cfg.at_per_mille = 1;
        cfg.after_per_mille = 1;
        cfg.none_per_10k = 0;
      end
      "reset_traffic": begin
        cfg.reset_min = 1500;
        cfg.reset_max = 5000;
        cfg.first_delay_max = 0;
      end
      "learn_biased": begin
        // one loop with a strongly biased branch, a never-taken branch and a counted loop
        cfg.prog.funcs = 1;
        cfg.prog.body_min = 10;
        cfg.prog.body_max = 10;
        cfg.prog.w_cond_back = 0;
        cfg.prog.w_jal = 0;
        cfg.prog.w_call = 0;
        cfg.prog.w_icall = 0;
        cfg.prog.w_jalr = 0;
        cfg.prog.w_coret = 0;
        cfg.prog.w_ret_mid = 0;
        cfg.prog.w_cond_fwd = 30;
        cfg.prog.biased_pct = 100;
        cfg.prog.bias_per_mille = 995;
        cfg.prog.recursion = 1'b0;
        cfg.prog.rec_calls = 0;
        cfg.at_per_mille = 0;
        cfg.after_per_mille = 0;
        cfg.none_per_10k = 0;
        cfg.learn_limit = 30;
      end
      "learn_calls": begin
        // calls and returns in a loop, every branch strongly biased
        cfg.prog.funcs = 6;
        cfg.prog.body_min = 3;
        cfg.prog.body_max = 8;
        cfg.prog.w_cond_back = 0;
        cfg.prog.w_jal = 0;
        cfg.prog.w_call = 30;
        cfg.prog.w_icall = 0;
        cfg.prog.w_jalr = 0;
        cfg.prog.w_coret = 0;
        cfg.prog.w_ret_mid = 0;
        cfg.prog.w_cond_fwd = 5;
        cfg.prog.biased_pct = 100;
        cfg.prog.bias_per_mille = 1000;
        cfg.prog.recursion = 1'b0;
        cfg.prog.rec_calls = 0;
        cfg.at_per_mille = 0;
        cfg.after_per_mille = 0;
        cfg.none_per_10k = 0;
        cfg.learn_limit = 30;
      end
      "embedded_calls": begin
        // short functions full of calls, three lines in four stored, commit held back often
        cfg.prog.funcs = 28;
        cfg.prog.body_min = 2;
        cfg.prog.body_max = 8;
        cfg.prog.w_fill = 30;
        cfg.prog.w_cond_fwd = 10;
        cfg.prog.w_cond_back = 1;
        cfg.prog.w_jal = 2;
        cfg.prog.w_call = 30;
        cfg.prog.w_icall = 1;
        cfg.prog.w_jalr = 1;
        cfg.prog.w_coret = 0;
        cfg.prog.w_ret_mid = 4;
        cfg.prog.rec_max = 6;
        cfg.prog.line_pct = 75;
        cfg.prog.first_cond_pct = 40;
        cfg.commit_min = 10;
        cfg.commit_max = 60;
        cfg.commit_stall_per_10k = 40;
        cfg.commit_stall_min = 150;
        cfg.commit_stall_max = 400;
        cfg.at_per_mille = 40;
        cfg.after_per_mille = 40;
        cfg.handler_pct = 10;
      end
      "itt_targets", "itt_trace_exits": begin
        // 4-byte code from an aligned base never straddles a window and never puts more than
        // four transfers in one, so the BTB can hold every transfer
        cfg.prog.rvc_pct = 0;
        cfg.prog.pad_max = 0;
        cfg.prog.shape = ShapeIndirect;
        cfg.prog.sections = 4;
        cfg.prog.line_pct = test_name == "itt_trace_exits" ? 60 : 0;
        cfg.at_per_mille = 0;
        cfg.after_per_mille = 0;
        cfg.none_per_10k = 0;
        cfg.indirect_limit = 20;
      end
      "learn_period": begin
        cfg.prog.rvc_pct = 0;
        cfg.prog.pad_max = 0;
        cfg.prog.shape = ShapePeriod;
        cfg.at_per_mille = 0;
        cfg.after_per_mille = 0;
        cfg.none_per_10k = 0;
        cfg.learn_limit = 5;
      end
      "learn_phases": begin
        cfg.prog.rvc_pct = 0;
        cfg.prog.pad_max = 0;
        // new patterns after a reset at half time, measured from an eighth of the run later
        cfg.prog.shape = ShapePatterns;
        cfg.prog.sections = 6;
        cfg.at_per_mille = 0;
        cfg.after_per_mille = 0;
        cfg.none_per_10k = 0;
        cfg.learn_limit = 10;
        cfg.phase_at = int'(run_cycles / 2);
      end
      "found_calls": begin
        // an After or At at the calls, returns and co-routines that the BPU missed, and at the
        // calls of trace blocks
        cfg.prog.shape = ShapeSlots;
        cfg.prog.pad_max = 0;
        cfg.prog.recursion = 1'b0;
        cfg.prog.line_pct = 50;
        cfg.found_per_mille = 1000;
        cfg.xfer_per_mille = 1000;
        cfg.commit_min = 10;
        cfg.commit_max = 40;
        cfg.at_per_mille = 2;
        cfg.after_per_mille = 2;
        cfg.handler_pct = 0;
      end
      "found_returns": begin
        // No After at a non-transfer jumps to a function start. Such a jump empties the call
        // stack, so the function's return would go to the program entry and restart main.
        cfg.prog.pad_max = 0;
        cfg.return_rounds = 6;
        cfg.found_per_mille = 1000;
        cfg.commit_min = 10;
        cfg.commit_max = 40;
        cfg.at_per_mille = 2;
        cfg.after_per_mille = 2;
        cfg.after_jump_pct = 0;
        cfg.handler_pct = 0;
      end
      "pairs", "pair_cut", "pair_toggle": begin
        // every code start holds a line, so most blocks are trace blocks
        cfg.prog.line_pct = 100;
        cfg.prog.w_call = 12;
        if (test_name == "pair_cut") cfg.evict_per_10k = 100;
        if (test_name == "pair_toggle") begin
          cfg.toggle_min = 300;
          cfg.toggle_max = 1500;
        end
      end
      "pair_loops": begin
        cfg.prog.shape = ShapeLoops;
        cfg.prog.sections = 4;
        cfg.prog.line_pct = 100;
        cfg.self_loops = 1'b1;
        cfg.lines_after_use = 1'b1;
        cfg.at_per_mille = 1;
        cfg.after_per_mille = 1;
        cfg.none_per_10k = 1;
      end
      "pair_slots": begin
        // At and After at every slot of both blocks of a pair, with embedded calls in the second
        cfg.prog.funcs = 28;
        cfg.prog.body_min = 4;
        cfg.prog.body_max = 12;
        cfg.prog.w_fill = 40;
        cfg.prog.w_cond_fwd = 10;
        cfg.prog.w_call = 20;
        cfg.prog.w_coret = 0;
        cfg.prog.line_pct = 100;
        cfg.commit_min = 10;
        cfg.commit_max = 40;
        cfg.at_per_mille = 5;
        cfg.after_per_mille = 5;
        cfg.handler_pct = 0;
        cfg.pair_steer_per_mille = 1000;
      end
      "train_full": begin
        // two commits in every cycle that allows them, short blocks full of calls, and
        // restarts from the committed state that read the return stack's commit copy
        cfg.prog.funcs = 32;
        cfg.prog.body_min = 3;
        cfg.prog.body_max = 10;
        cfg.prog.w_fill = 10;
        cfg.prog.w_cond_fwd = 30;
        cfg.prog.w_call = 25;
        cfg.prog.line_pct = 50;
        cfg.fetch_ready_pct = 100;
        cfg.fetch_lat_min = 2;
        cfg.fetch_lat_max = 3;
        cfg.fetch2_pct = 100;
        cfg.resolve_min = 1;
        cfg.resolve_max = 3;
        cfg.commit_min = 0;
        cfg.commit_max = 0;
        cfg.commit_pct = 100;
        cfg.commit2_pct = 100;
        cfg.commit_stall_per_10k = 20;
        cfg.commit_stall_min = 40;
        cfg.commit_stall_max = 120;
        cfg.at_per_mille = 1;
        cfg.after_per_mille = 1;
        cfg.none_per_10k = 200;
        cfg.none_with_two_commits = 1'b1;
      end
      "leaf_sites": begin
        cfg.prog.shape = ShapeSites;
        cfg.prog.line_pct = 100;
        cfg.lines_after_use = 1'b1;
        cfg.prog.pad_max = 0;
        cfg.at_per_mille = 0;
        cfg.after_per_mille = 0;
        cfg.none_per_10k = 0;
        cfg.learn_limit = 10;
        cfg.p1_limit = 10;
        cfg.p1b_limit = 10;
      end
      "nested_calls": begin
        // calls within calls in a loop, every start a line, and each call pair placed so
        // that both calls sit in the second block of a pair
        cfg.prog.recursion = 1'b0;
        cfg.prog.rec_calls = 0;
        cfg.prog.sections = 3;
        cfg.prog.line_pct = 100;
        cfg.nested_sections = 1'b1;
        cfg.lines_after_use = 1'b1;
        cfg.at_per_mille = 0;
        cfg.after_per_mille = 0;
        cfg.none_per_10k = 0;
        cfg.learn_limit = 30;
        cfg.p1_limit = 10;
        cfg.p1b_limit = 10;
      end
      default: begin
        $display("TEST FAILED bpu: unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
  endfunction

  // Every test must reach the situations it is built for.
  function automatic void check_reached();
    string required[$];
    required = '{
        "checked Branch repair",
        "checked decode Branch repair",
        "checked repair naming nothing"
    };
    case (test_name)
      "random": begin
        required = '{
            "checked Branch repair",
            "checked After repair",
            "checked At repair",
            "checked repair naming nothing",
            "checked decode Branch repair",
            "checked decode At repair",
            "commit of the entry being redirected",
            "commit with a redirect naming nothing",
            "decode redirect in the cycle of a back-end redirect",
            "FTQ full",
            "return predicted from the stack",
            "fold snapshot compared"
        };
      end
      "slots": begin
        for (int s = 0; s < Slots; s++) begin
          required.push_back($sformatf("At repair at slot %0d", s));
          required.push_back($sformatf("After repair at slot %0d", s));
        end
      end
      "deep_calls", "ras_wrap": begin
        required.push_back("restore with 33 or more live pushes");
        required.push_back("restore after the buffer wrapped");
        required.push_back("repair with a chain deeper than 32");
        required.push_back("repair with a top overwritten by a deeper chain");
        if (test_name == "ras_wrap") required.push_back("repair at depth 63");
      end
      "reset_traffic": begin
        required.push_back("reset in traffic");
        required.push_back("redirect in the first cycle after reset");
      end
      "embedded_calls": begin
        string kinds[3] = '{"Branch", "After", "At"};
        for (int n = 1; n <= 2; n++) required.push_back($sformatf("trace block with %0d embedded calls", n));
        required.push_back("trace block with three pushes");
        required.push_back("trace block returning to its own push");
        required.push_back("partial hit ending before an embedded call");
        required.push_back("partial hit ending just after an embedded call");
        required.push_back("partial hit ending later than an embedded call");
        required.push_back("checked decode At repair");
        foreach (kinds[k]) begin
          for (int slot = 0; slot < `LFE_TC_UOPS; slot++)
            required.push_back($sformatf("%s repair at slot %0d of a block with embedded calls", kinds[k], slot));
        end
      end
      "found_calls": begin
        string kinds[2] = '{"After", "At"};
        foreach (kinds[k]) begin
          for (int slot = 0; slot < Slots; slot++) begin
            required.push_back($sformatf("%s at a found CALL in a window block at slot %0d", kinds[k], slot));
            required.push_back($sformatf("%s after a Branch at a found RET in a window block at slot %0d",
                                         kinds[k], slot));
            required.push_back($sformatf("%s after a Branch at a found CORET in a window block at slot %0d",
                                         kinds[k], slot));
          end
          for (int slot = 0; slot < `LFE_TC_UOPS; slot++)
            required.push_back($sformatf("%s at a predicted CALL in a trace block at slot %0d", kinds[k], slot));
        end
      end
      "found_returns": begin
        string kinds[2] = '{"After", "At"};
        foreach (kinds[k]) begin
          for (int slot = 0; slot < Slots; slot++) begin
            required.push_back($sformatf("%s after a Branch at a found RET in a window block at slot %0d",
                                         kinds[k], slot));
            required.push_back($sformatf("%s after a Branch at a found CORET in a window block at slot %0d",
                                         kinds[k], slot));
          end
        end
      end
      "pairs": begin
        required.push_back("pair written");
        required.push_back("pair's second block on the correct path");
        required.push_back("two blocks written in one cycle");
        required.push_back("two blocks taken by fetch in one cycle");
        required.push_back("two entries committed in one cycle");
        required.push_back("P1B override");
        required.push_back("pair whose second block has embedded calls");
        required.push_back("Branch repair of a pair's first block");
        required.push_back("Branch repair of a pair's second block");
      end
      "pair_loops": begin
        required.push_back("pair of a line with itself");
        required.push_back("pair's second block on the correct path");
      end
      "pair_cut": begin
        required.push_back("pair written");
        required.push_back("trace line evicted");
        required.push_back("pair cut after its first block at a P1B trace miss");
      end
      "pair_slots": begin
        string kinds[2] = '{"After", "At"};
        foreach (kinds[k]) begin
          for (int slot = 0; slot < `LFE_TC_UOPS; slot++) begin
            required.push_back($sformatf("%s repair at slot %0d of a pair's first block", kinds[k], slot));
            required.push_back($sformatf("%s repair at slot %0d of a pair's second block", kinds[k], slot));
          end
          required.push_back($sformatf("%s repair of a pair's second block with embedded calls", kinds[k]));
        end
        required.push_back("Branch repair of a pair's first block");
        required.push_back("Branch repair of a pair's second block");
        required.push_back("Branch repair of a pair's second block with embedded calls");
      end
      "train_full": begin
        required.push_back("two entries committed in one cycle");
        required.push_back("two commits and two writes in one cycle");
        required.push_back("redirect naming nothing with two commits");
        required.push_back("checked repair naming nothing");
      end
      "leaf_sites": begin
        required.push_back("return to another site than the one before");
        required.push_back("pair written");
      end
      "nested_calls": begin
        required.push_back("pair whose second block has embedded calls");
        required.push_back("return to an address that a pair's second block pushed");
      end
      "pair_toggle": begin
        required.push_back("pairs turned off");
        required.push_back("pair written after pairs were turned on again");
      end
      "itt_targets": required.push_back("indirect exit of a window block");
      "itt_trace_exits": required.push_back("indirect exit of a trace block");
      "learn_phases": begin
        cfg.prog.rvc_pct = 0;
        cfg.prog.pad_max = 0;
        required.push_back("second phase");
      end
      default: ;
    endcase
    foreach (required[i]) begin
      if (!covered.exists(required[i])) fail("stimulus", {"never reached: ", required[i]});
    end
    if (test_name == "learn_biased") begin
      require(tage_stepped > 0, "stimulus", "no TAGE update stepped a provider counter");
    end
    if (test_name == "train_full") begin
      require(drops[0] + drops[1] > 0, "stimulus", "no TAGE or BTB training update was dropped");
    end
    if (test_name == "backpressure") begin
      require(commit_write_cycles * 4 > cycle, "stimulus", $sformatf(
              "commits with a block write in only %0d of %0d cycles", commit_write_cycles, cycle));
      require(low_cycles[0] > 0, "stimulus", "TAGE training never took the lookup port");
    end
  endfunction

  function automatic void finish();
    real per_thousand;
    check_reached();
    for (int u = 0; u < Units; u++) begin
      if (instances[u] == 0) continue;
      if (low_twice[u] != 0) begin
        fail("lookup refused twice running", $sformatf(
             "%s lk_ready low in %0d cycles following a low cycle", unit_name(u), low_twice[u]));
      end
      if (low_prio[u] != 0) begin
        fail("lookup refused with priority", $sformatf(
             "%s lk_ready low with lk_prio in %0d cycles", unit_name(u), low_prio[u]));
      end
    end
    per_thousand = blocks_after_warm == 0 ? 1000.0 :
        1000.0 * real'(mispredicted_after_warm) / real'(blocks_after_warm);
    $display("bpu %s seed %0d: %0d cycles, %0d blocks written, %0d committed, %0d mismatches",
             test_name, seed, cycle, writes, blocks_committed, errors);
    $display("  program %0d bytes, %0d P1 overrides", prog.size_bytes(), overrides);
    $display("  mispredicted blocks per thousand after warm-up: %0.1f (%0d of %0d)", per_thousand,
             mispredicted_after_warm, blocks_after_warm);
    for (int u = 0; u < Units; u++) begin
      if (instances[u] == 0)
        $display("  %s: not in the design, lookup port not monitored", unit_name(u));
      else
        $display(
            "  %s: lk_ready low %0d cycles, training drops %0d",
            unit_name(
                u
            ),
            low_cycles[u],
            drops[u]
        );
    end
    $display("  TAGE updates checked %0d, queued with a provider step %0d, without one %0d",
             tage_checked, tage_stepped, tage_unchanged);
    $display("  TAGE updates from a queued write %0d, with the provider replaced %0d", tage_newer,
             tage_gone);
    if (tage_errors != 0) begin
      fail("TAGE provider write", $sformatf("%0d updates differ from the model", tage_errors));
    end
    if (cfg.learn_limit >= 0) begin
      require(blocks_after_warm >= 1000, "learning", "fewer than 1000 blocks after warm-up");
      require(per_thousand <= real'(cfg.learn_limit), "learning", $sformatf(
              "%0.1f mispredicted blocks per thousand, limit %0d", per_thousand, cfg.learn_limit));
    end
    if (trace_writes != 0) $display("  %0d trace blocks written", trace_writes);
    $display("  pairs %0s: %0d pairs written, %0d P1B overrides, %0d lookup conflicts",
             cfg.pair_disable ? "off at the end" : "on at the end", pairs_written, p1b_overrides,
             lk_conflicts);
    $display("  %0d cycles with two writes, %0d with two fetch takes, %0d with two commits",
             double_writes, double_takes, double_commits);
    $display("  overrides after warm-up: %0d P1, %0d P1B, over %0d blocks", overrides_after_warm,
             p1b_overrides_after_warm, blocks_after_warm);
    if (cfg.p1_limit >= 0) begin
      require(blocks_after_warm >= 1000, "overrides", "fewer than 1000 blocks after warm-up");
      require(overrides_after_warm * 1000 <= longint'(cfg.p1_limit) * blocks_after_warm, "P1 overrides",
              $sformatf("%0d P1 overrides in %0d blocks after warm-up, limit %0d per thousand",
                        overrides_after_warm, blocks_after_warm, cfg.p1_limit));
    end
    if (cfg.p1b_limit >= 0) begin
      require(p1b_overrides_after_warm * 1000 <= longint'(cfg.p1b_limit) * blocks_after_warm,
              "P1B overrides", $sformatf(
              "%0d P1B overrides in %0d blocks after warm-up, limit %0d per thousand",
              p1b_overrides_after_warm, blocks_after_warm, cfg.p1b_limit));
    end
    $display("  decode redirects after warm-up: %0d", decode_after_warm);
    foreach (missed_at[key]) $display("  back-end corrections after warm-up at %s: %0d", key, missed_at[key]);
    if (indirect_seen != 0) begin
      $display("  indirect jumps after warm-up: %0d of %0d missed, %0d of %0d at a trace exit",
               indirect_missed, indirect_seen, trace_indirect_missed, trace_indirect_seen);
    end
    if (cfg.indirect_limit >= 0) begin
      real window = indirect_seen == 0 ? 1000.0 :
          1000.0 * real'(indirect_missed) / real'(indirect_seen);
      real traced = trace_indirect_seen == 0 ? 1000.0 :
          1000.0 * real'(trace_indirect_missed) / real'(trace_indirect_seen);
      require(indirect_seen >= 1000, "indirect targets", "fewer than 1000 indirect jumps after warm-up");
      if (cfg.prog.line_pct > 0) begin
        require(trace_indirect_seen >= 100, "indirect targets",
                "fewer than 100 trace exits at an indirect jump after warm-up");
      end
      require(window <= real'(cfg.indirect_limit), "indirect targets", $sformatf(
              "%0.1f missed per thousand, limit %0d", window, cfg.indirect_limit));
      if (cfg.prog.line_pct > 0) begin
        require(traced <= real'(cfg.indirect_limit), "indirect targets at trace exits", $sformatf(
                "%0.1f missed per thousand, limit %0d", traced, cfg.indirect_limit));
      end
    end
    $display("  %0d blocks checked for clear useful bits after reset", useful_blocks);
    foreach (failures[name]) $display("  mismatches %-40s %0d", name, failures[name]);
    foreach (covered[name]) $display("  covered %-45s %0d", name, covered[name]);
    if (errors != 0) begin
      $display("TEST FAILED bpu %s seed %0d: %0d mismatches", test_name, seed, errors);
      $finish;
      return;
    end
    $display("bpu %s seed %0d: PASSED", test_name, seed);
    $finish;
  endfunction

  // Counted loops in main, then a fill and a jump back. A body of seven fills and its back
  // edge is exactly one line with one pair, so the line can pair with itself. A one-fill body
  // gives a line of three passes and three pairs, which never pairs.
  function automatic void build_self_loops();
    proto_t list[$];
    int first[$];
    int count[$];
    prog.conds.delete();
    prog.lines.delete();
    first.push_back(0);
    for (int s = 0; s < cfg.prog.sections; s++) begin
      int top = list.size();
      cond_beh_t counted = prog.blank_cond();
      counted.kind = BehLoop;
      counted.trip = rnd(20, 40);
      prog.conds.push_back(counted);
      for (int k = s % 2 == 0 ? 7 : 1; k > 0; k--)
        prog.add(list, 0, prog.pick_len(cfg.prog), `LFE_XFER_NONE, 0, 0, -1);
      prog.add(list, 0, 4, `LFE_XFER_COND, 1, top, prog.conds.size() - 1);
    end
    prog.add(list, 0, prog.pick_len(cfg.prog), `LFE_XFER_NONE, 0, 0, -1);
    prog.add(list, 0, prog.pick_len(cfg.prog), `LFE_XFER_JAL, 1, 0, -1);
    count.push_back(list.size());
    prog.layout(cfg.prog, list, first, count);
  endfunction

  // Each section of main calls a short leaf, whose return ends a line, so that the next line
  // starts after the call. That line is seven fills and a jump to the next instruction, with no
  // return-stack action, and it pairs with the line after it. The second line holds the call
  // of an outer function and the outer function's call of an inner one, and ends inside the
  // inner function. The two lines after it return to the two addresses that it pushed.
  function automatic void build_nested_sections();
    proto_t list[$];
    int first[$];
    int count[$];
    int sections = cfg.prog.sections;
    int ahead[$];  // main fills ahead of the outer call
    int outer_fills[$];  // outer fills ahead of the inner call
    prog.conds.delete();
    prog.inds.delete();
    prog.lines.delete();

    // main
    first.push_back(0);
    for (int s = 0; s < sections; s++) begin
      ahead.push_back(rnd(0, 2));
      outer_fills.push_back(rnd(1, 3));
      prog.add(list, 0, prog.pick_len(cfg.prog), `LFE_XFER_CALL, 2, 1, -1);
      for (int k = 0; k < 7; k++) prog.add(list, 0, prog.pick_len(cfg.prog), `LFE_XFER_NONE, 0, 0, -1);
      prog.add(list, 0, prog.pick_len(cfg.prog), `LFE_XFER_JAL, 1, list.size() + 1, -1);
      for (int k = 0; k < ahead[s]; k++) prog.add(list, 0, prog.pick_len(cfg.prog), `LFE_XFER_NONE, 0, 0, -1);
      prog.add(list, 0, prog.pick_len(cfg.prog), `LFE_XFER_CALL, 2, 2 + 2 * s, -1);
      prog.add(list, 0, prog.pick_len(cfg.prog), `LFE_XFER_NONE, 0, 0, -1);
    end
    prog.add(list, 0, prog.pick_len(cfg.prog), `LFE_XFER_JAL, 1, 0, -1);
    count.push_back(list.size());

    // leaf
    first.push_back(list.size());
    for (int k = 0; k < 2; k++) prog.add(list, 1, prog.pick_len(cfg.prog), `LFE_XFER_NONE, 0, 0, -1);
    prog.add(list, 1, prog.pick_len(cfg.prog), `LFE_XFER_RET, 0, 0, -1);
    count.push_back(3);

    // outer and inner function of each section
    for (int s = 0; s < sections; s++) begin
      int outer = 2 + 2 * s;
      int inner_in_line = 6 - ahead[s] - outer_fills[s];  // inner fills inside the second line
      first.push_back(list.size());
      for (int k = 0; k < outer_fills[s]; k++) prog.add(list, outer, prog.pick_len(cfg.prog), `LFE_XFER_NONE, 0, 0, -1);
      prog.add(list, outer, prog.pick_len(cfg.prog), `LFE_XFER_CALL, 2, outer + 1, -1);
      for (int k = 0; k < 2; k++) prog.add(list, outer, prog.pick_len(cfg.prog), `LFE_XFER_NONE, 0, 0, -1);
      prog.add(list, outer, prog.pick_len(cfg.prog), `LFE_XFER_RET, 0, 0, -1);
      count.push_back(outer_fills[s] + 4);
      first.push_back(list.size());
      for (int k = inner_in_line + rnd(1, 3); k > 0; k--)
        prog.add(list, outer + 1, prog.pick_len(cfg.prog), `LFE_XFER_NONE, 0, 0, -1);
      prog.add(list, outer + 1, prog.pick_len(cfg.prog), `LFE_XFER_RET, 0, 0, -1);
      count.push_back(list.size() - first[$]);
    end
    prog.layout(cfg.prog, list, first, count);
  endfunction

  // Main calls a return function and a co-routine function for every slot in each round, and
  // jumps back. A function of slot k is k fills, its return or co-routine jump, and fills to the
  // end of the window, and its second window is a jump to itself. Every instruction is 2 bytes,
  // so each function starts a window and its transfer sits at slot k of a window block. The BTB
  // learns a transfer from its first call, so every round gives one missed return and one missed
  // co-routine at each slot.
  function automatic void build_return_rounds();
    proto_t list[$];
    int first[$];
    int count[$];
    kind_t kinds[2] = '{`LFE_XFER_RET, `LFE_XFER_CORET};
    int funcs = 2 * Slots * cfg.return_rounds;
    int main_len = ((funcs + 1 + Slots - 1) / Slots) * Slots;
    prog.conds.delete();
    prog.inds.delete();
    prog.lines.delete();

    // main
    first.push_back(0);
    for (int f = 1; f <= funcs; f++) prog.add(list, 0, 2, `LFE_XFER_CALL, 2, f, -1);
    while (list.size() < main_len - 1) prog.add(list, 0, 2, `LFE_XFER_NONE, 0, 0, -1);
    prog.add(list, 0, 2, `LFE_XFER_JAL, 1, 0, -1);
    count.push_back(list.size());

    // return and co-routine functions, slot by slot
    for (int f = 1; f <= funcs; f++) begin
      int slot = ((f - 1) / 2) % Slots;
      int base = list.size();
      first.push_back(base);
      for (int i = 0; i < Slots; i++) begin
        if (i == slot) prog.add(list, f, 2, kinds[(f-1)%2], 0, 0, -1);
        else prog.add(list, f, 2, `LFE_XFER_NONE, 0, 0, -1);
      end
      prog.add(list, f, 2, `LFE_XFER_JAL, 1, Slots, -1);
      for (int i = 1; i < Slots; i++) prog.add(list, f, 2, `LFE_XFER_NONE, 0, 0, -1);
      count.push_back(list.size() - base);
    end
    prog.layout(cfg.prog, list, first, count);
  endfunction

  // The stand-in drops the line of a start on the correct path ahead, or brings one back.
  function automatic void evict_or_refill();
    va_t starts[$];
    if (prog.gone.size() > 8 || (prog.gone.size() > 0 && rnd(0, 1) == 0)) begin
      foreach (prog.gone[a]) starts.push_back(a);
      prog.gone.delete(starts[rnd(0, starts.size() - 1)]);
      return;
    end
    for (longint unsigned s = commit_seq; s < bpu_seq; s++) begin
      if (ent.exists(s) && ent[s].trace) starts.push_back(blk_start(ent[s].blk));
    end
    if (starts.size() == 0) return;
    prog.gone[starts[rnd(0, starts.size() - 1)]] = 1'b1;
    reach("trace line evicted");
  endfunction

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    // a run named TEST_nopairs is TEST with the pair bit set throughout
    if (test_name.len() > 8 && test_name.substr(test_name.len() - 8, test_name.len() - 1) == "_nopairs")
    begin
      test_name = test_name.substr(0, test_name.len() - 9);
      pairs_off = 1'b1;
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 50000;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 0;
    void'($urandom(seed));
    configure();
    cfg.pair_disable = pairs_off;
    pair_changed_at = 0;
    next_toggle = cfg.toggle_min > 0 ? longint'(rnd(cfg.toggle_min, cfg.toggle_max)) : 0;
    next_evict = 0;
    pairs_written = 0;
    p1b_overrides = 0;
    lk_conflicts = 0;
    double_writes = 0;
    double_takes = 0;
    double_commits = 0;
    overrides_after_warm = 0;
    p1b_overrides_after_warm = 0;
    prog = new();
    prog.build(cfg.prog);
    if (cfg.self_loops) build_self_loops();
    if (cfg.nested_sections) build_nested_sections();
    if (cfg.return_rounds > 0) build_return_rounds();
    fe = new();
    arch = new();
    committed = new();
    check_state = new();
    cycle = 0;
    errors = 0;
    in_reset = 1'b0;
    warm_cycle = cfg.phase_at > 0 ? longint'(cfg.phase_at) + run_cycles / 8 : run_cycles / 4;
    trace_writes = 0;
    indirect_seen = 0;
    indirect_missed = 0;
    trace_indirect_seen = 0;
    trace_indirect_missed = 0;
    useful_blocks = 0;
    decode_after_warm = 0;
    blocks_after_warm = 0;
    mispredicted_after_warm = 0;
    blocks_committed = 0;
    overrides = 0;
    writes = 0;
    commit_write_cycles = 0;
    commit_stall_until = 0;
    next_reset = cfg.reset_min > 0 ? longint'(rnd(cfg.reset_min, cfg.reset_max)) : 0;

    junk_inputs();
    repeat (4) run_cycle(1'b1);
    while (cycle < run_cycles) begin
      if (next_reset != 0 && cycle >= next_reset) begin
        reach("reset in traffic");
        repeat (rnd(1, 4)) run_cycle(1'b1);
        next_reset = cycle + longint'(rnd(cfg.reset_min, cfg.reset_max));
      end
      if (next_toggle != 0 && cycle >= next_toggle) begin
        cfg.pair_disable = !cfg.pair_disable;
        pair_changed_at = cycle;
        reach(cfg.pair_disable ? "pairs turned off" : "pairs turned on");
        next_toggle = cycle + longint'(rnd(cfg.toggle_min, cfg.toggle_max));
      end
      if (cfg.evict_per_10k > 0 && rnd(0, 9999) < cfg.evict_per_10k) evict_or_refill();
      if (cfg.phase_at > 0 && cycle == longint'(cfg.phase_at)) begin
        reach("second phase");
        prog.next_phase();
        repeat (4) run_cycle(1'b1);
      end
      run_cycle(1'b0);
      if (!in_reset && cycle - last_commit > longint'(Watchdog)) begin
        fail("watchdog", $sformatf("no commit for %0d cycles", Watchdog));
        finish();
      end
      if (errors > MaxErrors) finish();
    end
    finish();
  end

endmodule
