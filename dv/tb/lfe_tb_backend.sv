`include "lfe_defs.vh"

module lfe_tb_backend (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 rst_release,
    input  logic [                         63:0] cycle,
    input  logic                                 hold,
    input  logic                                 fill_in_flight,
    input  logic                                 walk_in_flight,
    input  logic [                          2:0] reads_in_flight,
    input  logic [               `LFE_LANES-1:0] s_uop_valid,
    output logic                                 s_uop_ready,
    input  logic [     `LFE_LANES*`LFE_VA_W-1:0] s_uop_pc,
    input  logic [`LFE_LANES*`LFE_FTQ_IDX_W-1:0] s_uop_ftq_idx,
    input  logic [   `LFE_LANES*`LFE_SLOT_W-1:0] s_uop_slot,
    input  logic [  `LFE_LANES*`LFE_INSTR_W-1:0] s_uop_instr,
    input  logic [               `LFE_LANES-1:0] s_uop_rvc,
    input  logic [               `LFE_LANES-1:0] s_uop_pred_taken,
    input  logic [     `LFE_LANES*`LFE_VA_W-1:0] s_uop_pred_target,
    input  logic [    `LFE_LANES*`LFE_EXC_W-1:0] s_uop_exc,
    input  logic [               `LFE_LANES-1:0] s_uop_exc_upper,
    input  logic [     `LFE_LANES*`LFE_FU_W-1:0] s_uop_fu,
    input  logic [   `LFE_LANES*`LFE_REGN_W-1:0] s_uop_rd,
    input  logic [   `LFE_LANES*`LFE_REGN_W-1:0] s_uop_rs1,
    input  logic [   `LFE_LANES*`LFE_REGN_W-1:0] s_uop_rs2,
    input  logic [   `LFE_LANES*`LFE_REGN_W-1:0] s_uop_rs3,
    input  logic [             `LFE_LANES*4-1:0] s_uop_reg_valid,
    input  logic [             `LFE_LANES*4-1:0] s_uop_reg_fp,
    input  logic [    `LFE_LANES*`LFE_IMM_W-1:0] s_uop_imm,
    input  logic [   `LFE_LANES*`LFE_XFER_W-1:0] s_uop_xfer,
    output logic                                 m_redirect_valid,
    output logic [          `LFE_RDR_KIND_W-1:0] m_redirect_kind,
    output logic                                 m_redirect_ftq_valid,
    output logic [           `LFE_FTQ_IDX_W-1:0] m_redirect_ftq_idx,
    output logic [              `LFE_SLOT_W-1:0] m_redirect_slot,
    output logic [                `LFE_VA_W-1:0] m_redirect_pc,
    output logic                                 m_redirect_rvc,
    output logic [              `LFE_XFER_W-1:0] m_redirect_xfer,
    output logic                                 m_redirect_taken,
    output logic [                `LFE_VA_W-1:0] m_redirect_target,
    output logic                                 m_commit_valid,
    output logic [           `LFE_FTQ_IDX_W-1:0] m_commit_ftq_idx,
    output logic                                 m_commit_second,
    output logic [              `LFE_PRIV_W-1:0] m_ctx_priv,
    output logic [                `LFE_XLEN-1:0] m_ctx_satp,
    output logic                                 m_fencei_valid,
    input  logic                                 m_fencei_ready,
    output logic                                 m_sfence_valid,
    input  logic                                 m_sfence_ready,
    output logic                                 m_sfence_addr_valid,
    output logic [                `LFE_VA_W-1:0] m_sfence_addr,
    output logic                                 m_sfence_asid_valid,
    output logic [              `LFE_ASID_W-1:0] m_sfence_asid,
    output logic                                 finished
);
  import lfe_tb_pkg::*;
  import lfe_tb_ref_pkg::*;

  typedef enum int {
    NEED_NONE,
    NEED_BRANCH,
    NEED_AFTER,
    NEED_AT_TRAP,   // squash the slot, continue at the next golden record
    NEED_AT_REPLAY  // squash the slot, fetch it again
  } need_t;

  typedef enum int {
    PORT_NONE,
    PORT_FENCEI,
    PORT_SFENCE,
    PORT_PATCH    // the L2 model writes the store into the image and invalidates the line
  } port_t;

  typedef struct {
    int              g;
    int              entry;    // serial of its FTQ entry
    uop_t            uop;
    longint unsigned deliver;
    longint unsigned resolve;
    bit              causes;   // names the pending redirect
    bit              patched;  // its stores were written by the L2 model
  } rob_t;

  typedef struct {
    int              serial;
    int              idx;
    bit              closed;
    int              survivors;
    int              retired;
    int              last_slot;
    longint unsigned last_deliver;
    int              delay;
    int              conds;          // conditional branches delivered
    int              taken;          // micro-ops predicted taken
    bit              trace;          // delivered from the trace cache
    bit              partial;        // as a partial hit
    bit              embedded_call;  // a call followed by more micro-ops of the entry
    bit [2:0]        last_xfer;
    int              pair;           // older (1) or younger (2) of two trace blocks of a cycle
  } entry_t;

  typedef struct {
    need_t     need;
    port_t     port;
    bit        sfence_addr_valid;
    bit [63:0] sfence_addr;
    bit        sfence_asid_valid;
    bit [15:0] sfence_asid;
    int        target_g;
    bit [63:0] target;
    bit        taken;
    bit [2:0]  xfer;
    bit        error_replay;
    int        rob_serial;
    bit        meet;               // fire with a held micro-op group, transferred in the same cycle
  } pending_t;

  lfe_tb_board board;
  lfe_tb_random stream;

  // KNOBS
  int unsigned ready_pct = 80;
  int unsigned resolve_min = 1;
  int unsigned resolve_max = 12;
  int unsigned commit_min = 1;
  int unsigned commit_max = 30;
  int unsigned interrupt_per_mille = 4;
  bit interrupt_first_slot = 0;  // random interrupts and replays only at slot 0
  int unsigned fence_per_mille = 3;
  bit fencei_on_fill = 0;  // hold a random fence.i until a fill is in flight
  bit sfence_on_walk = 0;  // hold a random ASID sfence.vma until a walk is in flight
  bit sfence_on_fill = 0;  // hold a random sfence.vma until a fill is in flight
  int unsigned fencei_on_reads = 0;  // hold a random fence.i until this many reads are in flight
  int unsigned fence_kind = 0;  // random fences: 0 either, 1 fence.i only, 2 sfence.vma only
  int unsigned redirect_meet_pct = 0;  // redirects that wait to meet a line-ending transfer
  bit remote_patch = 0;  // stores into fetched lines are another core's patch
  int unsigned stall_every = 0;  // rename holds ready low for stall_length cycles in each period
  int unsigned stall_length = 0;
  int unsigned redirect_ready_pct = 0;  // % of redirects ready up to their first micro-op
  bit first_cycle_access = 1;
  bit trace = 0;  // print every redirect and port request
  bit direction_check = 1;
  // At, or After through a fence, at or just behind a call, return or co-routine on its first
  // delivery from a window or trace block, as found by predecode. It models interrupts, replays
  // and fences there.
  int unsigned cold_redirect_pct = 0;
  // Those At redirects become an After at the transfer itself, with its kind and resolved
  // direction as a Branch would give them. It models a trap taken behind the transfer, or a
  // debug step, and fetch restarts at the next golden instruction.
  bit after_at_site = 0;
  bit [63:0] sfence_pages[$];
  // Two committable entries retire in one cycle with this chance, when the front end has the
  // second commit port.
  bit commit_pairs = 0;
  int unsigned commit_two_pct = 50;
  // Once the FTQ has been full, an At names the oldest entry when it was the older of two trace
  // blocks written in one cycle, and after the next full FTQ its younger partner.
  bit pair_redirect = 0;
  bit pair_step = 0;

  // STATE
  rob_t rob[$];
  entry_t entries[$];
  pending_t pend;
  bit pending = 0;
  bit port_busy = 0;
  bit port_done = 0;
  longint unsigned fire_at = 0;
  bit on_path = 0;
  int g_next = 0;  // next correct-path record
  int g_done = 0;  // records retired or consumed by an At redirect
  int next_entry = 0;
  int rob_serial = 0;
  int last_redirect_gap = 0;
  bit past_end = 0;
  bit first_access = 0;
  bit force_ready = 0;
  bit ready_to_first = 0;  // rename ready until the redirect's first micro-op
  longint unsigned meet_since = 0;

  // stores that the top hands to the L2 model as patches of the image
  store_t patch_requests[$];

  // recent block starts, for the cover of starts that share their 4 KB page offset
  bit [63:0] recent_starts[$];

  // correct-path deliveries of each PC, and the first micro-op after a redirect's cause
  int pc_seen[bit [63:0]];
  bit next_seen = 0;
  bit next_trace = 0;

  // starts of trace blocks delivered on the correct path, emptied by the top at a clear
  bit trace_starts[bit [63:0]];

  // reads in flight, as settled before the edge
  int unsigned reads_seen = 0;

  // first deliveries of return-stack transfers
  int trace_seen[bit [63:0]];
  bit site_first = 0;
  bit site_trace = 0;
  int behind_g = -1;
  string behind_block;

  assign finished = board != null && g_done >= board.gold.size() && entries.size() == 0;

  // LANE FIELDS
  function automatic uop_t lane(int i);
    uop_t u;
    u.pc          = s_uop_pc[i*`LFE_VA_W+:`LFE_VA_W];
    u.ftq_idx     = s_uop_ftq_idx[i*`LFE_FTQ_IDX_W+:`LFE_FTQ_IDX_W];
    u.slot        = s_uop_slot[i*`LFE_SLOT_W+:`LFE_SLOT_W];
    u.instr       = s_uop_instr[i*`LFE_INSTR_W+:`LFE_INSTR_W];
    u.rvc         = s_uop_rvc[i];
    u.pred_taken  = s_uop_pred_taken[i];
    u.pred_target = s_uop_pred_target[i*`LFE_VA_W+:`LFE_VA_W];
    u.exc         = s_uop_exc[i*`LFE_EXC_W+:`LFE_EXC_W];
    u.exc_upper   = s_uop_exc_upper[i];
    u.fu          = s_uop_fu[i*`LFE_FU_W+:`LFE_FU_W];
    u.rd          = s_uop_rd[i*`LFE_REGN_W+:`LFE_REGN_W];
    u.rs1         = s_uop_rs1[i*`LFE_REGN_W+:`LFE_REGN_W];
    u.rs2         = s_uop_rs2[i*`LFE_REGN_W+:`LFE_REGN_W];
    u.rs3         = s_uop_rs3[i*`LFE_REGN_W+:`LFE_REGN_W];
    u.reg_valid   = s_uop_reg_valid[i*4+:4];
    u.reg_fp      = s_uop_reg_fp[i*4+:4];
    u.imm         = s_uop_imm[i*`LFE_IMM_W+:`LFE_IMM_W];
    u.xfer        = s_uop_xfer[i*`LFE_XFER_W+:`LFE_XFER_W];
    return u;
  endfunction

  function automatic int pick(int unsigned low, int unsigned high);
    if (high <= low) return int'(low);
    return int'(stream.range(high, low));
  endfunction

  function automatic bit chance_per_mille(int unsigned rate);
    return stream.range(999) < rate;
  endfunction

  function automatic int entry_pos(int serial);
    foreach (entries[i]) if (entries[i].serial == serial) return i;
    return -1;
  endfunction

  // An entry is complete once a micro-op of the next one has been transferred.
  function automatic void close_entry(int pos);
    if (entries[pos].closed) return;
    entries[pos].closed = 1;
    if (entries[pos].trace && entries[pos].embedded_call &&
        entries[pos].last_xfer == `LFE_XFER_NONE) begin
      board.reach("embedded_call_no_exit");
    end
  endfunction

  // A store into a line that has been fetched patches code.
  function automatic bit patches_fetched_line(int g, golden_t r);
    xlate_t where;
    for (int s = r.store_first; s < r.store_first + r.store_count; s++) begin
      where = translate(board.mem, board.gold.stores[s].addr, r.satp, r.priv);
      if (where.ok && board.ar_edge.exists({where.pa[63:6], 6'b0})) return 1;
    end
    return 0;
  endfunction

  // WHAT A CORRECT-PATH MICRO-OP NEEDS
  function automatic pending_t classify(int g, uop_t u);
    pending_t p;
    golden_t r = board.gold.records[g];
    bit [63:0] next_pc;
    bit [63:0] lines[$];
    bit allowed;

    p = '{need: NEED_NONE, port: PORT_NONE, target_g: g + 1, default: 0};
    next_pc = g + 1 < board.gold.size() ? board.gold.records[g+1].pc : 0;
    p.target = next_pc;

    // an access fault from an injected AXI error is replayed
    if (u.exc == `LFE_EXC_ACCESS && r.exc != `LFE_EXC_ACCESS) begin
      board.lines_of(g, lines);
      allowed = 0;
      foreach (lines[i]) begin
        if (board.errored_line.exists(lines[i])) begin
          allowed = 1;
          board.errored_line.delete(lines[i]);
        end
      end
      if (allowed) begin
        board.replays++;
        p.error_replay = 1;
        p.need = NEED_AT_REPLAY;
        p.target_g = g;
        p.target = r.pc;
        return p;
      end
    end

    if (r.len == 0 || r.trap) begin
      p.need = NEED_AT_TRAP;
      return p;
    end
    if (g + 1 >= board.gold.size()) return p;

    // an After at a transfer carries its kind and direction as a Branch does
    p.xfer  = board.gold.xfer(g);
    p.taken = p.xfer == `LFE_XFER_COND ? next_pc != r.pc + 64'(r.len) : p.xfer != `LFE_XFER_NONE;

    if (remote_patch && patches_fetched_line(g, r)) begin
      p.need = NEED_AFTER;
      p.port = PORT_PATCH;
      return p;
    end

    if (board.gold.is_fencei(g)) begin
      p.need = NEED_AFTER;
      p.port = PORT_FENCEI;
      return p;
    end
    if (board.gold.is_sfence(g)) begin
      p.need = NEED_AFTER;
      p.port = PORT_SFENCE;
      p.sfence_addr_valid = r.raw[19:15] != 0;
      p.sfence_addr = r.rs1_value;
      p.sfence_asid_valid = r.raw[24:20] != 0;
      p.sfence_asid = r.rs2_value[15:0];
      return p;
    end
    if (board.gold.is_xret(
            g
        ) || board.gold.writes_satp(
            g
        ) || board.gold.records[g+1].priv != r.priv || board.gold.records[g+1].satp != r.satp) begin
      p.need = NEED_AFTER;
      return p;
    end

    // A transfer whose target is its own fall-through address is mispredicted when its
    // direction is, because the history holds its bits only when it is followed as taken.
    if (u.pred_target != next_pc || (direction_check && u.pred_taken != p.taken)) begin
      p.need = NEED_BRANCH;
      if (site_first && pushes_or_pops(p.xfer)) begin
        board.reach(site_trace ? "cold_trace_branch" : "cold_window_branch");
      end
      return p;
    end

    // redirects at and behind cold return-stack transfers
    if (g == behind_g) begin
      behind_g = -1;
      if (p.xfer == `LFE_XFER_NONE && stream.range(1) != 0) begin
        p.need = NEED_AFTER;
        p.port = stream.range(1) != 0 ? PORT_FENCEI : PORT_SFENCE;
        board.reach({behind_block, "_after"});
      end else begin
        p.need = NEED_AT_REPLAY;
        p.target_g = g;
        p.target = r.pc;
        board.reach({behind_block, "_at_behind"});
      end
      return p;
    end
    if (cold_redirect_pct != 0 && site_first && pushes_or_pops(p.xfer) &&
        stream.range(99) < cold_redirect_pct) begin
      if (stream.range(1) != 0) begin
        if (after_at_site) begin
          p.need = NEED_AFTER;
          board.reach(site_trace ? "cold_trace_after_site" : "cold_window_after_site");
          return p;
        end
        p.need = NEED_AT_REPLAY;
        p.target_g = g;
        p.target = r.pc;
        board.reach(site_trace ? "cold_trace_at" : "cold_window_at");
        return p;
      end
      behind_g = g + 1;
      behind_block = site_trace ? "cold_trace" : "cold_window";
    end

    // random interrupt or replay, and random fences on non-transfers
    if ((!interrupt_first_slot || u.slot == 0) && chance_per_mille(interrupt_per_mille)) begin
      p.need = NEED_AT_REPLAY;
      p.target_g = g;
      p.target = r.pc;
      return p;
    end
    if (p.xfer == `LFE_XFER_NONE && sfence_on_walk && walk_in_flight && r.priv != 2'd3) begin
      p.need = NEED_AFTER;
      p.port = PORT_SFENCE;
      p.sfence_asid_valid = 1;
      p.sfence_asid = r.satp[`LFE_SATP_ASID_LSB+:`LFE_ASID_W];
      return p;
    end
    if (p.xfer == `LFE_XFER_NONE && chance_per_mille(fence_per_mille)) begin
      p.need = NEED_AFTER;
      case (fence_kind)
        1: p.port = PORT_FENCEI;
        2: p.port = PORT_SFENCE;
        default: p.port = stream.range(1) != 0 ? PORT_FENCEI : PORT_SFENCE;
      endcase
      if (p.port == PORT_SFENCE && sfence_on_walk) begin
        p.sfence_asid_valid = 1;
        p.sfence_asid = r.satp[`LFE_SATP_ASID_LSB+:`LFE_ASID_W];
      end else if (p.port == PORT_SFENCE) begin
        case (stream.range(2))
          0: ;
          1: begin
            p.sfence_addr_valid = 1;
            p.sfence_addr = r.pc;
          end
          default: begin
            p.sfence_asid_valid = 1;
            p.sfence_asid = r.satp[`LFE_SATP_ASID_LSB+:`LFE_ASID_W];
          end
        endcase
      end
      return p;
    end
    return p;
  endfunction

  // DELIVERY
  task automatic take_lane(uop_t u);
    pending_t p;
    rob_t slot_entry;
    entry_t e;
    int pos;
    bit [63:0] lines[$];

    // past the last record, only close the open entry
    if (past_end && !pending) begin
      pos = entries.size() - 1;
      if (pos >= 0 && entries[pos].idx != int'(u.ftq_idx)) entries[pos].closed = 1;
      return;
    end
    if (!on_path) begin
      if (pending && !next_seen && rob.size() != 0) begin
        next_seen  = 1;
        next_trace = u.ftq_idx != rob[$].uop.ftq_idx && board.entry_trace[u.ftq_idx];
      end
      return;
    end

    // FTQ entry bookkeeping
    pos = entries.size() - 1;
    if (pos < 0 || entries[pos].closed || entries[pos].idx != int'(u.ftq_idx)) begin
      if (pos >= 0) close_entry(pos);
      if (u.slot != 0) begin
        board.fail($sformatf(
                   "pc %h: first micro-op of FTQ entry %0d has slot %0d", u.pc, u.ftq_idx, u.slot));
      end
      e = '{
          serial: next_entry++,
          idx: int'(u.ftq_idx),
          closed: 0,
          survivors: 0,
          retired: 0,
          last_slot: int'(u.slot),
          last_deliver: cycle,
          delay: pick(commit_min, commit_max),
          conds: 0,
          taken: 0,
          trace: board.entry_trace[u.ftq_idx],
          partial: board.entry_partial[u.ftq_idx],
          embedded_call: 0,
          last_xfer: `LFE_XFER_NONE,
          pair: board.entry_pair[u.ftq_idx]
      };
      entries.push_back(e);
      pos = entries.size() - 1;
    end else begin
      if (int'(u.slot) != entries[pos].last_slot + 1) begin
        board.fail($sformatf(
                   "pc %h: slot %0d follows slot %0d in FTQ entry %0d",
                   u.pc,
                   u.slot,
                   entries[pos].last_slot,
                   u.ftq_idx
                   ));
      end
      entries[pos].last_slot = int'(u.slot);
    end
    entries[pos].survivors++;
    entries[pos].last_deliver = cycle;
    if (u.xfer == `LFE_XFER_COND) entries[pos].conds++;

    // transfers inside trace blocks
    if (u.pred_taken) entries[pos].taken++;
    if (entries[pos].taken >= 3) board.taken3_seen = 1;
    if (entries[pos].trace && u.slot != 0 && entries[pos].last_xfer == `LFE_XFER_CALL) begin
      entries[pos].embedded_call = 1;
      board.reach("trace_embedded_call");
    end
    if (entries[pos].trace && entries[pos].embedded_call && u.xfer == `LFE_XFER_RET) begin
      board.reach("return_to_own_push");
    end
    entries[pos].last_xfer = u.xfer;
    if (!pc_seen.exists(u.pc)) pc_seen[u.pc] = 0;
    pc_seen[u.pc]++;
    if (entries[pos].trace) begin
      if (!trace_seen.exists(u.pc)) trace_seen[u.pc] = 0;
      trace_seen[u.pc]++;
      if (u.slot == 0) trace_starts[u.pc] = 1;
    end
    site_trace = entries[pos].trace;
    site_first = site_trace ? trace_seen[u.pc] == 1 : pc_seen[u.pc] == 1;

    p = classify(g_next, u);
    if (pair_redirect && p.need == NEED_NONE && board.ftq_full_seen &&
        g_next + 1 < board.gold.size() && names_pair_block(pos, u)) begin
      p.need = NEED_AT_REPLAY;
      p.target_g = g_next;
      p.target = u.pc;
      board.reach(pair_step ? "full_pair_second" : "full_pair_first");
      pair_step = !pair_step;
    end
    if (!p.error_replay) begin
      board.check_uop(g_next, u);
      board.check_fresh(g_next, longint'(cycle));
      board.check_tlb_fresh(g_next, longint'(cycle));
      board.lines_of(g_next, lines);
      board.note_delivery(lines, longint'(cycle));
      if (u.slot == 0) note_start(u.pc);
    end

    slot_entry = '{
        g: g_next,
        entry: entries[pos].serial,
        uop: u,
        deliver: cycle,
        resolve: cycle + longint'(pick(resolve_min, resolve_max)),
        causes: 0,
        patched: p.port == PORT_PATCH
    };
    if (p.need != NEED_NONE) begin
      slot_entry.causes = 1;
      p.meet = stream.range(99) < redirect_meet_pct;
      p.rob_serial = rob_serial;
      pend = p;
      pending = 1;
      next_seen = 0;
      port_busy = 0;
      port_done = p.port == PORT_NONE;
      fire_at = slot_entry.resolve;
      on_path = 0;
    end
    rob_serial++;
    rob.push_back(slot_entry);
    g_next++;
    if (g_next >= board.gold.size()) begin
      on_path  = 0;
      past_end = 1;
    end
  endtask

  // REDIRECT SAMPLED BY THE FRONT END
  task automatic redirect_sampled();
    int pos;
    int head;
    bit [63:0] expect_history;
    rob_t cause;

    board.redirect_edges.push_back(longint'(cycle));
    if (board.first_redirect_edge == 0) board.first_redirect_edge = cycle;
    if (!m_redirect_ftq_valid) begin
      board.ftq_full_seen = 0;
      board.taken3_seen = 0;
      on_path = 1;
      return;
    end
    board.redirect_count[m_redirect_kind]++;

    cause = rob[$];
    pos = entry_pos(cause.entry);
    expect_history = board.history_before[cause.g];
    if (m_redirect_kind != `LFE_RDR_AT && m_redirect_taken) begin
      expect_history = board.history_before[cause.g+1];
    end
    board.hist_expect.push_back('{at: cycle, value: expect_history, g: cause.g,
                                after: m_redirect_kind != `LFE_RDR_AT && m_redirect_taken,
                                ras_after: m_redirect_kind != `LFE_RDR_AT});
    if (m_redirect_kind == `LFE_RDR_BRANCH && cause.uop.xfer == `LFE_XFER_COND && pos >= 0 &&
        entries[pos].conds >= 2) begin
      board.reach("second_branch_redirect");
      if (entries[pos].trace && entries[pos].partial) board.reach("partial_second_branch_redirect");
    end
    report_redirect(cause, pos);

    if (m_redirect_kind == `LFE_RDR_AT) begin
      void'(rob.pop_back());
      if (pos >= 0) begin
        if (cause.uop.slot == 0) entries.delete(pos);
        else begin
          entries[pos].closed = 1;
          entries[pos].survivors--;
        end
      end
      if (pend.need == NEED_AT_TRAP) g_done = cause.g + 1;
      g_next = pend.target_g;
    end else begin
      rob[$].causes = 0;
      if (pos >= 0) entries[pos].closed = 1;
      g_next = cause.g + 1;
    end
    on_path = 1;
    pending = 0;
  endtask

  // RETIREMENT
  task automatic retire();
    rob_t head;
    golden_t r;
    xlate_t where;
    int pos;
    bit [63:0] line;

    while (rob.size() != 0) begin
      head = rob[0];
      if (head.causes || head.resolve > cycle) return;
      r = board.gold.records[head.g];
      board.check_retire(head.g);
      for (int s = r.store_first; s < r.store_first + r.store_count && !head.patched; s++) begin
        where = translate(board.mem, board.gold.stores[s].addr, r.satp, r.priv);
        if (!where.ok) begin
          board.fail($sformatf(
                     "store at %h from pc %h has no translation", board.gold.stores[s].addr, r.pc));
          continue;
        end
        board.mem.write_bytes(where.pa, board.gold.stores[s].data, board.gold.stores[s].bytes);
        line = {where.pa[63:6], 6'b0};
        if (board.ar_edge.exists(line)) top_invalidate(line);
      end
      pos = entry_pos(head.entry);
      if (pos >= 0) entries[pos].retired++;
      g_done = head.g + 1;
      void'(rob.pop_front());
    end
  endtask

  // the top hands invalidations to the L2 model
  bit [63:0] inval_requests[$];
  task automatic top_invalidate(bit [63:0] line);
    inval_requests.push_back(line);
  endtask

  // COMMIT
  function automatic bit committable();
    entry_t head;
    if (entries.size() == 0) return 0;
    head = entries[0];
    if (!head.closed || head.retired != head.survivors || head.survivors == 0) return 0;
    return cycle >= head.last_deliver + longint'(head.delay);
  endfunction

  function automatic void commit_head();
    board.uops_committed += longint'(entries[0].survivors);
    board.last_commit_edge = cycle + 1;
    void'(entries.pop_front());
  endfunction

  task automatic try_commit();
    m_commit_valid  <= 1'b0;
    m_commit_second <= 1'b0;
    if (!committable()) return;
    m_commit_valid   <= 1'b1;
    m_commit_ftq_idx <= `LFE_FTQ_IDX_W'(entries[0].idx);
    commit_head();
    if (commit_pairs && committable() && stream.range(99) < commit_two_pct) begin
      m_commit_second <= 1'b1;
      commit_head();
      board.reach("two_commits");
    end
  endtask

  // REDIRECT AND FENCE PORTS
  task automatic drive_redirect();
    rob_t cause;
    golden_t target_record;
    int pos;

    m_redirect_valid <= 1'b0;
    if (!pending || cycle < fire_at) return;
    cause = rob[$];

    // everything but a branch waits until the older micro-ops have retired
    if (pend.need != NEED_BRANCH && rob.size() != 1) return;
    if (last_redirect_gap < 3) return;

    if (!port_done) begin
      if (!port_busy) begin
        if (pend.port == PORT_FENCEI && fencei_on_fill && !fill_in_flight &&
            cycle < fire_at + 200) begin
          return;
        end
        if (pend.port == PORT_FENCEI && fencei_on_reads != 0 &&
            reads_seen < fencei_on_reads && cycle < fire_at + 200) begin
          return;
        end
        if (pend.port == PORT_SFENCE && sfence_on_walk && !walk_in_flight &&
            cycle < fire_at + 200) begin
          return;
        end
        if (pend.port == PORT_SFENCE && sfence_on_fill && !fill_in_flight &&
            cycle < fire_at + 200) begin
          return;
        end
        port_busy = 1;
        if (pend.port == PORT_PATCH) begin
          hand_patch(cause.g);
          return;
        end
        if (pend.port == PORT_FENCEI && fill_in_flight) board.fencei_during_fill++;
        if (pend.port == PORT_SFENCE && walk_in_flight && pend.sfence_asid_valid) begin
          board.sfence_during_walk++;
        end
        if (trace) begin
          $display("@%0d %s addr %0d:%h asid %0d:%h", cycle, pend.port.name(),
                   pend.sfence_addr_valid, pend.sfence_addr, pend.sfence_asid_valid,
                   pend.sfence_asid);
        end
        if (pend.port == PORT_FENCEI) m_fencei_valid <= 1'b1;
        else if (pend.port == PORT_SFENCE) begin
          m_sfence_valid      <= 1'b1;
          m_sfence_addr_valid <= pend.sfence_addr_valid;
          m_sfence_addr       <= pend.sfence_addr;
          m_sfence_asid_valid <= pend.sfence_asid_valid;
          m_sfence_asid       <= pend.sfence_asid;
        end
      end
      if (pend.port == PORT_PATCH && board.patches_done >= board.patches_handed) port_done = 1;
      return;
    end

    // A meeting redirect goes out with the group held at this edge, which is then transferred
    // and voided in the redirect's own cycle. After 16 cycles any held group will do.
    if (pend.meet) begin
      if (meet_since == 0) meet_since = cycle;
      if (cycle < meet_since + 64 && !(s_uop_valid[0] && !s_uop_ready &&
          (held_line_end() || cycle >= meet_since + 16))) begin
        return;
      end
      force_ready = s_uop_valid[0] && !s_uop_ready;
      meet_since  = 0;
    end

    target_record = board.gold.records[pend.target_g<board.gold.size()?pend.target_g : cause.g];
    m_redirect_valid <= 1'b1;
    m_redirect_ftq_valid <= 1'b1;
    m_redirect_ftq_idx <= cause.uop.ftq_idx;
    m_redirect_slot <= cause.uop.slot;
    m_redirect_pc <= cause.uop.pc;
    m_redirect_rvc <= cause.uop.rvc;
    m_redirect_xfer <= board.gold.records[cause.g].len == 0 ? `LFE_XFER_NONE : board.gold.xfer(
        cause.g
    );
    m_redirect_taken <= (pend.need == NEED_BRANCH || pend.need == NEED_AFTER) && pend.taken;
    m_redirect_target <= pend.target;
    m_ctx_priv <= target_record.priv;
    m_ctx_satp <= target_record.satp;
    case (pend.need)
      NEED_BRANCH: m_redirect_kind <= `LFE_RDR_BRANCH;
      NEED_AFTER:  m_redirect_kind <= `LFE_RDR_AFTER;
      default:     m_redirect_kind <= `LFE_RDR_AT;
    endcase
    pos = entry_pos(cause.entry);
    board.redirect_target_g = pend.target_g;
    board.redirect_older_entries = pos + 1;
    if (trace) begin
      $display(
          "@%0d redirect %s ftq %0d slot %0d pc %h xfer %0d taken %0d target %h priv %0d satp %h",
          cycle, pend.need.name(), cause.uop.ftq_idx, cause.uop.slot, cause.uop.pc, board.gold.xfer(
          cause.g), pend.taken, pend.target, target_record.priv, target_record.satp);
    end
    fire_at = ~64'd0;
  endtask

  // situations of the design review that a named redirect can show
  function automatic void report_redirect(rob_t cause, int pos);
    if (m_redirect_kind == `LFE_RDR_BRANCH) begin
      if (m_redirect_taken && cause.uop.xfer == `LFE_XFER_COND && !cause.uop.pred_taken &&
          pos >= 0 && !entries[pos].trace && next_seen && next_trace) begin
        board.reach("nt_end_before_trace");
      end
      if (m_redirect_taken && pc_seen.exists(cause.uop.pc) && pc_seen[cause.uop.pc] == 1) begin
        board.reach("unseen_taken_branch");
      end
      if (cause.uop.xfer == `LFE_XFER_RET && board.ras_depth_before[cause.g] != 0 &&
          board.ras_top_before[cause.g] != pend.target) begin
        board.reach("return_past_wrap");
      end
    end
    if (pos == 0 && board.ftq_full_seen && board.taken3_seen) begin
      board.reach("oldest_repair_full_taken3");
    end
    board.ftq_full_seen = 0;
    board.taken3_seen   = 0;
  endfunction

  function automatic void note_start(bit [63:0] pc);
    foreach (recent_starts[i]) begin
      if (recent_starts[i] != pc && recent_starts[i][11:0] == pc[11:0]) begin
        board.reach("alias_start");
        break;
      end
    end
    recent_starts.push_back(pc);
    if (recent_starts.size() > 16) void'(recent_starts.pop_front());
  endfunction

  // The older block of the oldest pair is named, then its partner, both from their first or
  // second micro-op. The last entry delivered before a stall stays open until the next one
  // arrives, so it may still be ahead of the pair.
  function automatic bit names_pair_block(int pos, uop_t u);
    if (u.slot > 1 || (u.slot == 0 && stream.range(1) == 0)) return 0;
    if (!pair_step) return pos <= 1 && entries[pos].pair == 1;
    return pos >= 1 && pos <= 2 && entries[pos-1].pair == 1 && entries[pos].pair == 2;
  endfunction

  function automatic bit pushes_or_pops(bit [2:0] xfer);
    return xfer == `LFE_XFER_CALL || xfer >= `LFE_XFER_ICALL;
  endfunction

  function automatic bit stalled();
    return stall_every != 0 && cycle % 64'(stall_every) < 64'(stall_length);
  endfunction

  function automatic bit held_line_end();
    uop_t u;
    for (int i = 0; i < `LFE_LANES; i++) begin
      u = lane(i);
      if (s_uop_valid[i] && (u.xfer == `LFE_XFER_CALL || u.xfer >= `LFE_XFER_JALR)) return 1;
    end
    return 0;
  endfunction

  // the stores of record g go to the L2 model by physical address
  task automatic hand_patch(int g);
    golden_t r = board.gold.records[g];
    xlate_t  where;
    store_t  patch;
    for (int s = r.store_first; s < r.store_first + r.store_count; s++) begin
      patch = board.gold.stores[s];
      where = translate(board.mem, patch.addr, r.satp, r.priv);
      if (!where.ok) begin
        board.fail($sformatf("patch at %h from pc %h has no translation", patch.addr, r.pc));
        continue;
      end
      patch.addr = where.pa;
      patch_requests.push_back(patch);
      board.patches_handed++;
    end
    board.reach("remote_patch");
  endtask

  // first redirect after reset, naming no entry
  task automatic drive_restart();
    golden_t r = board.gold.records[g_done];
    m_redirect_valid     <= 1'b1;
    m_redirect_kind      <= `LFE_RDR_AT;
    m_redirect_ftq_valid <= 1'b0;
    m_redirect_ftq_idx   <= '0;
    m_redirect_slot      <= '0;
    m_redirect_pc        <= '0;
    m_redirect_rvc       <= 1'b0;
    m_redirect_xfer      <= `LFE_XFER_NONE;
    m_redirect_taken     <= 1'b0;
    m_redirect_target    <= r.pc;
    m_ctx_priv           <= r.priv;
    m_ctx_satp           <= r.satp;
    board.redirect_target_g = g_done;
    board.redirect_older_entries = 0;
    if (first_cycle_access) begin
      first_access = 1;
      m_fencei_valid      <= 1'b1;
      m_sfence_valid      <= 1'b1;
      m_sfence_addr_valid <= 1'b0;
      m_sfence_asid_valid <= 1'b0;
    end
  endtask

  // RESET
  task automatic reset_state();
    rob.delete();
    entries.delete();
    pending   = 0;
    port_busy = 0;
    on_path   = 0;
    past_end  = 0;
    meet_since = 0;
    force_ready = 0;
    behind_g  = -1;
    ready_to_first = 0;
    g_next    = g_done;
    if (board != null) begin
      board.set_history_origin(g_done);
      board.hist_expect.delete();
    end
    s_uop_ready          <= 1'b0;
    m_redirect_valid     <= 1'b0;
    m_redirect_kind      <= '0;
    m_redirect_ftq_valid <= 1'b0;
    m_redirect_ftq_idx   <= '0;
    m_redirect_slot      <= '0;
    m_redirect_pc        <= '0;
    m_redirect_rvc       <= 1'b0;
    m_redirect_xfer      <= '0;
    m_redirect_taken     <= 1'b0;
    m_redirect_target    <= '0;
    m_commit_valid       <= 1'b0;
    m_commit_ftq_idx     <= '0;
    m_commit_second      <= 1'b0;
    m_ctx_priv           <= 2'd3;
    m_ctx_satp           <= '0;
    m_fencei_valid       <= 1'b0;
    m_sfence_valid       <= 1'b0;
    m_sfence_addr_valid  <= 1'b0;
    m_sfence_addr        <= '0;
    m_sfence_asid_valid  <= 1'b0;
    m_sfence_asid        <= '0;
  endtask

  // KNOBS OF THIS MODULE
  initial begin
    int value;
    if ($value$plusargs("fencei_on_reads=%d", value)) fencei_on_reads = value;
  end

  always @(negedge clk) reads_seen = 32'(reads_in_flight);

  // MAIN LOOP
  always @(posedge clk) begin
    if (board != null) board.cycle = cycle;
    if (!rst_n || board == null) begin
      // the restart redirect goes out in the first cycle after reset
      reset_state();
      if (board != null && rst_release && g_done < board.gold.size()) begin
        last_redirect_gap = 0;
        drive_restart();
        s_uop_ready <= !hold && stream.range(99) < ready_pct;
      end
    end else begin
      // this edge's transfers, then the redirect sampled with them
      if (s_uop_valid[0] && s_uop_ready && !m_redirect_valid) begin
        ready_to_first = 0;
        for (int i = 0; i < `LFE_LANES; i++) begin
          if (s_uop_valid[i]) take_lane(lane(i));
        end
      end
      last_redirect_gap++;
      if (m_redirect_valid) begin
        redirect_sampled();
        last_redirect_gap = 0;
        ready_to_first = redirect_ready_pct != 0 && stream.range(99) < redirect_ready_pct;
      end

      // the fences of the first cycle after reset need no redirect of their own
      if (first_access) begin
        first_access = 0;
        if (m_fencei_valid && !m_fencei_ready)
          board.fail("fence.i not ready in the first cycle after reset");
        if (m_sfence_valid && !m_sfence_ready)
          board.fail("sfence.vma not ready in the first cycle after reset");
        m_fencei_valid <= 1'b0;
        m_sfence_valid <= 1'b0;
      end else if (m_fencei_valid && m_fencei_ready) begin
        m_fencei_valid <= 1'b0;
        if (pending && port_busy && pend.port == PORT_FENCEI) port_done = 1;
      end
      if (m_sfence_valid && m_sfence_ready) begin
        m_sfence_valid <= 1'b0;
        if (pending && port_busy && pend.port == PORT_SFENCE) port_done = 1;
      end

      retire();
      try_commit();
      force_ready = 0;
      drive_redirect();
      s_uop_ready <= force_ready || (!hold && !stalled() && stream.range(99) < ready_pct) ||
          (!hold && ready_to_first);
    end
  end

endmodule
