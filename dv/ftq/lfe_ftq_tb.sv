`include "lfe_defs.vh"

module lfe_ftq_tb;
  import lfe_ftq_model_pkg::*;

  localparam int ReportedPerCheck = 3;
  localparam int MaxErrors = 2000;
  localparam int TrainingLatencyMax = 2;
  localparam longint unsigned StallLimit = 4000;
  localparam int HistoryDepth = 8;

  typedef enum int {
    ModeBalanced,
    ModeFill,
    ModeDrain,
    ModeRedirects
  } mode_e;

  // DUT PORTS
  logic                        clk = 1'b0;
  logic                        rst_n;
  logic                        s_redirect_valid;
  logic [ `LFE_RDR_KIND_W-1:0] s_redirect_kind;
  logic                        s_redirect_ftq_valid;
  logic [  `LFE_FTQ_IDX_W-1:0] s_redirect_ftq_idx;
  logic [     `LFE_SLOT_W-1:0] s_redirect_slot;
  logic [       `LFE_VA_W-1:0] s_redirect_pc;
  logic                        s_redirect_rvc;
  logic [     `LFE_XFER_W-1:0] s_redirect_xfer;
  logic                        s_redirect_taken;
  logic [       `LFE_VA_W-1:0] s_redirect_target;
  logic                        s_commit_valid;
  logic [  `LFE_FTQ_IDX_W-1:0] s_commit_ftq_idx;
  logic                        s_commit_second;
  logic                        bpu_wr_valid;
  logic                        bpu_wr_ready;
  logic [      `LFE_BLK_W-1:0] bpu_wr_blk;
  logic [       `LFE_VA_W-1:0] bpu_wr_fall;
  logic                        bpu_wr_take;
  logic                        bpu_wr2_valid;
  logic                        bpu_wr2_ready;
  logic [      `LFE_BLK_W-1:0] bpu_wr2_blk;
  logic [       `LFE_VA_W-1:0] bpu_wr2_fall;
  logic                        fetch_valid;
  logic                        fetch_ready;
  logic [  `LFE_FTQ_IDX_W-1:0] fetch_idx;
  logic [      `LFE_BLK_W-1:0] fetch_blk;
  logic                        fetch2_valid;
  logic                        fetch2_ready;
  logic [  `LFE_FTQ_IDX_W-1:0] fetch2_idx;
  logic [      `LFE_BLK_W-1:0] fetch2_blk;
  logic                        pf_valid;
  logic                        pf_ready;
  logic [  `LFE_FTQ_IDX_W-1:0] pf_idx;
  logic [      `LFE_BLK_W-1:0] pf_blk;
  logic                        dec_rdr_valid;
  logic [  `LFE_FTQ_IDX_W-1:0] dec_rdr_idx;
  logic [     `LFE_SLOT_W-1:0] dec_rdr_slot;
  logic                        dec_rdr_at;
  logic [       `LFE_VA_W-1:0] dec_rdr_pc;
  logic [       `LFE_VA_W-1:0] dec_rdr_target;
  logic [     `LFE_HOFF_W-1:0] dec_rdr_end_hoff;
  logic                        dec_rdr_taken;
  logic [     `LFE_XFER_W-1:0] dec_rdr_kind;
  logic                        trc_rdr_valid;
  logic [  `LFE_FTQ_IDX_W-1:0] trc_rdr_idx;
  logic [  `LFE_TC_LINES-1:0] tc_chg_vec;
  logic                        rep_valid;
  logic                        rep_none;
  logic                        rep_snap_valid;
  logic [       `LFE_VA_W-1:0] rep_target;
  logic                        rep_train;
  logic [      `LFE_BLK_W-1:0] rep_blk;
  logic [`LFE_GHIST_PTR_W-1:0] rep_hist_ptr;
  logic [ `LFE_BLK_HCNT_W-1:0] rep_hist_cnt;
  logic [`LFE_BLK_HBITS_W-1:0] rep_hist_bits;
  logic [                 1:0] rep_ras_op;
  logic [       `LFE_VA_W-1:0] rep_ras_addr;
  logic                        rep_tc_suppress;
  logic [  `LFE_FTQ_IDX_W-1:0] rep_idx;
  logic [     `LFE_SLOT_W-1:0] rep_slot;
  logic                        rep_at;
  logic                        trn_valid;
  logic [  `LFE_FTQ_IDX_W-1:0] trn_idx;
  logic [      `LFE_BLK_W-1:0] trn_blk;
  logic [       `LFE_VA_W-1:0] trn_fall;
  logic                        trn2_valid;
  logic [  `LFE_FTQ_IDX_W-1:0] trn2_idx;
  logic [      `LFE_BLK_W-1:0] trn2_blk;
  logic [       `LFE_VA_W-1:0] trn2_fall;

  always #5 clk = ~clk;

  lfe_ftq u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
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
      .s_commit_second     (s_commit_second),
      .bpu_wr_valid        (bpu_wr_valid),
      .bpu_wr_ready        (bpu_wr_ready),
      .bpu_wr_blk          (bpu_wr_blk),
      .bpu_wr_fall         (bpu_wr_fall),
      .bpu_wr_take         (bpu_wr_take),
      .bpu_wr2_valid       (bpu_wr2_valid),
      .bpu_wr2_ready       (bpu_wr2_ready),
      .bpu_wr2_blk         (bpu_wr2_blk),
      .bpu_wr2_fall        (bpu_wr2_fall),
      .fetch_valid         (fetch_valid),
      .fetch_ready         (fetch_ready),
      .fetch_idx           (fetch_idx),
      .fetch_blk           (fetch_blk),
      .fetch2_valid        (fetch2_valid),
      .fetch2_ready        (fetch2_ready),
      .fetch2_idx          (fetch2_idx),
      .fetch2_blk          (fetch2_blk),
      .pf_valid            (pf_valid),
      .pf_ready            (pf_ready),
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
      .trc_rdr_valid       (trc_rdr_valid),
      .trc_rdr_idx         (trc_rdr_idx),
      .tc_chg_vec          (tc_chg_vec),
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
      .trn_fall            (trn_fall),
      .trn2_valid          (trn2_valid),
      .trn2_blk            (trn2_blk),
      .trn2_fall           (trn2_fall)
  );

  // training indexes, read inside the FTQ because no unit takes them
  assign trn_idx  = u_dut.trn_idx_reg;
  assign trn2_idx = u_dut.trn2_idx_reg;

  // MODEL AND BOOKKEEPING
  lfe_ftq_model model;
  inputs_t in;
  expect_t expected;

  // What the back end has received: entries below deliver_seq were transferred. Decode
  // redirects name fetched entries from max(deliver_seq, decode_floor) up.
  longint unsigned deliver_seq;
  longint unsigned decode_floor;
  int max_slot[Depth];  // youngest slot still alive in the entry
  int live_end[Depth];  // end_hoff after the latest correction
  int pair_part[Depth];  // 1 or 2 for the older or younger of two writes in one cycle, else 0

  mode_e mode;
  int mode_cycles;
  longint unsigned cycle;
  longint unsigned last_progress;
  int reset_cycles;
  logic first_after_reset;
  int errors;
  int unsigned failures[string];
  string history[$];

  // coverage of the stimulus
  int unsigned covered[string];
  int unsigned training_latency[TrainingLatencyMax+1];
  string required[] = '{
      "full",
      "write while full",
      "empty",
      "fetch while empty",
      "redirect naming no entry",
      "redirect on the committing entry",
      "redirect branch taken",
      "redirect branch not taken",
      "redirect after",
      "redirect after transfer",
      "redirect at",
      "redirect at slot 0",
      "back-to-back redirects",
      "decode branch taken",
      "decode branch not taken",
      "decode at",
      "decode at slot 0",
      "decode dropped under back-end repair",
      "trace redirect",
      "trace redirect dropped under another repair",
      "trace entry corrected",
      "trace entry cut at",
      "call or return in repair",
      "bypass take",
      "trace mark",
      "no-entry repair with a snapshot",
      "commit in a repair cycle",
      "access after reset",
      "reset in traffic",
      "two writes",
      "second write refused for room",
      "second write while full",
      "two fetches",
      "second fetch not ready",
      "two commits",
      "second commit ignored without the first",
      "redirect on the younger committing entry",
      "redirect naming the older of a pair",
      "redirect naming the younger of a pair",
      "redirect naming a pair entry in a two-commit cycle",
      "decode redirect naming a pair entry",
      "trace redirect naming a pair entry",
      "bypass take with a second write",
      "second read-out corrected in its commit cycle"
  };

  // KNOBS FROM PLUSARGS
  int unsigned seed;
  int unsigned run_cycles;
  bit trace;

  // HELPERS
  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic int pick(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom_range(high - low, 0));
  endfunction

  function automatic va_t random_pc();
    return {32'h0, 32'h8000_0000 | ($urandom & 32'h000f_fffe)};
  endfunction

  function automatic va_t random_far_pc();
    return {$urandom, $urandom & 32'hffff_fffe};
  endfunction

  function automatic void count_event(string name);
    if (covered.exists(name)) covered[name]++;
    else covered[name] = 1;
  endfunction

  // Mismatches are counted by check, and the first few of each are printed with the inputs
  // of the cycles before them.
  function automatic void fail(string check, string what);
    errors++;
    if (failures.exists(check)) failures[check]++;
    else failures[check] = 1;
    if (failures[check] <= ReportedPerCheck) begin
      $display("ERROR cycle %0d: %s: %s", cycle, check, what);
      foreach (history[i]) $display("    %s", history[i]);
    end
  endfunction

  function automatic blk_t random_bits();
    logic [`LFE_BLK_W+31:0] wide;
    for (int k = 0; k < `LFE_BLK_W; k += 32) wide[k+:32] = $urandom;
    return wide[`LFE_BLK_W-1:0];
  endfunction

  function automatic logic [`LFE_XFER_W-1:0] random_transfer();
    return `LFE_XFER_W'(pick(int'(`LFE_XFER_COND), int'(`LFE_XFER_CORET)));
  endfunction

  // BLOCKS
  function automatic blk_t random_block();
    blk_t blk;
    va_t window;
    int offset;
    int end_hoff;
    logic taken;
    logic [`LFE_XFER_W-1:0] kind;

    blk = random_bits();
    if (chance(35)) return random_trace_block(blk);
    blk[`LFE_BLK_TRACE_BIT] = 1'b0;
    window = {random_pc()} & ~va_t'(31);
    offset = chance(10) ? 15 : pick(0, 15);
    end_hoff = chance(15) ? 17 : pick(offset + 1, 16);
    taken = chance(50);
    kind = taken ? random_transfer() : (chance(50) ? `LFE_XFER_COND : `LFE_XFER_NONE);
    blk[`LFE_BLK_START_LSB+:`LFE_VA_W] = window + va_t'(2 * offset);
    blk = with_exit(blk, `LFE_HOFF_W'(end_hoff), taken, kind,
                    taken ? random_pc() : window + va_t'(2 * end_hoff));
    return blk;
  endfunction

  // A trace block: one to eight micro-ops, records in slot order inside the length, and a
  // line named by set and way.
  function automatic blk_t random_trace_block(blk_t blk);
    int len = pick(1, `LFE_TC_UOPS);
    int slot = 0;
    blk[`LFE_BLK_TRACE_BIT] = 1'b1;
    blk[`LFE_BLK_START_LSB+:`LFE_VA_W] = random_pc();
    blk[`LFE_BLK_TLEN_LSB+:`LFE_TC_LEN_W] = `LFE_TC_LEN_W'(len);
    blk[`LFE_BLK_TSET_LSB+:`LFE_TC_SET_W] = `LFE_TC_SET_W'(pick(0, 3));
    for (int r = 0; r < `LFE_XRECS; r++) begin
      logic [`LFE_XREC_W-1:0] rec = `LFE_XREC_W'($urandom);
      rec[`LFE_XREC_VALID_BIT] = slot < len && chance(70);
      rec[`LFE_XREC_POS_LSB+:`LFE_XREC_POS_W] = `LFE_XREC_POS_W'(slot < len ? pick(slot, len - 1) : slot);
      if (rec[`LFE_XREC_VALID_BIT]) slot = xrec_pos(rec) + 1;
      blk[`LFE_BLK_XREC_LSB+r*`LFE_XREC_W+:`LFE_XREC_W] = rec;
    end
    return with_exit(blk, `LFE_HOFF_W'($urandom), chance(50), random_transfer(), random_pc());
  endfunction

  function automatic int slots_of(blk_t blk);
    int halfwords = int'(blk_end(blk)) - int'((blk_start(blk) - window_of(blk_start(blk))) >> 1);
    if (blk_trace(blk)) return blk_tlen(blk);
    return halfwords > `LFE_MAX_BLOCK_INSNS ? `LFE_MAX_BLOCK_INSNS : halfwords;
  endfunction

  // A PC for the micro-op at slot in an entry that ends at live_end. Slot 0 is the block start.
  function automatic void named_pc(input longint unsigned seq, inout int slot, output va_t pc,
                                   output logic rvc);
    blk_t blk = model.entry_at(seq);
    va_t  start = blk_start(blk);
    va_t  window = window_of(start);
    va_t  limit = window + va_t'(2 * live_end[pos(seq)]);
    va_t  last = limit - 2 > window + 30 ? window + 30 : limit - 2;
    int   choices;

    if (blk_trace(blk)) begin
      pc  = slot == 0 ? start : random_pc();
      rvc = chance(50);
      return;
    end
    if (slot != 0 && last < start + 2) slot = 0;
    if (slot == 0) begin
      pc = start;
    end else begin
      choices = int'((last - start - 2) >> 1);
      pc = start + 2 + va_t'(2 * pick(0, choices));
    end
    rvc = pc + 4 > limit ? 1'b1 : chance(50);
  endfunction

  // STIMULUS
  function automatic void idle_inputs();
    s_redirect_valid     = 1'b0;
    s_redirect_kind      = '0;
    s_redirect_ftq_valid = 1'b0;
    s_redirect_ftq_idx   = '0;
    s_redirect_slot      = '0;
    s_redirect_pc        = '0;
    s_redirect_rvc       = 1'b0;
    s_redirect_xfer      = '0;
    s_redirect_taken     = 1'b0;
    s_redirect_target    = '0;
    s_commit_valid       = 1'b0;
    s_commit_ftq_idx     = '0;
    bpu_wr_valid         = 1'b0;
    bpu_wr_blk           = '0;
    fetch_ready          = 1'b0;
    pf_ready             = 1'b0;
    dec_rdr_valid        = 1'b0;
    dec_rdr_idx          = '0;
    dec_rdr_slot         = '0;
    dec_rdr_at           = 1'b0;
    dec_rdr_pc           = '0;
    dec_rdr_target       = '0;
    dec_rdr_end_hoff     = '0;
    dec_rdr_taken        = 1'b0;
    dec_rdr_kind         = '0;
    bpu_wr_fall          = '0;
    bpu_wr_take          = 1'b0;
    s_commit_second      = 1'b0;
    bpu_wr2_valid        = 1'b0;
    bpu_wr2_blk          = '0;
    bpu_wr2_fall         = '0;
    fetch2_ready         = 1'b0;
    trc_rdr_valid        = 1'b0;
    trc_rdr_idx          = '0;
    tc_chg_vec           = '0;
  endfunction

  // Every input toggles at random in reset, because all of it must be ignored.
  function automatic void junk_inputs();
    blk_t blk = random_bits();
    s_redirect_valid     = chance(50);
    s_redirect_kind      = `LFE_RDR_KIND_W'($urandom);
    s_redirect_ftq_valid = chance(50);
    s_redirect_ftq_idx   = `LFE_FTQ_IDX_W'($urandom);
    s_redirect_slot      = `LFE_SLOT_W'($urandom);
    s_redirect_pc        = random_far_pc();
    s_redirect_rvc       = chance(50);
    s_redirect_xfer      = `LFE_XFER_W'($urandom);
    s_redirect_taken     = chance(50);
    s_redirect_target    = random_far_pc();
    s_commit_valid       = chance(50);
    s_commit_ftq_idx     = `LFE_FTQ_IDX_W'($urandom);
    bpu_wr_valid         = chance(50);
    bpu_wr_blk           = blk;
    fetch_ready          = chance(50);
    pf_ready             = chance(50);
    dec_rdr_valid        = chance(50);
    dec_rdr_idx          = `LFE_FTQ_IDX_W'($urandom);
    dec_rdr_slot         = `LFE_SLOT_W'($urandom);
    dec_rdr_at           = chance(50);
    dec_rdr_pc           = random_far_pc();
    dec_rdr_target       = random_far_pc();
    dec_rdr_end_hoff     = `LFE_HOFF_W'($urandom);
    dec_rdr_taken        = chance(50);
    dec_rdr_kind         = `LFE_XFER_W'($urandom);
    bpu_wr_fall          = random_far_pc();
    bpu_wr_take          = bpu_wr_valid && chance(50);
    s_commit_second      = chance(50);
    bpu_wr2_valid        = chance(50);
    bpu_wr2_blk          = random_bits();
    bpu_wr2_fall         = random_far_pc();
    fetch2_ready         = chance(50);
    trc_rdr_valid        = chance(50);
    trc_rdr_idx          = `LFE_FTQ_IDX_W'($urandom);
    for (int k = 0; k < `LFE_TC_LINES; k += 32) tc_chg_vec[k+:32] = $urandom;
  endfunction

  function automatic void choose_mode();
    if (mode_cycles > 0) begin
      mode_cycles--;
      return;
    end
    mode        = mode_e'(pick(0, 3));
    mode_cycles = pick(200, 1500);
    count_event($sformatf("mode %s", mode.name()));
  endfunction

  function automatic void drive_decode_redirect();
    longint unsigned low = deliver_seq > decode_floor ? deliver_seq : decode_floor;
    longint unsigned seq;
    blk_t blk;
    va_t window;
    va_t start;
    int slot;
    int end_hoff;

    if (model.fetch_seq <= low) return;
    seq    = low + longint'(pick(0, int'(model.fetch_seq - low) - 1));
    blk    = model.entry_at(seq);
    start  = blk_start(blk);
    window = window_of(start);

    // predecode sees window blocks only
    if (blk_trace(blk)) return;
    dec_rdr_valid = 1'b1;
    dec_rdr_idx   = lfe_ftq_model::index_of(seq);
    if (chance(25) && start <= window + 30) begin
      // straddling last instruction without a continuation
      dec_rdr_at       = 1'b1;
      dec_rdr_pc       = window + 30;
      slot             = start == window + 30 ? 0 : pick(1, `LFE_MAX_BLOCK_INSNS - 1);
      dec_rdr_end_hoff = `LFE_HOFF_STRADDLE;
      dec_rdr_taken    = 1'b0;
      dec_rdr_kind     = `LFE_XFER_NONE;
      dec_rdr_target   = window + 30;
    end else begin
      dec_rdr_at = 1'b0;
      slot       = pick(0, `LFE_MAX_BLOCK_INSNS - 1);
      if (slot == 0 || start == window + 30) begin
        slot       = 0;
        dec_rdr_pc = start;
      end else begin
        dec_rdr_pc = start + 2 + va_t'(2 * pick(0, int'((window + 28 - start) >> 1)));
      end
      end_hoff         = int'((dec_rdr_pc - window) >> 1) + (chance(50) ? 1 : 2);
      dec_rdr_end_hoff = `LFE_HOFF_W'(end_hoff);
      dec_rdr_taken    = chance(60);
      dec_rdr_kind     = dec_rdr_taken ? random_transfer() : `LFE_XFER_COND;
      dec_rdr_target   = dec_rdr_taken ? random_pc() : window + va_t'(2 * end_hoff);
    end
    dec_rdr_slot = `LFE_SLOT_W'(slot);
  endfunction

  // A trace entry that fetch has taken and not delivered finds another name in the data array.
  function automatic void drive_trace_redirect();
    longint unsigned low = deliver_seq > decode_floor ? deliver_seq : decode_floor;
    longint unsigned seq;
    if (model.fetch_seq <= low) return;
    seq = low + longint'(pick(0, int'(model.fetch_seq - low) - 1));
    if (!blk_trace(model.entry_at(seq))) return;
    trc_rdr_valid = 1'b1;
    trc_rdr_idx   = lfe_ftq_model::index_of(seq);
  endfunction

  // Lines killed or rewritten: mostly the lines of the live trace entries.
  function automatic void drive_changes();
    blk_t blk;
    int roll = pick(0, 99);
    if (roll < 2) begin
      tc_chg_vec = '1;
    end else if (roll < 60 && model.count() != 0) begin
      blk = model.entry_at(model.commit_seq + longint'(pick(0, int'(model.count()) - 1)));
      tc_chg_vec[{blk[`LFE_BLK_TSET_LSB+:`LFE_TC_SET_W], blk[`LFE_BLK_TWAY_LSB+:`LFE_TC_WAY_W]}] = 1'b1;
    end else begin
      tc_chg_vec[pick(0, `LFE_TC_LINES - 1)] = 1'b1;
    end
  endfunction

  // A delivered, uncommitted entry from low up that one two-write cycle wrote, if any.
  function automatic bit pick_pair_entry(longint unsigned low, output longint unsigned seq);
    longint unsigned found[$];
    for (longint unsigned m = low; m < deliver_seq; m++) begin
      if (pair_part[pos(m)] != 0) found.push_back(m);
    end
    if (found.size() == 0) return 1'b0;
    seq = found[pick(0, found.size() - 1)];
    return 1'b1;
  endfunction

  // With two commits in the cycle only the younger committing entry or a later one may be
  // named, because a redirect at the older one would squash the younger.
  function automatic void drive_back_end_redirect(int commits);
    longint unsigned low = model.commit_seq + (commits == 2 ? 1 : 0);
    longint unsigned seq;
    int slot;
    int choice;
    va_t pc;
    logic rvc;

    s_redirect_valid  = 1'b1;
    s_redirect_target = random_pc();
    if (chance(8) || deliver_seq == model.commit_seq) begin
      s_redirect_ftq_valid = 1'b0;
      s_redirect_ftq_idx   = `LFE_FTQ_IDX_W'($urandom);
      s_redirect_kind      = `LFE_RDR_KIND_W'(pick(0, 2));
      s_redirect_slot      = `LFE_SLOT_W'($urandom);
      s_redirect_pc        = random_pc();
      return;
    end

    if (commits != 0 && chance(40)) seq = model.commit_seq + longint'(commits) - 1;
    else if (!(chance(40) && pick_pair_entry(low, seq)))
      seq = low + longint'(pick(0, int'(deliver_seq - low) - 1));
    slot = pick(0, max_slot[pos(seq)]);
    named_pc(seq, slot, pc, rvc);

    s_redirect_ftq_valid = 1'b1;
    s_redirect_ftq_idx   = lfe_ftq_model::index_of(seq);
    s_redirect_slot      = `LFE_SLOT_W'(slot);
    s_redirect_pc        = pc;
    s_redirect_rvc       = rvc;

    choice               = pick(0, 9);
    if (choice < 5) begin
      s_redirect_kind = `LFE_RDR_BRANCH;
      if (chance(10)) begin
        // a non-transfer that was predicted taken
        s_redirect_xfer  = `LFE_XFER_NONE;
        s_redirect_taken = 1'b0;
      end else begin
        s_redirect_xfer  = random_transfer();
        s_redirect_taken = s_redirect_xfer == `LFE_XFER_COND ? chance(50) : 1'b1;
      end
      if (!s_redirect_taken) s_redirect_target = pc + (rvc ? 64'd2 : 64'd4);
    end else if (choice < 7) begin
      s_redirect_kind = `LFE_RDR_AFTER;
      if (chance(50)) begin
        s_redirect_xfer  = `LFE_XFER_NONE;
        s_redirect_taken = 1'b0;
      end else begin
        // a transfer behind which fetch restarts for another reason
        s_redirect_xfer  = random_transfer();
        s_redirect_taken = s_redirect_xfer == `LFE_XFER_COND ? chance(50) : 1'b1;
        if (!s_redirect_taken) s_redirect_target = pc + (rvc ? 64'd2 : 64'd4);
      end
    end else begin
      s_redirect_kind  = `LFE_RDR_AT;
      s_redirect_xfer  = `LFE_XFER_NONE;
      s_redirect_taken = 1'b0;
      if (commits != 0 && seq == model.commit_seq + longint'(commits) - 1 && slot == 0) begin
        // an entry that commits keeps its first micro-op
        s_redirect_kind  = `LFE_RDR_BRANCH;
        s_redirect_xfer  = `LFE_XFER_JAL;
        s_redirect_taken = 1'b1;
      end else if (chance(50)) begin
        s_redirect_target = pc;
      end
    end
  endfunction

  function automatic void drive_inputs();
    int   write_pct;
    int   fetch_pct;
    int   commit_pct;
    int   deliver_pct;
    int   redirect_pmil;
    int   decode_pmil;
    int   pair_pct;
    int   fetch2_pct;
    int   commit2_pct;
    int   commits;

    idle_inputs();
    choose_mode();
    case (mode)
      ModeFill: begin
        write_pct = 90;
        fetch_pct = 15;
        commit_pct = 10;
        deliver_pct = 30;
        redirect_pmil = 5;
        decode_pmil = 5;
        pair_pct = 60;
        fetch2_pct = 30;
        commit2_pct = 30;
      end
      ModeDrain: begin
        write_pct = 10;
        fetch_pct = 90;
        commit_pct = 80;
        deliver_pct = 90;
        redirect_pmil = 5;
        decode_pmil = 5;
        pair_pct = 20;
        fetch2_pct = 70;
        commit2_pct = 70;
      end
      ModeRedirects: begin
        write_pct = 70;
        fetch_pct = 70;
        commit_pct = 50;
        deliver_pct = 70;
        redirect_pmil = 150;
        decode_pmil = 120;
        pair_pct = 50;
        fetch2_pct = 50;
        commit2_pct = 50;
      end
      default: begin
        write_pct = 60;
        fetch_pct = 60;
        commit_pct = 40;
        deliver_pct = 60;
        redirect_pmil = 30;
        decode_pmil = 30;
        pair_pct = 40;
        fetch2_pct = 50;
        commit2_pct = 40;
      end
    endcase

    bpu_wr_valid = chance(write_pct);
    bpu_wr_blk   = random_block();
    bpu_wr_fall  = random_far_pc();
    fetch_ready  = chance(fetch_pct);
    pf_ready     = chance(50);
    // the younger of two writes is mostly the second trace block of a pair
    bpu_wr2_valid = bpu_wr_valid && chance(pair_pct);
    bpu_wr2_blk   = chance(70) ? random_trace_block(random_bits()) : random_block();
    bpu_wr2_fall  = random_far_pc();
    fetch2_ready  = fetch_ready && chance(fetch2_pct);
    bpu_wr_take  = bpu_wr_valid && model.fetch_seq == model.bpu_seq && chance(40);
    if (chance(5)) drive_changes();

    // first cycle after reset: every input that may carry an access does
    if (first_after_reset) begin
      bpu_wr_valid         = 1'b1;
      bpu_wr2_valid        = 1'b1;
      fetch_ready          = 1'b1;
      fetch2_ready         = 1'b1;
      pf_ready             = 1'b1;
      s_commit_second      = 1'b1;
      s_redirect_valid     = 1'b1;
      s_redirect_ftq_valid = 1'b0;
      s_redirect_kind      = `LFE_RDR_AT;
      s_redirect_target    = random_pc();
      count_event("access after reset");
      return;
    end

    commits = 0;
    if (model.commit_seq < deliver_seq && chance(commit_pct)) begin
      commits          = model.commit_seq + 1 < deliver_seq && chance(commit2_pct) ? 2 : 1;
      s_commit_valid   = 1'b1;
      s_commit_ftq_idx = lfe_ftq_model::index_of(model.commit_seq);
      s_commit_second  = commits == 2;
    end else if (chance(3)) begin
      s_commit_second = 1'b1;
    end

    if ($urandom_range(999, 0) < decode_pmil) drive_decode_redirect();
    if ($urandom_range(999, 0) < decode_pmil) drive_trace_redirect();
    if ($urandom_range(999, 0) < redirect_pmil || (commits != 0 && chance(3))) begin
      drive_back_end_redirect(commits);
    end

    // deliver fetched entries in order, outside redirect cycles
    if (!s_redirect_valid && !model.rdr_valid && !dec_rdr_valid && !trc_rdr_valid &&
        deliver_seq < model.fetch_seq && chance(
            deliver_pct
        )) begin
      deliver_seq++;
    end
  endfunction

  // Bookkeeping that follows the cycle's inputs, applied with the model step.
  function automatic void follow_inputs(expect_t e);
    longint unsigned seq;
    longint unsigned point;
    int slot;
    int end_hoff;
    int commits = !s_commit_valid ? 0 : (s_commit_second ? 2 : 1);

    if (e.rep_from_decode) begin
      seq  = model.seq_of(dec_rdr_idx);
      if (pair_part[pos(seq)] != 0) count_event("decode redirect naming a pair entry");
      slot = int'(dec_rdr_slot);
      if (dec_rdr_at) begin
        max_slot[pos(seq)] = slot - 1;
        live_end[pos(seq)] = int'((dec_rdr_pc - window_of(blk_start(model.entry_at(seq)))) >> 1);
        decode_floor       = slot == 0 ? seq : seq + 1;
        count_event(slot == 0 ? "decode at slot 0" : "decode at");
      end else begin
        max_slot[pos(seq)] = slot;
        live_end[pos(seq)] = int'(dec_rdr_end_hoff);
        decode_floor       = seq + 1;
        count_event(dec_rdr_taken ? "decode branch taken" : "decode branch not taken");
      end
    end else if (dec_rdr_valid) begin
      count_event("decode dropped under back-end repair");
    end

    if (e.rep_from_trace) begin
      seq = model.seq_of(trc_rdr_idx);
      if (pair_part[pos(seq)] != 0) count_event("trace redirect naming a pair entry");
      decode_floor = seq;
      if (deliver_seq > seq) deliver_seq = seq;
      count_event("trace redirect");
    end else if (trc_rdr_valid) begin
      count_event("trace redirect dropped under another repair");
    end
    if (e.rep_entry && e.rep_ras_op != RasNone) count_event("call or return in repair");
    if (e.rep_valid && e.rep_none && e.rep_snap_valid) count_event("no-entry repair with a snapshot");
    if (bpu_wr_take && e.bpu_wr_ready) count_event("bypass take");
    if (bpu_wr_take && bpu_wr2_valid && e.bpu_wr2_ready) count_event("bypass take with a second write");
    if (bpu_wr2_valid && e.bpu_wr2_ready) count_event("two writes");
    if (bpu_wr2_valid && e.bpu_wr_ready && !e.bpu_wr2_ready) count_event("second write refused for room");
    if (bpu_wr2_valid && model.full()) count_event("second write while full");
    if (fetch2_ready && e.fetch_check && e.fetch2_valid) count_event("two fetches");
    if (fetch_ready && !fetch2_ready && e.fetch_check && e.fetch2_valid) count_event("second fetch not ready");
    if (commits == 2) count_event("two commits");
    if (s_commit_second && !s_commit_valid) count_event("second commit ignored without the first");
    for (longint unsigned m = model.fetch_seq; m < model.bpu_seq; m++) begin
      if (lfe_ftq_model::names_changed(model.entry_at(m), tc_chg_vec)) count_event("trace mark");
    end

    if (s_redirect_valid) begin
      if (model.rdr_valid) count_event("back-to-back redirects");
      if (!s_redirect_ftq_valid) begin
        point = model.commit_seq + longint'(commits);
        count_event("redirect naming no entry");
      end else begin
        seq  = model.seq_of(s_redirect_ftq_idx);
        slot = int'(s_redirect_slot);
        if (commits != 0 && seq == model.commit_seq + longint'(commits) - 1)
          count_event("redirect on the committing entry");
        if (commits == 2 && seq == model.commit_seq + 1)
          count_event("redirect on the younger committing entry");
        if (pair_part[pos(seq)] == 1) count_event("redirect naming the older of a pair");
        if (pair_part[pos(seq)] == 2) count_event("redirect naming the younger of a pair");
        if (pair_part[pos(seq)] != 0 && commits == 2)
          count_event("redirect naming a pair entry in a two-commit cycle");
        if (blk_trace(model.entry_at(seq))) begin
          count_event(s_redirect_kind == `LFE_RDR_AT ? "trace entry cut at" : "trace entry corrected");
        end
        case (s_redirect_kind)
          `LFE_RDR_AT: begin
            point = slot == 0 ? seq : seq + 1;
            max_slot[pos(seq)] = slot - 1;
            live_end[pos(seq)] =
                int'((s_redirect_pc - window_of(blk_start(model.entry_at(seq)))) >> 1);
            count_event(slot == 0 ? "redirect at slot 0" : "redirect at");
          end
          default: begin
            point = seq + 1;
            max_slot[pos(seq)] = slot;
            end_hoff = int'((s_redirect_pc + (s_redirect_rvc ? 2 : 4) -
                             window_of(blk_start(model.entry_at(seq)))) >> 1);
            live_end[pos(seq)] = end_hoff;
            count_event(
                s_redirect_kind == `LFE_RDR_AFTER ?
                  (s_redirect_xfer == `LFE_XFER_NONE ? "redirect after" : "redirect after transfer") :
                  s_redirect_taken ? "redirect branch taken" : "redirect branch not taken");
          end
        endcase
      end
      if (deliver_seq > point) deliver_seq = point;
      decode_floor = point;
    end

    if (model.full()) count_event("full");
    if (model.full() && bpu_wr_valid) count_event("write while full");
    if (model.count() == 0) count_event("empty");
    if (model.count() == 0 && fetch_ready) count_event("fetch while empty");
    if (s_commit_valid && e.rep_valid) count_event("commit in a repair cycle");
  endfunction

  function automatic void note_accepted_write(longint unsigned bpu_before);
    blk_t blk;
    int written;
    if (model.bpu_seq <= bpu_before) return;
    written = int'(model.bpu_seq - bpu_before);
    for (int w = 0; w < written; w++) begin
      blk = model.entry_at(bpu_before + longint'(w));
      max_slot[pos(bpu_before+longint'(w))] = slots_of(blk) - 1;
      live_end[pos(bpu_before+longint'(w))] = int'(blk_end(blk));
      pair_part[pos(bpu_before+longint'(w))] = written == 2 ? w + 1 : 0;
    end
  endfunction

  // CHECKS
  function automatic void check_outputs(expect_t e);
    longint unsigned seq;

    // Outputs in reset are only counted, because the unit ports have no reset rule of their
    // own. Whether the inputs were ignored shows in the cycles after reset.
    if (!rst_n) begin
      if (reset_cycles > 1) begin
        if (bpu_wr_ready) count_event("reset: bpu_wr_ready high");
        if (fetch_valid) count_event("reset: fetch_valid high");
        if (fetch2_valid) count_event("reset: fetch2_valid high");
        if (bpu_wr2_ready) count_event("reset: bpu_wr2_ready high");
        if (trn2_valid) count_event("reset: trn2_valid high");
        if (pf_valid) count_event("reset: pf_valid high");
        if (rep_valid) count_event("reset: rep_valid high");
        if (trn_valid) count_event("reset: trn_valid high");
      end
      return;
    end

    if (bpu_wr_ready !== e.bpu_wr_ready) begin
      fail("bpu_wr_ready", $sformatf(
           "bpu_wr_ready %b, expected %b (count %0d, repair %b)",
           bpu_wr_ready,
           e.bpu_wr_ready,
           model.count(),
           e.rep_valid
           ));
    end

    if (bpu_wr2_ready !== e.bpu_wr2_ready) begin
      fail("bpu_wr2_ready", $sformatf(
           "bpu_wr2_ready %b, expected %b (count %0d, repair %b)",
           bpu_wr2_ready,
           e.bpu_wr2_ready,
           model.count(),
           e.rep_valid
           ));
    end

    if (e.fetch_check) begin
      if (fetch2_valid !== e.fetch2_valid) begin
        fail("fetch2_valid", $sformatf("fetch2_valid %b, expected %b", fetch2_valid, e.fetch2_valid));
      end else if (e.fetch2_valid && (fetch2_idx !== e.fetch2_idx || fetch2_blk !== e.fetch2_blk)) begin
        fail("fetch2_idx/fetch2_blk", $sformatf(
             "fetch2 idx %0d blk %h, expected idx %0d blk %h",
             fetch2_idx,
             fetch2_blk,
             e.fetch2_idx,
             e.fetch2_blk
             ));
      end
    end

    if (e.fetch_check) begin
      if (fetch_valid !== e.fetch_valid) begin
        fail("fetch_valid", $sformatf("fetch_valid %b, expected %b", fetch_valid, e.fetch_valid));
      end else if (e.fetch_valid && (fetch_idx !== e.fetch_idx || fetch_blk !== e.fetch_blk)) begin
        fail("fetch_idx/fetch_blk", $sformatf(
             "fetch idx %0d blk %h, expected idx %0d blk %h",
             fetch_idx,
             fetch_blk,
             e.fetch_idx,
             e.fetch_blk
             ));
      end
    end

    if (pf_valid) count_event("prefetch entry offered");
    if (pf_valid && !e.rep_valid) begin
      seq = model.seq_of(pf_idx);
      if (seq >= model.bpu_seq) begin
        fail("pf_idx", $sformatf(
             "pf_idx %0d names no live entry (%0d live from index %0d)",
             pf_idx,
             model.count(),
             lfe_ftq_model::index_of(
                 model.commit_seq
             )
             ));
      end else if (pf_blk !== model.entry_at(seq)) begin
        fail("pf_blk", $sformatf(
             "pf_blk of index %0d is %h, expected %h", pf_idx, pf_blk, model.entry_at(seq)));
      end
    end

    if (rep_valid !== e.rep_valid) begin
      fail("rep_valid", $sformatf("rep_valid %b, expected %b", rep_valid, e.rep_valid));
      return;
    end
    if (!e.rep_valid) return;

    if (rep_none !== e.rep_none || rep_target !== e.rep_target) begin
      fail("rep_none/rep_target", $sformatf(
           "rep_none %b rep_target %h, expected %b %h",
           rep_none,
           rep_target,
           e.rep_none,
           e.rep_target
           ));
    end
    if (e.rep_none && (rep_train || rep_hist_cnt != 0 || rep_ras_op != RasNone)) begin
      fail("repair of a redirect naming no entry", $sformatf(
           "redirect naming no entry: rep_train %b rep_hist_cnt %0d rep_ras_op %0d, expected 0 0 0",
           rep_train,
           rep_hist_cnt,
           rep_ras_op
           ));
    end
    if (rep_tc_suppress !== e.rep_tc_suppress) begin
      fail("rep_tc_suppress", $sformatf(
           "rep_tc_suppress %b, expected %b", rep_tc_suppress, e.rep_tc_suppress));
    end
    if (rep_snap_valid !== e.rep_snap_valid) begin
      fail("rep_snap_valid", $sformatf(
           "rep_snap_valid %b, expected %b", rep_snap_valid, e.rep_snap_valid));
    end else if (e.rep_snap_valid) begin
      if (rep_hist_ptr !== e.rep_hist_ptr) begin
        fail("rep_hist_ptr", $sformatf(
             "rep_hist_ptr %h, expected %h (snapshot)", rep_hist_ptr, e.rep_hist_ptr));
      end
      if ((rep_blk & snapshot_mask()) !== (e.rep_snap_blk & snapshot_mask())) begin
        fail("rep_blk snapshot", "folded history or return-stack checkpoint differs");
      end
    end
    if (!e.rep_entry) return;

    if (rep_idx !== e.rep_idx || rep_slot !== e.rep_slot || rep_at !== e.rep_at) begin
      fail("rep_idx/rep_slot/rep_at", $sformatf(
           "rep_idx %0d slot %0d at %b, expected %0d %0d %b",
           rep_idx,
           rep_slot,
           rep_at,
           e.rep_idx,
           e.rep_slot,
           e.rep_at
           ));
    end
    if (rep_hist_cnt !== e.rep_hist_cnt ||
        (rep_hist_bits & ~({`LFE_BLK_HBITS_W{1'b1}} << (2 * e.rep_hist_cnt))) !== e.rep_hist_bits) begin
      fail("rep_hist_cnt/rep_hist_bits", $sformatf(
           "rep_hist_cnt %0d bits %b, expected %0d %b",
           rep_hist_cnt,
           rep_hist_bits,
           e.rep_hist_cnt,
           e.rep_hist_bits
           ));
    end
    if (rep_ras_op !== e.rep_ras_op || (e.rep_ras_op != RasNone && rep_ras_addr !== e.rep_ras_addr)) begin
      fail("rep_ras_op/rep_ras_addr", $sformatf(
           "rep_ras_op %0d addr %h, expected %0d %h",
           rep_ras_op,
           rep_ras_addr,
           e.rep_ras_op,
           e.rep_ras_addr
           ));
    end
    if (e.rep_from_trace) return;
    if (rep_train !== e.rep_train) begin
      fail("rep_train", $sformatf(
           "rep_train %b, expected %b (%s)",
           rep_train,
           e.rep_train,
           e.rep_from_decode ? "decode redirect" : "back-end redirect"
           ));
    end else if (e.rep_train && e.rep_window &&
                 (rep_blk & training_mask()) !== (e.rep_blk & training_mask())) begin
      fail("rep_blk", $sformatf(
           "rep_blk start %h end %0d taken %b kind %0d next %h, expected %h %0d %b %0d %h",
           blk_start(
               rep_blk
           ),
           blk_end(
               rep_blk
           ),
           blk_taken(
               rep_blk
           ),
           blk_kind(
               rep_blk
           ),
           blk_next(
               rep_blk
           ),
           blk_start(
               e.rep_blk
           ),
           blk_end(
               e.rep_blk
           ),
           blk_taken(
               e.rep_blk
           ),
           blk_kind(
               e.rep_blk
           ),
           blk_next(
               e.rep_blk
           )
           ));
    end
  endfunction

  // One read-out against the oldest commit still waiting for it.
  function automatic void check_readout(string port, logic [`LFE_FTQ_IDX_W-1:0] idx, blk_t blk,
                                        va_t fall_addr);
    training_t t;
    if (model.training.size() == 0) begin
      fail({port, " extra"}, $sformatf("%s for index %0d with no commit outstanding", port, idx));
      return;
    end
    t = model.training.pop_front();
    training_latency[int'(cycle-t.cycle)]++;
    if (port == "trn2" && t.redirected != "") count_event("second read-out corrected in its commit cycle");
    if (fall_addr !== t.fall) begin
      fail({port, " fall"}, $sformatf("%s fall %h, expected %h", port, fall_addr, t.fall));
    end
    if (idx !== t.idx || blk !== t.blk) begin
      fail(
          t.redirected != "" ? {port, " blk of an entry named in its commit cycle by a redirect ", t.redirected} :
           t.corrected_by != "" ? {port, " blk of an entry corrected by ", t.corrected_by} :
           {port, " idx/blk"},
          $sformatf(
          "%s idx %0d blk start %h end %0d taken %b kind %0d next %h, expected idx %0d start %h end %0d taken %b kind %0d next %h%s",
          port,
          idx,
          blk_start(blk),
          blk_end(blk),
          blk_taken(blk),
          blk_kind(blk),
          blk_next(blk),
          t.idx,
          blk_start(t.blk),
          blk_end(t.blk),
          blk_taken(t.blk),
          blk_kind(t.blk),
          blk_next(t.blk),
          t.corrected_by != "" ? {" (corrected by ", t.corrected_by, ")"} : ""
          ));
    end
  endfunction

  // The older committed entry is read out on trn_*, and the younger of two on trn2_*.
  function automatic void check_training();
    if (!rst_n) return;
    while (model.training.size() != 0 && model.training[0].cycle + longint'(TrainingLatencyMax) < cycle) begin
      fail("trn_valid missing", $sformatf(
           "no read-out for the commit of index %0d in cycle %0d",
           model.training[0].idx,
           model.training[0].cycle
           ));
      void'(model.training.pop_front());
    end
    if (trn2_valid && !trn_valid) begin
      fail("trn2_valid alone", $sformatf("trn2_valid for index %0d without trn_valid", trn2_idx));
    end
    if (trn_valid) check_readout("trn", trn_idx, trn_blk, trn_fall);
    if (trn2_valid) check_readout("trn2", trn2_idx, trn2_blk, trn2_fall);
  endfunction

  function automatic void record_history();
    string line;
    line = $sformatf("cycle %0d: rst_n %b", cycle, rst_n);
    if (s_redirect_valid) begin
      line = {
        line,
        $sformatf(
            " | redirect kind %0d named %b idx %0d slot %0d pc %h rvc %b xfer %0d taken %b target %h",
            s_redirect_kind,
            s_redirect_ftq_valid,
            s_redirect_ftq_idx,
            s_redirect_slot,
            s_redirect_pc,
            s_redirect_rvc,
            s_redirect_xfer,
            s_redirect_taken,
            s_redirect_target
        )
      };
    end
    if (s_commit_valid) line = {line, $sformatf(" | commit %0d second %b", s_commit_ftq_idx, s_commit_second)};
    if (dec_rdr_valid) begin
      line = {
        line,
        $sformatf(
            " | decode idx %0d slot %0d at %b pc %h end %0d taken %b kind %0d target %h",
            dec_rdr_idx,
            dec_rdr_slot,
            dec_rdr_at,
            dec_rdr_pc,
            dec_rdr_end_hoff,
            dec_rdr_taken,
            dec_rdr_kind,
            dec_rdr_target
        )
      };
    end
    if (bpu_wr_valid) begin
      line = {line, $sformatf(" | write ready %b second %b ready %b", bpu_wr_ready, bpu_wr2_valid, bpu_wr2_ready)};
    end
    if (fetch_ready) begin
      line = {line, $sformatf(" | fetch valid %b idx %0d second ready %b valid %b",
                              fetch_valid, fetch_idx, fetch2_ready, fetch2_valid)};
    end
    line = {
      line,
      $sformatf(
          " | model commit %0d fetch %0d bpu %0d", model.commit_seq, model.fetch_seq, model.bpu_seq
      )
    };
    if (trace) $display("%s", line);
    history.push_back(line);
    if (history.size() > HistoryDepth) void'(history.pop_front());
  endfunction

  function automatic inputs_t sample_inputs();
    inputs_t sample;
    sample.rst_n              = rst_n;
    sample.redirect_valid     = s_redirect_valid;
    sample.redirect_kind      = s_redirect_kind;
    sample.redirect_ftq_valid = s_redirect_ftq_valid;
    sample.redirect_ftq_idx   = s_redirect_ftq_idx;
    sample.redirect_slot      = s_redirect_slot;
    sample.redirect_pc        = s_redirect_pc;
    sample.redirect_rvc       = s_redirect_rvc;
    sample.redirect_xfer      = s_redirect_xfer;
    sample.redirect_taken     = s_redirect_taken;
    sample.redirect_target    = s_redirect_target;
    sample.commit_valid       = s_commit_valid;
    sample.commit_ftq_idx     = s_commit_ftq_idx;
    sample.commit_second      = s_commit_second;
    sample.bpu_wr2_valid      = bpu_wr2_valid;
    sample.bpu_wr2_blk        = bpu_wr2_blk;
    sample.bpu_wr2_fall       = bpu_wr2_fall;
    sample.fetch2_ready       = fetch2_ready;
    sample.bpu_wr_valid       = bpu_wr_valid;
    sample.bpu_wr_blk         = bpu_wr_blk;
    sample.fetch_ready        = fetch_ready;
    sample.pf_ready           = pf_ready;
    sample.dec_valid          = dec_rdr_valid;
    sample.dec_idx            = dec_rdr_idx;
    sample.dec_slot           = dec_rdr_slot;
    sample.dec_at             = dec_rdr_at;
    sample.dec_pc             = dec_rdr_pc;
    sample.dec_target         = dec_rdr_target;
    sample.dec_end_hoff       = dec_rdr_end_hoff;
    sample.dec_taken          = dec_rdr_taken;
    sample.dec_kind           = dec_rdr_kind;
    sample.bpu_wr_fall        = bpu_wr_fall;
    sample.bpu_wr_take        = bpu_wr_take;
    sample.trc_valid          = trc_rdr_valid;
    sample.trc_idx            = trc_rdr_idx;
    sample.tc_chg             = tc_chg_vec;
    return sample;
  endfunction

  // ONE CYCLE
  // Inputs change at the falling edge, outputs are compared just after, and the model steps
  // to the state that the rising edge gives.
  task automatic run_cycle(input logic reset_now);
    longint unsigned bpu_before;
    longint unsigned fetch_before;
    longint unsigned commit_before;

    @(negedge clk);
    if (reset_now) begin
      rst_n = 1'b0;
      reset_cycles++;
      junk_inputs();
    end else begin
      rst_n = 1'b1;
      drive_inputs();
    end
    #1;

    in       = sample_inputs();
    expected = model.outputs(in);
    check_outputs(expected);
    record_history();

    bpu_before    = model.bpu_seq;
    fetch_before  = model.fetch_seq;
    commit_before = model.commit_seq;
    if (rst_n) follow_inputs(expected);
    model.step(in);
    check_training();

    if (!rst_n) begin
      deliver_seq   = 0;
      decode_floor  = 0;
      last_progress = cycle;
    end else begin
      note_accepted_write(bpu_before);
      if (model.bpu_seq != bpu_before || model.fetch_seq != fetch_before ||
          model.commit_seq != commit_before) begin
        last_progress = cycle;
      end
    end
    first_after_reset = !rst_n;
    if (rst_n) reset_cycles = 0;

    if (cycle - last_progress > StallLimit) begin
      fail("watchdog", $sformatf("watchdog: no write, fetch or commit for %0d cycles", StallLimit));
      finish();
    end
    cycle++;
  endtask

  function automatic void finish();
    bit failed = errors != 0;
    $display("ftq seed %0d: %0d cycles, %0d mismatches", seed, cycle, errors);
    foreach (failures[name]) $display("  mismatches %-40s %0d", name, failures[name]);
    foreach (covered[name]) $display("  covered %-40s %0d", name, covered[name]);
    foreach (training_latency[i])
    $display("  training read-out latency %0d: %0d", i, training_latency[i]);
    foreach (required[i]) begin
      if (!covered.exists(required[i])) begin
        $display("ERROR: stimulus never reached '%s'", required[i]);
        failed = 1;
      end
    end
    if (failed) $fatal(1, "TEST FAILED lfe_ftq_tb seed %0d", seed);
    $display("lfe_ftq_tb seed %0d PASSED", seed);
    $finish;
  endfunction

  // MAIN
  initial begin
    longint unsigned next_reset;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 50000;
    trace = $test$plusargs("trace");
    model = new();
    model.train_corrected = 1'b1;
    model.at_next_fallthrough = 1'b1;
    void'($urandom(seed));

    mode              = ModeBalanced;
    mode_cycles       = 0;
    cycle             = 0;
    last_progress     = 0;
    reset_cycles      = 0;
    first_after_reset = 1'b0;
    errors            = 0;
    deliver_seq       = 0;
    decode_floor      = 0;
    idle_inputs();
    rst_n = 1'b0;

    repeat (4) run_cycle(1'b1);
    next_reset = longint'(pick(2000, 8000));
    while (cycle < longint'(run_cycles)) begin
      if (cycle == next_reset) begin
        count_event("reset in traffic");
        repeat (pick(1, 4)) run_cycle(1'b1);
        next_reset = cycle + longint'(pick(2000, 8000));
      end
      run_cycle(1'b0);
      if (errors > MaxErrors) finish();
    end
    finish();
  end

endmodule
