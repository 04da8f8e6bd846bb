`include "lfe_defs.vh"

module lfe_tb_check #(
    parameter int UopBits = 1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [                      63:0] cycle,
    input  logic                              axi_arvalid,
    input  logic                              axi_arready,
    input  logic [         `LFE_AXI_ID_W-1:0] axi_arid,
    input  logic [             `LFE_PA_W-1:0] axi_araddr,
    input  logic                              axi_rvalid,
    input  logic                              axi_rready,
    input  logic [         `LFE_AXI_ID_W-1:0] axi_rid,
    input  logic [                       1:0] axi_rresp,
    input  logic                              axi_rlast,
    input  logic                              inval_valid,
    input  logic                              inval_ready,
    input  logic [             `LFE_PA_W-1:0] inval_addr,
    input  logic                              fencei_valid,
    input  logic                              fencei_ready,
    input  logic                              sfence_valid,
    input  logic                              sfence_ready,
    input  logic                              sfence_addr_valid,
    input  logic [             `LFE_VA_W-1:0] sfence_addr,
    input  logic                              sfence_asid_valid,
    input  logic [           `LFE_ASID_W-1:0] sfence_asid,
    input  logic                              ptw_req_valid,
    input  logic                              ptw_req_ready,
    input  logic [            `LFE_VPN_W-1:0] ptw_req_vpn,
    input  logic [      `LFE_SATP_MODE_W-1:0] ptw_req_mode,
    input  logic [           `LFE_ASID_W-1:0] ptw_req_asid,
    input  logic                              ptw_resp_valid,
    input  logic                              redirect_valid,
    input  logic                              redirect_ftq_valid,
    input  logic [             `LFE_VA_W-1:0] redirect_target,
    input  logic [            `LFE_PRIV_W-1:0] redirect_priv,
    input  logic [              `LFE_XLEN-1:0] redirect_satp,
    input  logic [            `LFE_LANES-1:0] uop_valid,
    input  logic                              uop_ready,
    input  logic [             `LFE_VA_W-1:0] uop_pc0,
    input  logic [               UopBits-1:0] uop_group,
    input  logic [`LFE_LANES*`LFE_XFER_W-1:0] uop_xfer,
    input  logic [      `LFE_GHIST_OBS_W-1:0] hist_newest,
    input  logic                              hist_check,
    input  logic                              trace_wr,
    input  logic                              decode_wr,
`ifdef LFE_TB_RAS_OBS
    input  logic [             `LFE_VA_W-1:0] ras_top,
    input  logic [                       5:0] ras_depth,
`endif
    output logic                              fill_in_flight,
    output logic                              walk_in_flight,
    output logic [                       2:0] reads_in_flight
);
  import lfe_tb_pkg::*;
  import lfe_tb_ref_pkg::*;

  localparam int Ids = 1 << `LFE_AXI_ID_W;
  localparam int FillMargin = 6;
  localparam int WalkMargin = 4;

  typedef struct {
    longint unsigned start;
    longint unsigned done;
    bit              fill;   // AXI fill, else walk
    bit [63:0]       line;
    bit [35:0]       vpn;
    bit [3:0]        mode;
  } span_t;

  lfe_tb_board board;
  bit check_history = 1;

  // FILL AND WALK SPANS
  longint unsigned ar_wait_start;
  bit ar_waiting = 0;
  longint unsigned fill_start[Ids];
  bit [63:0] fill_line[Ids];
  bit fill_open[Ids];
  longint unsigned walk_wait_start;
  bit walk_waiting = 0;
  longint unsigned walk_start;
  bit walk_open = 0;
  bit [35:0] walk_vpn;
  bit [3:0] walk_mode;
  span_t spans[$];  // closed since the last redirect
  bit install_edges[longint unsigned];  // s_fencei_ready low since the last redirect

  // REDIRECT BOUND
  bit waiting = 0;
  longint unsigned redirect_edge;
  bit [63:0] target;
  bit [1:0] target_priv;
  bit [63:0] target_satp;
  bit [63:0] first_lines[$];  // physical lines of the first block
  bit ready_throughout;
  bit straddle;
  int older_entries;
  int target_g;
  bit source_known;
  bit from_trace;

  // SQUASHED REQUESTS HELD ACROSS THE REDIRECT
  bit walk_held;
  bit [35:0] walk_held_vpn;
  bit [3:0] walk_held_mode;
  bit walk_held_answered;
  longint unsigned walk_held_done;
  bit read_held;
  bit [63:0] read_held_line;
  bit read_held_accepted;
  longint unsigned read_held_done;
  bit buffers_full;
  bit [63:0] full_lines[$];  // lines of the reads in flight
  bit full_beat_seen;
  longint unsigned full_first_beat;

  // OUTPUT HOLD
  bit held = 0;
  bit redirect_seen = 0;
  logic [`LFE_LANES-1:0] held_valid;
  logic [UopBits-1:0] held_group;

  // COVER STATE
  longint last_sfence_edge = -100;
  longint last_line_end_edge = -100;
  bit ar_valid_seen = 0;

  // COUNTS SINCE RESET
  longint unsigned lanes_transferred = 0;
  longint unsigned redirects = 0;
  longint unsigned reads = 0;
  longint unsigned walks = 0;

  always_comb begin
    fill_in_flight = 0;
    reads_in_flight = 3'(axi_arvalid);
    for (int i = 0; i < Ids; i++) begin
      fill_in_flight |= fill_open[i];
      reads_in_flight += 3'(fill_open[i]);
    end
    walk_in_flight = walk_open;
  end

  function automatic bit [63:0] line_of(bit [63:0] addr);
    return {addr[63:`LFE_IC_LINE_OFF_W], {`LFE_IC_LINE_OFF_W{1'b0}}};
  endfunction

  // A jalr or a direct call ends a trace line.
  function automatic bit line_end_in_group();
    bit [`LFE_XFER_W-1:0] kind;
    for (int i = 0; i < `LFE_LANES; i++) begin
      kind = uop_xfer[i*`LFE_XFER_W+:`LFE_XFER_W];
      if (uop_valid[i] && (kind == `LFE_XFER_CALL || kind >= `LFE_XFER_JALR)) return 1;
    end
    return 0;
  endfunction

  // FIRST BLOCK OF A REDIRECT
  // The first instruction, and its upper half when it straddles into the next window.
  function automatic void add_first_lines();
    xlate_t where;
    for (int half = 0; half <= int'(straddle); half++) begin
      where = translate(board.mem, target + 64'(2 * half), target_satp, target_priv);
      if (where.ok) first_lines.push_back(line_of(where.pa));
    end
  endfunction

  function automatic bit first_block_line(bit [63:0] line);
    foreach (first_lines[i]) if (first_lines[i] == line) return 1;
    return 0;
  endfunction

  // Sv39 walks carry VA[38:12] in the low 27 bits of the VPN.
  function automatic bit first_block_page(bit [35:0] vpn, bit [3:0] mode);
    bit [63:0] va;
    for (int half = 0; half <= int'(straddle); half++) begin
      va = target + 64'(2 * half);
      if (mode == `LFE_SATP_SV48 ? vpn == va[47:12] : vpn[26:0] == va[38:12]) return 1;
    end
    return 0;
  endfunction

  function automatic bit first_block_read_in(bit [63:0] lines[$]);
    foreach (lines[i]) if (first_block_line(lines[i])) return 1;
    return 0;
  endfunction

  function automatic bit first_block_span(span_t s);
    return s.fill ? first_block_line(s.line) : first_block_page(s.vpn, s.mode);
  endfunction

  // A read of a first-block line that became valid after the redirect, so the block missed.
  function automatic bit first_block_missed();
    foreach (spans[i]) begin
      if (spans[i].fill && spans[i].start > redirect_edge && first_block_line(spans[i].line)) return 1;
    end
    foreach (fill_open[i]) begin
      if (fill_open[i] && fill_start[i] > redirect_edge && first_block_line(fill_line[i])) return 1;
    end
    return ar_waiting && ar_wait_start > redirect_edge &&
        first_block_line(line_of(64'(axi_araddr)));
  endfunction

  // Last beats of fills of other lines that came after the write that cleared TC_DISABLE
  // again, and before the first micro-op.
  function automatic void beats_after_pulse(longint unsigned now, ref bit edges[longint unsigned]);
    edges.delete();
    if (board.tc_pulse_redirect != longint'(redirect_edge) ||
        board.tc_pulse_clear_edge <= longint'(redirect_edge)) begin
      return;
    end
    foreach (spans[i]) begin
      if (spans[i].fill && !first_block_line(spans[i].line) &&
          longint'(spans[i].done) > board.tc_pulse_clear_edge && spans[i].done < now) begin
        edges[spans[i].done] = 1;
      end
    end
  endfunction

  function automatic bit beat_after_pulse(longint unsigned now);
    bit edges[longint unsigned];
    beats_after_pulse(now, edges);
    return edges.size() != 0;
  endfunction

  // Three such last beats at edges in a row, and three installs in a row after the same write.
  // Only an install takes s_fencei_ready low.
  function automatic bit three_fills_after_pulse(longint unsigned now);
    bit edges[longint unsigned];
    bit beats_in_row = 0;
    beats_after_pulse(now, edges);
    foreach (edges[at]) if (edges.exists(at + 1) && edges.exists(at + 2)) beats_in_row = 1;
    if (!beats_in_row) return 0;
    foreach (install_edges[at]) begin
      if (longint'(at) > board.tc_pulse_clear_edge && at + 2 <= now &&
          install_edges.exists(at + 1) && install_edges.exists(at + 2)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // An OKAY last beat two edges after the redirect, of a fill of another line in the set of a
  // first-block line. Its install falls due in the cycle in which fetch reads the first block's
  // trace line.
  function automatic bit beat_before_trace_read();
    foreach (spans[i]) begin
      if (!spans[i].fill || spans[i].done != redirect_edge + 2 ||
          first_block_line(spans[i].line) || board.errored_line.exists(spans[i].line)) begin
        continue;
      end
      foreach (first_lines[k]) begin
        if (spans[i].line[`LFE_IC_LINE_OFF_W+:`LFE_IC_SET_W] ==
            first_lines[k][`LFE_IC_LINE_OFF_W+:`LFE_IC_SET_W]) begin
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // Latency of a fill or walk from its start, or from the redirect if that came later.
  function automatic longint unsigned latency_since(longint unsigned start, longint unsigned now,
                                                    int margin);
    return now - (start > redirect_edge ? start : redirect_edge) + longint'(margin);
  endfunction

  // An sfence.vma by address covers a walk in flight when they agree on the largest page of
  // the walk's mode, and on the ASID when it names one.
  function automatic bit sfence_covers_walk(walk_t w);
    if (sfence_asid_valid && sfence_asid != w.asid) return 0;
    if (w.mode == `LFE_SATP_SV48) return sfence_addr[47:39] == w.vpn[35:27];
    return sfence_addr[38:30] == w.vpn[26:18];
  endfunction

  // Sampled after this edge's handshakes, so that a request accepted or answered at the
  // redirect counts from here with zero cycles. A read whose last beat is at this edge is still
  // in flight.
  function automatic void note_held_requests();
    bit beat_now = axi_rvalid && axi_rready && axi_rlast;

    walk_held = walk_open || ptw_req_valid;
    walk_held_vpn = walk_open ? walk_vpn : ptw_req_vpn;
    walk_held_mode = walk_open ? walk_mode : ptw_req_mode;
    walk_held_answered = 0;

    read_held = axi_arvalid;
    read_held_line = line_of(64'(axi_araddr));
    read_held_accepted = axi_arready;
    read_held_done = cycle;

    full_lines.delete();
    foreach (fill_open[i]) if (fill_open[i]) full_lines.push_back(fill_line[i]);
    if (axi_arvalid && !axi_arready) full_lines.push_back(line_of(64'(axi_araddr)));
    if (beat_now) full_lines.push_back(fill_line[axi_rid]);
    buffers_full = full_lines.size() >= `LFE_IC_FILL_BUFS;
    full_beat_seen = beat_now;
    full_first_beat = cycle;
  endfunction

  task automatic finish_bound(longint unsigned now);
    longint unsigned allowance = 8;
    longint unsigned latency = now - redirect_edge;
    bit quiet = 1;

    if (uop_pc0 != target) begin
      board.fail($sformatf(
                 "first micro-op after the redirect at %0d has pc %h, target %h",
                 redirect_edge,
                 uop_pc0,
                 target
                 ));
    end

    // Tables written since the redirect are read again, because a program can remap its code.
    add_first_lines();

    // Only the first block's own line and page earn the miss allowance. Other fills and walks
    // still make the redirect unfit for the hit-latency figures.
    foreach (spans[i]) begin
      if (spans[i].done > redirect_edge && spans[i].done <= now) begin
        quiet = 0;
        if (first_block_span(spans[i])) begin
          allowance += latency_since(spans[i].start, spans[i].done,
                                     spans[i].fill ? FillMargin : WalkMargin);
        end
      end
    end

    // A fill can forward the first micro-op's beat before its last beat, so fills and walks
    // still open now count with the latency they have reached.
    foreach (fill_open[i]) begin
      if (fill_open[i] && first_block_line(fill_line[i])) begin
        allowance += latency_since(fill_start[i], now, FillMargin);
      end
    end
    if (ar_waiting && first_block_line(line_of(64'(axi_araddr)))) begin
      allowance += latency_since(ar_wait_start, now, FillMargin);
    end
    if (walk_open && first_block_page(walk_vpn, walk_mode)) begin
      allowance += latency_since(walk_start, now, WalkMargin);
    end
    if (walk_waiting && first_block_page(ptw_req_vpn, ptw_req_mode)) begin
      allowance += latency_since(walk_wait_start, now, WalkMargin);
    end
    if (fill_in_flight || walk_open) quiet = 0;
    // A trace line cleared or killed between its selection and its read restarts the block
    // through the name-mismatch repair, which the specification allows 4 more cycles. An event
    // accepted at the edge of the first micro-op came too late to delay it.
    if (board.trace_clear_edge >= longint'(redirect_edge) &&
        board.trace_clear_edge < longint'(now)) begin
      allowance += 4;
      quiet = 0;
    end
    if (straddle) allowance += 10;

    // Squashed requests that the first block waits behind
    if (walk_held && !first_block_page(walk_held_vpn, walk_held_mode)) begin
      allowance += latency_since(redirect_edge, walk_held_answered ? walk_held_done : now, 0);
    end
    if (read_held && !first_block_line(read_held_line)) begin
      allowance += latency_since(redirect_edge, read_held_accepted ? read_held_done : now, 0);
    end
    if (buffers_full && !first_block_read_in(full_lines)) begin
      allowance += latency_since(redirect_edge, full_beat_seen ? full_first_beat : now, 3);
    end

    if (!ready_throughout || older_entries >= `LFE_FTQ_DEPTH) return;

    board.bound_checked++;
    if (allowance == 12 && beat_after_pulse(now)) board.reach("tc_clear_meets_install");
    if (allowance == 12 && three_fills_after_pulse(now)) board.reach("tc_clear_meets_three_fills");
    if (allowance == 8 && source_known && from_trace && beat_before_trace_read()) begin
      board.reach("fill_meets_trace_read");
    end
    if (buffers_full && !first_block_read_in(full_lines) && first_block_missed()) begin
      board.reach("redirect_four_reads_out");
    end
    if (target_g >= 0 && target_g < board.gold.size() && board.ras_depth_before[target_g] >= 32 &&
        older_entries >= 16) begin
      board.reach("deep_redirect_bound");
    end
    if (latency > allowance) begin
      board.fail($sformatf(
                 "redirect at %0d to %h: first micro-op after %0d cycles, bound %0d",
                 redirect_edge,
                 target,
                 latency,
                 allowance
                 ));
    end

    // Trace hits keep every term of the allowance, on a base of 5 cycles instead of 8.
    if (source_known && from_trace) begin
      board.trace_bound_checked++;
      if (latency + 3 > allowance) begin
        board.fail($sformatf(
                   "redirect at %0d to %h: first micro-op from the trace cache after %0d cycles, bound %0d",
                   redirect_edge,
                   target,
                   latency,
                   allowance - 3
                   ));
      end
    end
    if (quiet && !straddle) begin
      if (source_known && from_trace && latency <= 5) board.reach("trace_hit_redirect_bound");
      if (source_known && from_trace) board.trace_latency.push_back(int'(latency));
      else board.hit_latency.push_back(int'(latency));
    end
  endtask

  always @(posedge clk) begin
    bit [63:0] line;
    if (board != null) board.cycle = cycle;
    if (!rst_n || board == null) begin
      ar_waiting = 0;
      walk_waiting = 0;
      walk_open = 0;
      waiting = 0;
      held = 0;
      foreach (fill_open[i]) fill_open[i] = 0;
      lanes_transferred = 0;
      redirects = 0;
      reads = 0;
      walks = 0;
      spans.delete();
      install_edges.delete();
    end else begin
      if (!fencei_ready) install_edges[cycle] = 1;
      // fills
      if (axi_arvalid && !ar_waiting) begin
        ar_waiting = 1;
        ar_wait_start = cycle;
      end
      if (axi_arvalid && !ar_valid_seen && longint'(cycle) - last_sfence_edge <= 4) begin
        board.reach("sfence_then_fill");
      end
      ar_valid_seen = axi_arvalid && !axi_arready;
      if (axi_arvalid && axi_arready) begin
        if (waiting && read_held && !read_held_accepted) begin
          read_held_accepted = 1;
          read_held_done = cycle;
        end
        ar_waiting = 0;
        reads++;
        board.ar_unused[line_of(64'(axi_araddr))] = 1;
        fill_open[axi_arid] = 1;
        fill_start[axi_arid] = ar_wait_start;
        fill_line[axi_arid] = line_of(64'(axi_araddr));
        board.ar_edge[line_of(64'(axi_araddr))] = longint'(cycle);
      end
      if (axi_rvalid && axi_rready) begin
        if (axi_rresp != `LFE_AXI_RESP_OKAY) board.errored_line[fill_line[axi_rid]] = 1;
        if (axi_rlast) begin
          if (waiting && buffers_full && !full_beat_seen) begin
            full_beat_seen  = 1;
            full_first_beat = cycle;
          end
          spans.push_back('{start: fill_start[axi_rid], done: cycle, fill: 1,
                            line: fill_line[axi_rid], vpn: 0, mode: 0});
          fill_open[axi_rid] = 0;
        end
      end

      // walks
      if (ptw_req_valid && !walk_waiting && !walk_open) begin
        walk_waiting = 1;
        walk_wait_start = cycle;
      end
      if (ptw_req_valid && ptw_req_ready) begin
        for (int i = board.stale_walks.size() - 1; i >= 0; i--) begin
          if (board.stale_walks[i].vpn == ptw_req_vpn && board.stale_walks[i].mode == ptw_req_mode &&
              board.stale_walks[i].asid == ptw_req_asid) begin
            board.reach("stale_walk_reissued");
            board.stale_walks.delete(i);
          end
        end
        board.walks.push_back('{at: longint'(cycle), vpn: ptw_req_vpn, mode: ptw_req_mode,
                              asid: ptw_req_asid});
        walks++;
        walk_waiting = 0;
        walk_open = 1;
        walk_start = walk_wait_start;
        walk_vpn = ptw_req_vpn;
        walk_mode = ptw_req_mode;
      end
      if (ptw_resp_valid) begin
        if (waiting && walk_held && !walk_held_answered) begin
          walk_held_answered = 1;
          walk_held_done = cycle;
        end
        spans.push_back('{start: walk_start, done: cycle, fill: 0, line: 0, vpn: walk_vpn,
                          mode: walk_mode});
        walk_open = 0;
      end

      // invalidations
      if (inval_valid && inval_ready) begin
        line = line_of(64'(inval_addr));
        board.inval_edge[line] = longint'(cycle);
        if (board.delivered_count.exists(
                line
            ) && board.delivered_count[line] >= 2 &&
                longint'(cycle) - board.delivered_edge[line] <= 16) begin
          board.reach("inval_of_delivering_line");
        end
      end
      if ((fencei_valid && fencei_ready) || (sfence_valid && sfence_ready) ||
          (inval_valid && inval_ready)) begin
        board.trace_clear_edge = longint'(cycle);
      end
      if (fencei_valid && fencei_ready) begin
        board.fencei_edge = longint'(cycle);
        if (fill_in_flight && board.hot_lines_since_fencei != 0) begin
          board.reach("fencei_fill_hot_lines");
        end
        board.hot_lines_since_fencei = 0;
        board.delivered_count.delete();
      end
      if (sfence_valid && sfence_ready) begin
        last_sfence_edge = longint'(cycle);
        if (fill_in_flight) board.reach("sfence_during_fill");
        if (sfence_addr_valid && walk_open && board.walks.size() != 0 && sfence_covers_walk(
                board.walks[$]
            )) begin
          board.reach("stale_walk");
          board.stale_walks.push_back(board.walks[$]);
        end
        board.sfences.push_back('{at: longint'(cycle), addr_valid: sfence_addr_valid,
                                addr: sfence_addr, asid_valid: sfence_asid_valid,
                                asid: sfence_asid});
      end

      // output group: packed mask, held until taken
      if (!$onehot0(uop_valid + 1'b1))
        board.fail($sformatf("valid mask %b is not packed", uop_valid));
      if (held && !redirect_seen && (uop_valid != held_valid || uop_group != held_group)) begin
        board.fail("micro-op group changed before it was taken");
      end
      held          = uop_valid[0] && !uop_ready;
      held_valid    = uop_valid;
      held_group    = uop_group;
      redirect_seen = redirect_valid;

      // redirect to first micro-op
      if (uop_valid[0] && uop_ready) begin
        lanes_transferred += $countones(uop_valid);
      end
      if (waiting && !uop_ready) ready_throughout = 0;
      // The first queue write after the redirect is the first micro-op, because the redirect
      // flushed the queue.
      if (waiting && !source_known && (trace_wr || decode_wr)) begin
        source_known = 1;
        from_trace   = trace_wr;
      end
      if (waiting && uop_valid[0] && uop_ready && !redirect_valid) begin
        finish_bound(cycle);
        waiting = 0;
      end
      if (uop_valid[0] && uop_ready && line_end_in_group()) begin
        if (redirect_valid) board.reach("redirect_meets_line_end");
        last_line_end_edge = longint'(cycle);
      end
      if (redirect_valid && longint'(cycle) - last_line_end_edge inside {[1 : 4]}) begin
        board.reach("redirect_after_line_end");
      end
      if (redirect_valid) begin
        redirects++;
        waiting          = 1;
        redirect_edge    = cycle;
        target           = redirect_target;
        target_priv      = redirect_priv;
        target_satp      = redirect_satp;
        ready_throughout = 1;
        source_known     = 0;
        from_trace       = 0;
        older_entries    = board.redirect_older_entries;
        target_g         = board.redirect_target_g;
        straddle         = 0;
        if (target[4:0] == 5'd30 && board.redirect_target_g >= 0 &&
            board.redirect_target_g < board.gold.size()) begin
          straddle = board.gold.records[board.redirect_target_g].len != 2;
        end
        first_lines.delete();
        add_first_lines();
        note_held_requests();
        while (spans.size() != 0 && spans[0].done <= cycle) void'(spans.pop_front());
        install_edges.delete();
      end

      // history at the observation point
      if (check_history) begin
        while (board.hist_expect.size() != 0 && board.hist_expect[0].at + 2 < cycle) begin
          board.fail(
              $sformatf(
              "no history check two cycles after the redirect at %0d", board.hist_expect[0].at));
          void'(board.hist_expect.pop_front());
        end
        if (hist_check) begin
          if (board.hist_expect.size() != 0 && board.hist_expect[0].at + 2 == cycle) begin
            board.hist_checked++;
            if (hist_newest != board.hist_expect[0].value) begin
              board.fail($sformatf(
                         "history after the redirect at %0d (golden %0d, pc %h): %h, expected %h",
                         board.hist_expect[0].at,
                         board.hist_expect[0].g,
                         board.gold.records[board.hist_expect[0].g].pc,
                         hist_newest,
                         board.hist_expect[0].value
                         ));
            end
`ifdef LFE_TB_RAS_OBS
            begin
              automatic int g = board.hist_expect[0].g + int'(board.hist_expect[0].ras_after);
              board.ras_checked++;
              if (ras_top != board.ras_top_before[g] || int'(ras_depth) != board.ras_depth_before[g])
              begin
                board.fail($sformatf(
                           "return stack after the redirect at %0d (golden %0d): top %h depth %0d, expected %h depth %0d",
                           board.hist_expect[0].at,
                           board.hist_expect[0].g,
                           ras_top,
                           ras_depth,
                           board.ras_top_before[g],
                           board.ras_depth_before[g]
                           ));
              end
            end
`endif
            void'(board.hist_expect.pop_front());
          end else begin
            board.fail("history check without a named redirect two cycles before");
          end
        end
      end
    end
  end

endmodule
