`include "lfe_defs.vh"

module lfe_icache_tb;
  import lfe_icache_model_pkg::*;

  localparam int HotSetsMax = 6;
  localparam int HotTagsMax = 8;
  localparam longint ProgressLimit = 4000;
  localparam int QuiesceLimit = 4000;
  localparam longint PhaseCycles = 10000;

  // DUT PORTS
  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       be_flush = 1'b0;
  logic                       req_valid = 1'b0;
  logic                       req_ready;
  logic [      `LFE_PA_W-1:5] req_pa = '0;
  logic                       resp_valid;
  logic                       resp_hit;
  logic                       resp_err;
  logic                       resp_fwd;
  logic [ `LFE_IC_HALF_W-1:0] resp_data;
  logic [  `LFE_IC_SET_W-1:0] resp_set;
  logic [  `LFE_IC_WAY_W-1:0] resp_way;
  logic                       resp_cancel = 1'b0;
  logic                       kill_valid;
  logic [  `LFE_IC_SET_W-1:0] kill_set;
  logic [  `LFE_IC_WAY_W-1:0] kill_way;
  logic [    `LFE_PRIV_W-1:0] priv = `LFE_PRIV_S;
  logic                       s_fencei_valid = 1'b0;
  logic                       s_fencei_ready;
  logic                       s_inval_valid = 1'b0;
  logic                       s_inval_ready;
  logic [      `LFE_PA_W-1:0] s_inval_addr = '0;
  logic                       m_axi_arvalid;
  logic                       m_axi_arready = 1'b0;
  logic [  `LFE_AXI_ID_W-1:0] m_axi_arid;
  logic [      `LFE_PA_W-1:0] m_axi_araddr;
  logic [ `LFE_AXI_LEN_W-1:0] m_axi_arlen;
  logic [                2:0] m_axi_arsize;
  logic [                1:0] m_axi_arburst;
  logic [                3:0] m_axi_arcache;
  logic [                2:0] m_axi_arprot;
  logic                       m_axi_rvalid = 1'b0;
  logic                       m_axi_rready;
  logic [  `LFE_AXI_ID_W-1:0] m_axi_rid = '0;
  logic [`LFE_AXI_DATA_W-1:0] m_axi_rdata = '0;
  logic [                1:0] m_axi_rresp = '0;
  logic                       m_axi_rlast = 1'b0;
  logic                       miss_event;
  logic                       access_event;
  logic                       rep_valid = 1'b0;
  logic                       trace_hold = 1'b0;  // the trace cache is not in this testbench
  logic                       pf_valid = 1'b0;
  logic                       pf_ready;
  logic [ `LFE_FTQ_IDX_W-1:0] pf_idx = '0;
  logic [     `LFE_BLK_W-1:0] pf_blk = '0;
  logic                       fetch_take = 1'b0;
  logic [ `LFE_FTQ_IDX_W-1:0] fetch_idx = '0;
  logic                       pf_tlb_valid;
  logic [      `LFE_VA_W-1:0] pf_tlb_va;
  logic                       pf_tlb_hit;
  logic [      `LFE_PA_W-1:0] pf_tlb_pa;
  logic                       pf_issue_event;
  logic                       demand_issue_event;
  logic                       pf_useful_event;

  always #5 clk = ~clk;

  lfe_icache u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .be_flush      (be_flush),
      .rep_valid     (rep_valid),
      .trace_hold    (trace_hold),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .req_pa        (req_pa),
      .resp_valid    (resp_valid),
      .resp_hit      (resp_hit),
      .resp_err      (resp_err),
      .resp_fwd      (resp_fwd),
      .resp_data     (resp_data),
      .resp_set      (resp_set),
      .resp_way      (resp_way),
      .resp_cancel   (resp_cancel),
      .kill_valid    (kill_valid),
      .kill_set      (kill_set),
      .kill_way      (kill_way),
      .priv          (priv),
      .pf_valid      (pf_valid),
      .pf_ready      (pf_ready),
      .pf_idx        (pf_idx),
      .pf_blk        (pf_blk),
      .fetch_take    (fetch_take),
      .fetch_idx     (fetch_idx),
      .pf_tlb_valid  (pf_tlb_valid),
      .pf_tlb_va     (pf_tlb_va),
      .pf_tlb_hit    (pf_tlb_hit),
      .pf_tlb_pa     (pf_tlb_pa),
      .s_fencei_valid(s_fencei_valid),
      .s_fencei_ready(s_fencei_ready),
      .s_inval_valid (s_inval_valid),
      .s_inval_ready (s_inval_ready),
      .s_inval_addr  (s_inval_addr),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .miss_event    (miss_event),
      .access_event  (access_event),
      .pf_issue_event(pf_issue_event),
      .demand_issue_event(demand_issue_event),
      .pf_useful_event(pf_useful_event)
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

  // DIRECTED RUN STATE
  typedef struct {
    int     id;
    line_t  line;
    int     half;
    int     beats;
    longint cycle;
    bit     prefetch;
  } read_t;

  string test_name;
  bit    directed;
  obs_t  last;  // sample of the latest edge
  read_t reads   [$];  // AR handshakes not yet answered
  bit    slave_auto;

  // KNOBS
  int seed;
  int traffic_cycles;
  int sequential_pm;
  int hot_pm;
  int ar_ready_pm;
  int ar_stall_pm;
  int latency_min;
  int latency_max;
  int beat_gap_pm;
  int error_pm;
  int store_pm;
  int inval_pm;
  int fencei_pm;
  int race_pm;
  int after_install_pm;
  int flush_pm;
  int idle_pm;
  int reset_gap_min;
  int reset_gap_max;
  int prefetch_pm;  // share of cycles with the prefetch port on
  int lookahead;  // FTQ entries predicted ahead of fetch
  int trace_pm;
  int tlb_hit_pm;
  int repair_pm;
  longint unsigned tlb_salt;

  // Phases alternate between busy traffic and calm traffic, whose few stores and fences and small
  // working set let sets fill up so that installs replace known lines.
  bit calm;

  function automatic void pick_knobs();
    sequential_pm = calm ? between(100, 300) : between(250, 700);
    hot_pm = calm ? between(950, 990) : between(800, 970);
    ar_ready_pm = between(300, 1000);
    ar_stall_pm = between(0, 20);
    latency_min = between(1, 4);
    latency_max = between(8, 60);
    beat_gap_pm = between(0, 500);
    error_pm = between(30, 120);
    store_pm = calm ? between(1, 3) : between(3, 15);
    inval_pm = calm ? between(1, 3) : between(3, 20);
    fencei_pm = calm ? between(3, 10) : between(10, 40);
    race_pm = between(150, 400);
    after_install_pm = between(150, 400);
    flush_pm = between(2, 10);
    idle_pm = between(0, 150);
    reset_gap_min = between(1500, 3000);
    reset_gap_max = reset_gap_min + between(500, 3000);
    prefetch_pm = chance(150) ? 0 : between(700, 1000);
    lookahead = between(1, 16);
    trace_pm = between(0, 150);
    tlb_hit_pm = between(700, 1000);
    repair_pm = between(2, 10);
    tlb_salt = rand64();
  endfunction

  // WORKING SET
  line_t hot_lines [$];
  line_t calm_lines[$];

  function automatic void pick_lines(ref line_t lines[$], input int sets, input int tags_min,
                                     input int tags_max);
    for (int s = 0; s < sets; s++) begin
      int set = below(`LFE_IC_SETS);
      int tags = between(tags_min, tags_max);
      for (int t = 0; t < tags; t++) begin
        line_t tag = line_t'(rand64() & ((64'd1 << `LFE_IC_TAG_W) - 1));
        lines.push_back((tag << `LFE_IC_SET_W) | line_t'(set));
      end
    end
  endfunction

  function automatic line_t any_line();
    if (calm && chance(hot_pm)) return calm_lines[below(calm_lines.size())];
    if (chance(hot_pm)) return hot_lines[below(hot_lines.size())];
    return line_t'(rand64() & ((64'd1 << (`LFE_PA_W - `LFE_IC_LINE_OFF_W)) - 1));
  endfunction

  function automatic logic [47:5] any_window();
    line_t line = any_line();
    return {line[41:0], 1'(below(2))};
  endfunction

  // Bits 5:0 are ignored by the port but are kept stable while a request waits.
  function automatic logic [47:0] line_address(line_t line);
    return {line[41:0], line[5:0] ^ 6'h2a};
  endfunction

  function automatic logic [47:5] next_window(logic [47:5] window);
    if (chance(sequential_pm)) return window + 1'b1;
    return any_window();
  endfunction

  // TESTBENCH STATE
  icache_model        model;
  longint             salt;
  int                 beat_version;
  bit                 traffic_on;
  bit                 done;

  // requester, as the fetch sequencer
  bit                 fetch_active;
  bit                 fetch_stopped;  // waits for a flush after resp_err
  bit                 fetch_prev_accepted;
  longint             fetch_prev_seq;
  bit                 fetch_prev_live;
  longint             fetch_progress;
  bit                 fetch_pending;  // presented and not yet accepted
  longint             pending_seq;  // entry of the presented request
  longint             flush_at;
  bit                 flush_now;  // be_flush for the coming edge
  bit                 flush_last;  // be_flush of the edge before
  bit                 repair_now;  // rep_valid for the coming edge

  // FTQ, as seen by the fetch and prefetch ports. Entries are numbered by a sequence that never
  // wraps, and the FTQ index is the sequence modulo the depth.
  localparam int FtqDepth = 48;
  logic        [47:5] ftq_window                                         [longint];
  bit                 ftq_trace                                          [longint];
  logic        [ 4:1] ftq_offset                                         [longint];
  longint             bpu_seq;  // next entry to predict
  longint             fetch_seq;  // next entry fetch takes
  longint             pf_seq;  // prefetch pointer
  longint             req_seq;  // entry whose window the requester presents
  longint             pf_presented;
  logic        [47:5] last_window;
  logic        [47:12] va_xor;  // VA page = PA page ^ va_xor

  // reset sequencing
  int                 reset_left;
  bit                 after_reset;
  longint             reset_due;
  int                 resets;

  // invalidations and fence.i
  line_t              inval_queue                                        [$];
  bit                 fencei_pending;
  longint             sched_cycle                                        [$];
  line_t              sched_line                                         [$];
  bit                 sched_fence                                        [$];

  // AXI slave, one read per ID
  bit                 rd_active                                          [4];
  line_t              rd_line                                            [4];
  int                 rd_first                                           [4];
  int                 rd_beats                                           [4];
  longint             rd_ready_at                                        [4];
  int                 rd_err_beat                                        [4];
  logic        [ 1:0] rd_err_code                                        [4];
  int                 ar_stall_left;
  int                 driven_id;
  int                 interleaved;

  function automatic void slave_reset();
    for (int i = 0; i < 4; i++) rd_active[i] = 0;
  endfunction

  // FTQ MODEL
  function automatic logic [5:0] ftq_idx(longint seq);
    return 6'(seq % FtqDepth);
  endfunction

  function automatic logic [63:0] start_va(logic [47:5] window, logic [4:1] offset);
    return {16'd0, window[47:12] ^ va_xor, window[11:5], offset, 1'b0};
  endfunction

  // Every field but the start and the trace bit is random, because the prefetcher reads no other.
  function automatic logic [`LFE_BLK_W-1:0] block_of(logic [47:5] window, logic [4:1] offset,
                                                      bit trace);
    logic [`LFE_BLK_W-1:0] blk;
    for (int i = 0; i < `LFE_BLK_W; i += 64) blk[i+:64] = rand64();
    blk[`LFE_BLK_START_LSB+:64] = start_va(window, offset);
    blk[`LFE_BLK_TRACE_BIT] = trace;
    return blk;
  endfunction

  function automatic void ftq_fill();
    while (bpu_seq < fetch_seq + longint'(lookahead)) begin
      last_window = next_window(last_window);
      ftq_window[bpu_seq] = last_window;
      ftq_trace[bpu_seq] = chance(trace_pm);
      ftq_offset[bpu_seq] = 4'(below(16));
      bpu_seq++;
    end
    foreach (ftq_window[seq]) begin
      if (seq + 2 * FtqDepth < fetch_seq && seq + 2 * FtqDepth < req_seq) begin
        ftq_window.delete(seq);
        ftq_trace.delete(seq);
        ftq_offset.delete(seq);
      end
    end
  endfunction

  // A back-end redirect empties the FTQ and fetch starts somewhere new.
  function automatic void ftq_restart();
    fetch_seq = bpu_seq;
    pf_seq = bpu_seq;
    req_seq = bpu_seq;
    last_window = any_window();
  endfunction

  // A repair removes the entries not yet fetched, and prediction goes on elsewhere.
  function automatic void ftq_repair();
    bpu_seq = fetch_seq;
    pf_seq = fetch_seq;
    req_seq = fetch_seq;
    last_window = any_window();
  endfunction

  // The ITLB's prefetch port maps a page when a hash of it falls under the hit rate.
  function automatic bit tlb_maps(logic [63:12] page, longint unsigned salt, int hit_pm);
    return (mix64(longint'(page) ^ salt) % 1000) < longint'(hit_pm);
  endfunction

  assign pf_tlb_hit = pf_tlb_valid === 1'b1 && pf_tlb_va[63:48] == 16'd0 &&
      tlb_maps(pf_tlb_va[63:12], tlb_salt, tlb_hit_pm);
  assign pf_tlb_pa = {pf_tlb_va[47:12] ^ va_xor, pf_tlb_va[11:0]};

  function automatic void schedule_store(longint at, line_t line, bit fence);
    sched_cycle.push_back(at);
    sched_line.push_back(line);
    sched_fence.push_back(fence);
  endfunction

  function automatic void store_and_publish(line_t line, longint at, bit fence);
    model.store(line, at);
    if (fence) fencei_pending = 1;
    else inval_queue.push_back(line);
  endfunction

  // DRIVER
  // Inputs for the coming edge are set at the falling edge, with stores applied before read data.
  always @(negedge clk) begin
    longint now;
    now = model.cycle + 1;

    if (directed) begin
    end else if (done) begin
      rst_n <= 1'b1;
    end else if (reset_left > 0 || (traffic_on && now >= reset_due)) begin
      if (reset_left == 0) begin
        reset_left = between(1, 4);
        resets++;
      end
      reset_left--;
      if (reset_left == 0) begin
        after_reset = 1;
        reset_due   = now + longint'(between(reset_gap_min, reset_gap_max));
      end
      rst_n <= 1'b0;
      // every valid input is ignored in reset
      be_flush <= 1'(below(2));
      req_valid <= 1'(below(2));
      req_pa <= any_window();
      s_fencei_valid <= 1'(below(2));
      s_inval_valid <= 1'(below(2));
      s_inval_addr <= line_address(any_line());
      m_axi_arready <= 1'(below(2));
      m_axi_rvalid <= 1'(below(2));
      m_axi_rid <= 2'(below(4));
      m_axi_rdata <= {4{rand64()}};
      m_axi_rresp <= 2'(below(4));
      m_axi_rlast <= 1'(below(2));
      rep_valid <= 1'(below(2));
      pf_valid <= 1'(below(2));
      pf_idx <= 6'(below(64));
      pf_blk <= block_of(any_window(), 4'(below(16)), 1'(below(2)));
      fetch_take <= 1'(below(2));
      fetch_idx <= 6'(below(64));
      resp_cancel <= 1'(below(2));
      flush_last = 0;
    end else begin
      bit first;
      first = after_reset;
      after_reset = 0;
      rst_n <= 1'b1;
      drive_stores(now, first);
      drive_prefetch(first);
      drive_requests(first);
      drive_slave(now, first);
    end
  end

  task automatic drive_stores(longint now, bit first);
    bit flush;
    for (int i = 0; i < sched_cycle.size(); i++) begin
      if (sched_cycle[i] <= now) begin
        if (traffic_on) store_and_publish(sched_line[i], now, sched_fence[i]);
        sched_cycle.delete(i);
        sched_line.delete(i);
        sched_fence.delete(i);
        i--;
      end
    end
    if (traffic_on) begin
      if (chance(store_pm)) store_and_publish(any_line(), now, chance(150));
      if (chance(inval_pm)) inval_queue.push_back(any_line());
      if (below(10000) < fencei_pm) fencei_pending = 1;
      // an install is visible now, so an invalidation of its line lands in the cycle after it
      if (s_fencei_ready === 1'b0 && inval_queue.size() == 0 && chance(after_install_pm)) begin
        foreach (model.fills[i]) begin
          if (model.fills[i].state == FillWaitInstall && model.fills[i].stale_at == Never &&
              inval_queue.size() == 0)
            store_and_publish(model.fills[i].line, now, 0);
        end
      end
    end
    // every port is used in the first cycle after reset
    if (first) begin
      fencei_pending = 1;
      if (inval_queue.size() == 0) inval_queue.push_back(any_line());
    end
    s_fencei_valid <= fencei_pending;
    s_inval_valid  <= inval_queue.size() > 0;
    if (inval_queue.size() > 0) s_inval_addr <= line_address(inval_queue[0]);

    flush = traffic_on &&
        (chance(flush_pm) || (flush_at != Never && now >= flush_at) || (first && resets % 2 == 0));
    be_flush <= flush;
    if (flush) begin
      flush_at = Never;
      priv <= (below(3) == 0) ? `LFE_PRIV_U : (below(2) == 0 ? `LFE_PRIV_S : `LFE_PRIV_M);
    end

    // the FTQ repairs in the cycle after a back-end redirect, and on decode redirects
    flush_now  = flush;
    repair_now = traffic_on && !first && (flush_last || chance(repair_pm));
    flush_last = flush;
    rep_valid <= repair_now;
  endtask

  // The prefetch port shows the entry at the prefetch pointer, which is never behind fetch.
  task automatic drive_prefetch(bit first);
    if (first) ftq_restart();
    if (pf_seq < fetch_seq) pf_seq = fetch_seq;
    ftq_fill();
    if (traffic_on && !repair_now && pf_seq < bpu_seq && chance(prefetch_pm)) begin
      pf_valid <= 1'b1;
      pf_idx <= ftq_idx(pf_seq);
      pf_blk <= block_of(ftq_window[pf_seq], ftq_offset[pf_seq], ftq_trace[pf_seq]);
      pf_presented = pf_seq;
    end else begin
      pf_valid <= 1'b0;
    end
  endtask

  // Fetch takes an entry with its first request, as the fetch sequencer does, and a trace entry
  // without one. Neither happens in a flush or repair cycle.
  task automatic drive_requests(bit first);
    bit can_take = !flush_now && !repair_now;
    fetch_take <= 1'b0;
    // the lookup of the request accepted at the last edge, dropped when it was cancelled
    resp_cancel <= fetch_prev_accepted ? !fetch_prev_live : 1'(below(2));
    if (first) begin
      fetch_active  = 1;
      fetch_stopped = 0;
    end
    ftq_fill();
    while (req_seq < fetch_seq && ftq_trace[req_seq]) req_seq++;
    if (!traffic_on || !fetch_active || fetch_stopped) begin
      req_valid <= 1'b0;
      fetch_pending = 0;
    end else if (!fetch_pending && !first && chance(idle_pm)) begin
      req_valid <= 1'b0;
    end else if (req_seq == fetch_seq && ftq_trace[req_seq]) begin
      req_valid <= 1'b0;
      fetch_pending = 0;
      if (can_take) begin
        fetch_take <= 1'b1;
        fetch_idx <= ftq_idx(fetch_seq);
        fetch_seq++;
        req_seq++;
      end
    end else begin
      req_valid <= 1'b1;
      req_pa <= ftq_window[req_seq];
      fetch_pending = 1;
      pending_seq = req_seq;
      if (req_seq == fetch_seq && can_take && (first || req_ready === 1'b1)) begin
        fetch_take <= 1'b1;
        fetch_idx <= ftq_idx(fetch_seq);
        fetch_seq++;
      end
    end
  endtask

  task automatic drive_slave(longint now, bit first);
    int ready[$];
    if (first) m_axi_arready <= 1'b1;
    else if (ar_stall_left > 0) begin
      ar_stall_left--;
      m_axi_arready <= 1'b0;
    end else if (chance(ar_stall_pm)) begin
      ar_stall_left = between(5, 60);
      m_axi_arready <= 1'b0;
    end else m_axi_arready <= chance(ar_ready_pm);

    for (int i = 0; i < 4; i++) begin
      if (rd_active[i] && rd_ready_at[i] <= now && rd_beats[i] < 2) ready.push_back(i);
    end
    driven_id = -1;
    if (ready.size() > 0 && !chance(beat_gap_pm)) begin
      int id = ready[below(ready.size())];
      int half = (rd_beats[id] == 0) ? rd_first[id] : 1 - rd_first[id];
      for (int i = 0; i < 4; i++) if (i != id && rd_active[i] && rd_beats[i] == 1) interleaved++;
      beat_version = model.version_now(rd_line[id]);
      driven_id = id;
      m_axi_rvalid <= 1'b1;
      m_axi_rid <= 2'(id);
      m_axi_rdata <= half_data(rd_line[id], half, beat_version, salt);
      m_axi_rresp <= (rd_err_beat[id] == rd_beats[id]) ? rd_err_code[id] : `LFE_AXI_RESP_OKAY;
      m_axi_rlast <= rd_beats[id] == 1;
    end else begin
      m_axi_rvalid <= 1'b0;
      m_axi_rlast  <= 1'b0;
    end
  endtask

  // MONITOR
  always @(posedge clk) begin
    obs_t o;
    if (!done) begin
      o.rst_n = rst_n;
      o.be_flush = be_flush;
      o.req_valid = req_valid;
      o.req_ready = req_ready;
      o.req_pa = req_pa;
      o.resp_valid = resp_valid;
      o.resp_hit = resp_hit;
      o.resp_err = resp_err;
      o.resp_fwd = resp_fwd;
      o.resp_data = resp_data;
      o.resp_set = resp_set;
      o.resp_way = resp_way;
      o.resp_cancel = resp_cancel;
      o.kill_valid = kill_valid;
      o.kill_set = kill_set;
      o.kill_way = kill_way;
      o.priv = priv;
      o.fencei_valid = s_fencei_valid;
      o.fencei_ready = s_fencei_ready;
      o.inval_valid = s_inval_valid;
      o.inval_ready = s_inval_ready;
      o.inval_addr = s_inval_addr;
      o.arvalid = m_axi_arvalid;
      o.arready = m_axi_arready;
      o.arid = m_axi_arid;
      o.araddr = m_axi_araddr;
      o.arlen = m_axi_arlen;
      o.arsize = m_axi_arsize;
      o.arburst = m_axi_arburst;
      o.arcache = m_axi_arcache;
      o.arprot = m_axi_arprot;
      o.rvalid = m_axi_rvalid;
      o.rready = m_axi_rready;
      o.rid = m_axi_rid;
      o.rdata = m_axi_rdata;
      o.rresp = m_axi_rresp;
      o.rlast = m_axi_rlast;
      o.miss_event = miss_event;
      o.access_event = access_event;
      o.rep_valid = rep_valid;
      o.pf_valid = pf_valid;
      o.pf_ready = pf_ready;
      o.pf_idx = pf_idx;
      o.pf_trace = pf_blk[`LFE_BLK_TRACE_BIT];
      o.pf_start = pf_blk[`LFE_BLK_START_LSB+:64];
      o.pf_tlb_valid = pf_tlb_valid;
      o.pf_tlb_va = pf_tlb_va;
      o.pf_tlb_hit = pf_tlb_hit;
      o.pf_tlb_pa = pf_tlb_pa;
      o.fetch_take = fetch_take;
      o.fetch_idx = fetch_idx;
      o.pf_issue_event = pf_issue_event;
      o.pf_useful_event = pf_useful_event;
      o.beat_version = beat_version;
      model.step(o);
      update(o);
      last = o;
      // every AR handshake is either a prefetch or a demand read
      if (o.rst_n === 1'b1 && demand_issue_event !== (o.arvalid && o.arready && !pf_issue_event))
        model.fail("demand_issue_event does not mark exactly the demand AR handshakes");
      if (directed && o.arvalid === 1'b1 && o.arready === 1'b1)
        reads.push_back('{int'(o.arid), line_t'(o.araddr[47:6]), int'(o.araddr[5]), 0, model.cycle,
                          o.pf_issue_event === 1'b1});
    end
  end

  function automatic void update(obs_t o);
    longint now = model.cycle;
    bit accepted = o.req_valid && o.req_ready;
    bit live = accepted;

    if (!o.rst_n) begin
      slave_reset();
      inval_queue.delete();
      fencei_pending = 0;
      sched_cycle.delete();
      sched_line.delete();
      sched_fence.delete();
      fetch_prev_accepted = 0;
      fetch_active = 0;
      fetch_pending = 0;
      fetch_progress = now;
      flush_at = Never;
      ar_stall_left = 0;
      return;
    end

    // prefetch pointer
    if (o.pf_valid && o.pf_ready) pf_seq = pf_presented + 1;

    if (o.fetch_take && o.req_valid && !o.req_ready)
      model.fail("testbench: fetch took an entry with a request that was not accepted");

    // requester
    if (accepted) begin
      fetch_pending = 0;
      req_seq = pending_seq + 1;
    end
    if (o.be_flush) begin
      fetch_active = traffic_on;
      fetch_stopped = 0;
      fetch_pending = 0;
      ftq_restart();
      fetch_progress = now;
      live = 0;
    end else if (o.rep_valid) begin
      // the repair also clears F0 and F1, so a pending retry is dropped
      fetch_pending = 0;
      ftq_repair();
      fetch_progress = now;
      live = 0;
    end else if (fetch_prev_accepted && fetch_prev_live) begin
      if (o.resp_valid && o.resp_hit) begin
        fetch_progress = now;
      end else if (o.resp_valid && o.resp_err) begin
        live = 0;
        fetch_stopped = 1;
        fetch_pending = 0;
        fetch_progress = now;
        flush_at = now + longint'(between(1, 20));
      end else begin
        // a miss cancels the younger request and the missed window is fetched again
        live = 0;
        fetch_pending = 0;
        req_seq = fetch_prev_seq;
      end
    end
    fetch_prev_accepted = accepted;
    fetch_prev_seq = pending_seq;
    fetch_prev_live = live;
    if (traffic_on && fetch_active && !fetch_stopped && now - fetch_progress > ProgressLimit) begin
      model.fail($sformatf(
                 "watchdog: no hit or error for the fetch of %s in %0d cycles",
                 model.window_name(
                     ftq_window.exists(req_seq) ? ftq_window[req_seq] : '0
                 ),
                 ProgressLimit
                 ));
      fetch_progress = now;
    end

    // invalidation and fence.i ports
    if (o.inval_valid && o.inval_ready && inval_queue.size() > 0) void'(inval_queue.pop_front());
    if (o.fencei_valid && o.fencei_ready) fencei_pending = 0;

    // AXI slave
    if (o.arvalid && o.arready) begin
      int id = int'(o.arid);
      rd_active[id] = 1;
      rd_line[id] = line_t'(o.araddr[47:6]);
      rd_first[id] = int'(o.araddr[5]);
      rd_beats[id] = 0;
      rd_ready_at[id] = now + longint'(between(latency_min, latency_max));
      rd_err_beat[id] = chance(error_pm) ? below(2) : -1;
      rd_err_code[id] = chance(500) ? `LFE_AXI_RESP_SLVERR : `LFE_AXI_RESP_DECERR;
      if (traffic_on && chance(race_pm))
        schedule_store(now + longint'(between(0, int'(rd_ready_at[id] - now) + 2)), rd_line[id],
                       chance(200));
    end
    if (o.rvalid && o.rready && driven_id >= 0) begin
      rd_beats[driven_id]++;
      rd_ready_at[driven_id] = now + (chance(300) ? longint'(between(1, 6)) : 64'd1);
      if (rd_beats[driven_id] == 2) rd_active[driven_id] = 0;
    end
  endfunction

  function automatic bit slave_idle();
    for (int i = 0; i < 4; i++) if (rd_active[i]) return 0;
    return 1;
  endfunction

  function automatic bit model_idle();
    foreach (model.fills[i]) begin
      if (model.fills[i].state == FillWaitAr || model.fills[i].state == FillInFlight ||
          model.fills[i].state == FillWaitInstall)
        return 0;
    end
    return 1;
  endfunction

  // Scenarios that every seed must reach, so that a quiet run cannot pass.
  function automatic void coverage_checks();
    string needed[$] = '{
        "hits_array",
        "hits_forwarded",
        "misses",
        "errors_answered",
        "beats_slverr",
        "beats_decerr",
        "kills",
        "kill_inval",
        "kill_install",
        "inval_of_filling_line",
        "inval_after_install",
        "fencei_with_fills",
        "realloc_over_stale",
        "reset_with_fills",
        "first_cycle_request",
        "first_cycle_fencei",
        "first_cycle_inval",
        "ar_stalls",
        "flushes",
        "error_freed_by_flush",
        "kill_replace_checked",
        "pf_ar",
        "pf_installs",
        "pf_join",
        "pf_useful_forwarded",
        "pf_useful_array",
        "pf_errors",
        "pf_stale",
        "pf_dropped",
        "pf_tlb_skipped",
        "pf_trace_skipped",
        "pf_passed_at_take",
        "pf_held_cycles",
        "pf_reset_in_flight",
        "cancelled_misses"
    };
    foreach (needed[i]) begin
      model.check(model.seen(needed[i]) > 0, {"scenario never reached: ", needed[i]});
    end
    model.check(interleaved > 0, "scenario never reached: interleaved R beats");
  endfunction


  // DIRECTED TESTS
  // Directed code sets inputs at the falling edge and reads the sample of the rising edge that
  // follows, with the model checking every cycle as in the random runs.
  localparam int WaitLimit = 200;

  function automatic void verify(bit ok, string what);
    model.check(ok, {test_name, ": ", what});
  endfunction

  function automatic line_t line_in(int set, int tag);
    return (line_t'(tag) << `LFE_IC_SET_W) | line_t'(set);
  endfunction

  function automatic logic [47:5] window_of(line_t line, int half);
    return {line[41:0], 1'(half)};
  endfunction

  function automatic void give_beat(inout read_t rd, input logic [1:0] resp);
    int half = (rd.beats == 0) ? rd.half : 1 - rd.half;
    beat_version = model.version_now(rd.line);
    m_axi_rvalid = 1'b1;
    m_axi_rid = 2'(rd.id);
    m_axi_rdata = half_data(rd.line, half, beat_version, salt);
    m_axi_rresp = resp;
    m_axi_rlast = rd.beats == 1;
    rd.beats++;
  endfunction

  task automatic tick();
    @(negedge clk);
    m_axi_rvalid = 1'b0;
    m_axi_rlast  = 1'b0;
    m_axi_rresp  = `LFE_AXI_RESP_OKAY;
    if (slave_auto && reads.size() > 0) begin
      read_t rd = reads[0];
      give_beat(rd, `LFE_AXI_RESP_OKAY);
      if (rd.beats == 2) void'(reads.pop_front());
      else reads[0] = rd;
    end
  endtask

  // Returns the oldest unanswered read, and takes it from the automatic slave when pop is set.
  task automatic wait_read(output read_t rd, input bit pop);
    for (int i = 0; i < WaitLimit && reads.size() == 0; i++) tick();
    if (reads.size() == 0) begin
      verify(0, $sformatf("no AR within %0d cycles", WaitLimit));
      rd = '{-1, 0, 0, 2, Never, 0};
    end else begin
      rd = reads[0];
      if (pop) void'(reads.pop_front());
    end
  endtask

  task automatic lookup(line_t line, int half, output obs_t resp, output longint accepted);
    req_valid = 1'b1;
    req_pa = window_of(line, half);
    accepted = Never;
    for (int i = 0; i < 20 && accepted == Never; i++) begin
      tick();
      if (last.req_ready === 1'b1) accepted = model.cycle;
    end
    req_valid = 1'b0;
    tick();
    resp = last;
    verify(accepted != Never, $sformatf("lookup of line 0x%011h never accepted", line));
  endtask

  function automatic bit is_miss(obs_t resp);
    return resp.resp_valid === 1'b1 && resp.resp_hit !== 1'b1 && resp.resp_err !== 1'b1;
  endfunction

  function automatic bit is_array_hit(obs_t resp);
    return resp.resp_valid === 1'b1 && resp.resp_hit === 1'b1 && resp.resp_fwd !== 1'b1;
  endfunction

  task automatic quiesce();
    slave_auto = 1;
    for (int i = 0; i < WaitLimit && !(reads.size() == 0 && model_idle()); i++) tick();
    repeat (4) tick();
    slave_auto = 0;
  endtask

  task automatic cache_line(line_t line, output int way);
    obs_t   resp;
    longint at;
    way = -1;
    for (int attempt = 0; attempt < 3 && way < 0; attempt++) begin
      lookup(line, 0, resp, at);
      if (is_array_hit(resp)) way = int'(resp.resp_way);
      else quiesce();
    end
    verify(way >= 0, $sformatf("line 0x%011h is not cached after its fill", line));
  endtask

  task automatic expect_hit(line_t line, string what);
    obs_t   resp;
    longint at;
    lookup(line, 0, resp, at);
    verify(is_array_hit(resp), $sformatf(
           "%s: lookup of line 0x%011h in cycle %0d did not hit", what, line, at));
  endtask

  // The miss is refilled, so that no fill is left in flight.
  task automatic expect_miss(line_t line, string what);
    obs_t   resp;
    longint at;
    lookup(line, 0, resp, at);
    verify(is_miss(resp), $sformatf(
           "%s: lookup of line 0x%011h in cycle %0d did not miss", what, line, at));
    quiesce();
  endtask

  task automatic start_fill(line_t line, output read_t rd);
    obs_t   resp;
    longint at;
    lookup(line, 0, resp, at);
    verify(is_miss(resp) && resp.miss_event === 1'b1, $sformatf(
           "first lookup of line 0x%011h in cycle %0d did not miss with an allocation", line, at));
    wait_read(rd, 1);
    verify(rd.line == line, $sformatf("AR for line 0x%011h, expected line 0x%011h", rd.line, line));
  endtask

  // ERROR ANSWERED AT THE FIRST FAULTING BEAT
  task automatic test_error_first_beat();
    line_t  line = line_in(10, 'h2a1);
    read_t  rd;
    read_t  again;
    longint last_beat;
    longint error_at = Never;
    longint realloc_at = Never;
    int     errors = 0;

    start_fill(line, rd);
    give_beat(rd, `LFE_AXI_RESP_SLVERR);
    req_valid = 1'b1;
    req_pa = window_of(line, rd.half);

    // fetch retries while the last beat is held back for 20 cycles
    for (int i = 0; i < 21; i++) begin
      if (i == 20) give_beat(rd, `LFE_AXI_RESP_OKAY);
      tick();
      if (last.resp_valid === 1'b1) begin
        verify(last.resp_err !== 1'b1, $sformatf(
               "resp_err in cycle %0d, before the last beat of the failed fill", model.cycle));
        verify(last.resp_hit !== 1'b1, $sformatf(
               "hit in cycle %0d on a line whose first beat failed", model.cycle));
      end
      verify(last.miss_event !== 1'b1, $sformatf(
             "allocation in cycle %0d while the failed fill still owes its last beat", model.cycle
             ));
    end
    last_beat = model.cycle;
    verify(reads.size() == 0, "AR issued before the last beat of the failed fill");

    // one error answer, then a new fill on the following retry
    for (int i = 0; i < 8 && realloc_at == Never; i++) begin
      tick();
      if (last.resp_valid === 1'b1 && last.resp_err === 1'b1) begin
        errors++;
        error_at = model.cycle;
      end
      if (last.miss_event === 1'b1 && error_at != Never) begin
        realloc_at = model.cycle;
        req_valid  = 1'b0;
      end
    end
    req_valid = 1'b0;
    verify(errors == 1, $sformatf(
           "%0d error answers after the last beat in cycle %0d, expected one", errors, last_beat));
    verify(realloc_at != Never && realloc_at - error_at <= 2, $sformatf(
           "no allocation on the retry that followed the error answer in cycle %0d", error_at));
    wait_read(again, 0);
    verify(again.line == line && again.cycle > error_at, $sformatf(
           "no new AR for line 0x%011h after the error answer", line));
    quiesce();
    expect_hit(line, "refetch after the error");
  endtask

  // INSTALL ALLOWED IN THE CYCLE AFTER AN INVALIDATION IS ACCEPTED
  task automatic test_install_after_inval();
    line_t  own                        [4];
    int     own_way                    [4];
    line_t  other = line_in(21, 'h310);
    line_t  fresh = line_in(20, 'h320);
    int     other_way;
    read_t  rd;
    longint t;
    longint install = Never;
    longint other_kill = Never;
    longint victim_kill = Never;
    int     victim = -1;
    int     kills = 0;

    // every way of set 20 valid, the other line in set 21
    for (int k = 0; k < 4; k++) begin
      own[k] = line_in(20, 'h300 + k);
      cache_line(own[k], own_way[k]);
    end
    cache_line(other, other_way);
    quiesce();

    // last beat of the fresh line in the cycle the invalidation is accepted
    start_fill(fresh, rd);
    give_beat(rd, `LFE_AXI_RESP_OKAY);
    tick();
    give_beat(rd, `LFE_AXI_RESP_OKAY);
    s_inval_valid = 1'b1;
    s_inval_addr  = line_address(other);
    tick();
    t = model.cycle;
    verify(last.inval_valid === 1'b1 && last.inval_ready === 1'b1, $sformatf(
           "case not reached: invalidation not accepted in cycle %0d, the cycle of the last beat", t
           ));
    s_inval_valid = 1'b0;

    for (int i = 0; i < 8; i++) begin
      if (i > 0) tick();
      if (last.fencei_ready === 1'b0 && install == Never) install = model.cycle;
      if (last.kill_valid === 1'b1) begin
        kills++;
        if (int'(last.kill_set) == 21 && int'(last.kill_way) == other_way) other_kill = model.cycle;
        if (int'(last.kill_set) == 20) begin
          victim_kill = model.cycle;
          for (int k = 0; k < 4; k++) if (own_way[k] == int'(last.kill_way)) victim = k;
        end
      end
    end
    verify(install != Never && install != t + 1, $sformatf(
           "install in cycle %0d, expected after cycle %0d (invalidation accepted in %0d)",
           install,
           t + 1,
           t
           ));
    verify(other_kill != Never, $sformatf(
           "no kill of set 21 way %0d after the invalidation accepted in cycle %0d", other_way, t));
    verify(victim >= 0, $sformatf("no kill in set 20 for the install in cycle %0d", install));
    verify(kills == 2 && other_kill != victim_kill, $sformatf(
           "%0d kills, invalidation kill in cycle %0d and install kill in cycle %0d",
           kills,
           other_kill,
           victim_kill
           ));
    quiesce();

    for (int k = 0; k < 4; k++) if (k != victim) expect_hit(own[k], "line kept in set 20");
    expect_hit(fresh, "installed line");
    if (victim >= 0) expect_miss(own[victim], "replaced line");
    expect_miss(other, "invalidated line");
  endtask

  // INVALIDATION ACCEPTED WHENEVER NO INSTALL HAPPENS IN THAT CYCLE
  task automatic test_inval_without_install();
    line_t  cached = line_in(31, 'h400);
    line_t  line = line_in(30, 'h401);
    line_t  targets                     [$];
    int     way;
    int     next = 0;
    read_t  rd;
    longint presented;
    longint last_beat = Never;
    longint install = Never;

    cache_line(cached, way);
    targets.push_back(cached);
    for (int k = 1; k < 24; k++) targets.push_back(line_in(32 + k % 8, 'h410 + k));

    start_fill(line, rd);
    give_beat(rd, `LFE_AXI_RESP_OKAY);

    // invalidations held high for 20 cycles from two cycles before the last beat
    s_inval_valid = 1'b1;
    s_inval_addr  = line_address(targets[0]);
    presented     = model.cycle + 1;
    for (int i = 0; i < 20; i++) begin
      if (i == 2) give_beat(rd, `LFE_AXI_RESP_OKAY);
      tick();
      if (i == 2) last_beat = model.cycle;
      if (last.fencei_ready === 1'b0 && install == Never) install = model.cycle;
      if (last.inval_ready === 1'b1) begin
        verify(model.cycle - presented < 5, $sformatf(
               "invalidation of line 0x%011h presented in cycle %0d accepted in cycle %0d",
               targets[next],
               presented,
               model.cycle
               ));
        next++;
        s_inval_addr = line_address(targets[next]);
        presented = model.cycle + 1;
      end
    end
    s_inval_valid = 1'b0;
    verify(model.cycle - presented < 4, $sformatf(
           "invalidation of line 0x%011h presented in cycle %0d still waits in cycle %0d",
           targets[next],
           presented,
           model.cycle
           ));
    verify(install != Never && install > last_beat && install - last_beat <= 2, $sformatf(
           "install in cycle %0d, last beat in cycle %0d", install, last_beat));
    verify(next >= 15, $sformatf("only %0d invalidations accepted in 20 cycles", next));
    quiesce();

    expect_hit(line, "filled line");
    expect_miss(cached, "invalidated line");
  endtask

  // FENCE.I ACCEPTED IN AN INSTALL CYCLE
  task automatic test_fencei_install_cycle();
    line_t  probe = line_in(40, 'h500);
    line_t  line = line_in(41, 'h501);
    read_t  rd;
    read_t  again;
    longint last_beat;
    longint raised;
    longint accepted = Never;
    int     delay = -1;
    obs_t   resp;
    longint at;

    // install delay of an undisturbed fill
    start_fill(probe, rd);
    give_beat(rd, `LFE_AXI_RESP_OKAY);
    tick();
    give_beat(rd, `LFE_AXI_RESP_OKAY);
    tick();
    last_beat = model.cycle;
    for (int i = 1; i < 10 && delay < 0; i++) begin
      tick();
      if (last.fencei_ready === 1'b0) delay = i;
    end
    verify(delay > 0, "no install after the last beat of an undisturbed fill");
    quiesce();
    if (delay <= 0) return;

    // store to the line after its AR, fence.i raised in the install cycle
    start_fill(line, rd);
    give_beat(rd, `LFE_AXI_RESP_OKAY);
    tick();
    give_beat(rd, `LFE_AXI_RESP_OKAY);
    tick();
    last_beat = model.cycle;
    repeat (delay - 1) tick();
    model.store(line, model.cycle + 1);
    s_fencei_valid = 1'b1;
    tick();
    raised = model.cycle;
    verify(last.fencei_ready === 1'b0, $sformatf(
           "case not reached: cycle %0d, %0d after the last beat, is not an install cycle",
           raised,
           delay
           ));
    for (int i = 0; i < 8 && accepted == Never; i++) begin
      if (last.fencei_ready === 1'b1) accepted = model.cycle;
      else tick();
    end
    s_fencei_valid = 1'b0;
    verify(accepted != Never && accepted - raised < 5, $sformatf(
           "fence.i raised in cycle %0d accepted in cycle %0d", raised, accepted));

    lookup(line, 0, resp, at);
    verify(at == accepted + 1 && is_miss(resp) && resp.miss_event === 1'b1, $sformatf(
           "first lookup after fence.i (cycle %0d, accepted %0d) did not miss with an allocation",
           at,
           accepted
           ));
    wait_read(again, 0);
    verify(again.line == line && again.cycle > at, $sformatf(
           "no new AR for line 0x%011h after fence.i", line));
    quiesce();
    expect_hit(line, "refetch after fence.i");
  endtask

  // KILL NOT APPLIED TO THE F1 RESULT OF ITS OWN CYCLE
  // The victim way is not specified, so each attempt guesses it from the ways of the earlier
  // installs and the attempt counts only when the guess was right.
  task automatic test_kill_f1_result();
    line_t held        [4];
    int    way;
    int    installs    [$];
    int    delay = 1;
    bit    reached = 0;

    for (int k = 0; k < 4; k++) begin
      line_t line = line_in(50, 'h600 + k);
      cache_line(line, way);
      if (way >= 0) held[way] = line;
    end
    quiesce();

    for (int attempt = 0; attempt < 12 && !reached; attempt++) begin
      line_t  line = line_in(50, 'h620 + attempt);
      int     guess = 0;
      read_t  rd;
      longint last_beat;
      longint looked = Never;
      longint install = Never;
      longint kill_at = Never;
      obs_t   answer;
      int     installed;

      if (installs.size() >= 2) guess = (2 * installs[$] - installs[$-1] + 8) % 4;
      else if (installs.size() == 1) guess = (installs[$] + 1) % 4;

      // last beat in t - delay, lookup of the guessed victim in t - 1
      start_fill(line, rd);
      give_beat(rd, `LFE_AXI_RESP_OKAY);
      tick();
      give_beat(rd, `LFE_AXI_RESP_OKAY);
      for (int i = 0; i < 8; i++) begin
        if (i == delay - 1) begin
          req_valid = 1'b1;
          req_pa = window_of(held[guess], 0);
        end
        tick();
        if (i == 0) last_beat = model.cycle;
        if (req_valid && last.req_ready === 1'b1) looked = model.cycle;
        req_valid = 1'b0;
        if (last.fencei_ready === 1'b0 && install == Never) begin
          install = model.cycle;
          answer  = last;
        end
        if (last.kill_valid === 1'b1 && int'(last.kill_set) == 50 && kill_at == Never)
          kill_at = model.cycle;
      end
      quiesce();
      cache_line(line, installed);
      if (install == Never || installed < 0) break;
      delay = int'(install - last_beat);

      if (looked == install - 1 && is_array_hit(answer) && int'(answer.resp_way) == installed) begin
        reached = 1;
        verify(int'(answer.resp_set) == 50, $sformatf("resp_set %0d, expected 50", answer.resp_set
               ));
        verify(kill_at >= install && kill_at <= install + 3, $sformatf(
               "hit on set 50 way %0d answered in install cycle %0d, kill of that way in cycle %0d",
               installed,
               install,
               kill_at
               ));
        $display("%s: attempt %0d, install in cycle %0d, kill %0d cycles later", test_name,
                 attempt, install, kill_at - install);
      end
      installs.push_back(installed);
      held[installed] = line;
    end
    verify(reached,
           "case not reached: no lookup hit the victim way in the cycle before its install");
  endtask

  // VALID BITS REGISTERED IN F0
  task automatic test_valid_bits_f0();
    line_t  line = line_in(60, 'h700);
    int     way;
    longint t;
    obs_t   answer                    [3];
    read_t  again;
    bit     allocated;

    cache_line(line, way);
    quiesce();

    // invalidation accepted in t with lookups in t, t + 1 and t + 2
    model.store(line, model.cycle + 1);
    s_inval_valid = 1'b1;
    s_inval_addr = line_address(line);
    req_valid = 1'b1;
    req_pa = window_of(line, 0);
    for (int i = 0; i < 4; i++) begin
      tick();
      if (i == 0) begin
        t = model.cycle;
        verify(last.inval_ready === 1'b1, $sformatf(
               "case not reached: invalidation not accepted in cycle %0d", t));
        s_inval_valid = 1'b0;
      end
      if (i < 3)
        verify(last.req_ready === 1'b1, $sformatf("lookup in cycle %0d not accepted", model.cycle));
      if (i == 2) req_valid = 1'b0;
      if (i > 0) answer[i-1] = last;
    end
    allocated = answer[0].miss_event === 1'b1 || answer[1].miss_event === 1'b1;
    verify(answer[0].resp_valid === 1'b1, "no answer to the lookup in the acceptance cycle");
    verify(is_miss(answer[1]), $sformatf(
           "lookup in cycle %0d, after the invalidation accepted in %0d, did not miss", t + 1, t));
    verify(is_miss(answer[2]), $sformatf(
           "lookup in cycle %0d, after the invalidation accepted in %0d, did not miss", t + 2, t));
    verify(allocated, "no allocation for the lookups after the invalidation");
    wait_read(again, 0);
    verify(again.line == line && again.cycle > t, $sformatf(
           "no new AR for line 0x%011h after the invalidation", line));
    quiesce();
    expect_hit(line, "refetch after the invalidation");
  endtask


  // PREFETCH
  // The prefetcher takes the block in cycle t, probes in t and allocates in t + 1 at the
  // earliest, so these tests watch the AR channel rather than count cycles.
  task automatic offer_prefetch(line_t line, int half, int idx, bit trace, output bit taken);
    pf_valid = 1'b1;
    pf_idx = 6'(idx);
    pf_blk = block_of(window_of(line, half), 4'(below(16)), trace);
    taken = 0;
    for (int i = 0; i < WaitLimit && !taken; i++) begin
      tick();
      if (last.pf_ready === 1'b1) taken = 1;
    end
    pf_valid = 1'b0;
    verify(taken, $sformatf("prefetch block of line 0x%011h never taken", line));
  endtask

  task automatic start_prefetch(line_t line, int half, int idx, output read_t rd);
    bit taken;
    offer_prefetch(line, half, idx, 0, taken);
    wait_read(rd, 1);
    verify(rd.prefetch && rd.line == line && rd.half == half, $sformatf(
           "read of line 0x%011h half %0d (prefetch %0d), expected a prefetch of line 0x%011h half %0d",
           rd.line,
           rd.half,
           rd.prefetch,
           line,
           half
           ));
  endtask

  task automatic expect_no_read(int cycles, string what);
    for (int i = 0; i < cycles && reads.size() == 0; i++) tick();
    verify(reads.size() == 0, $sformatf("%s: unexpected AR for line 0x%011h", what, reads[0].line));
    reads.delete();
  endtask

  task automatic finish_read(inout read_t rd, input logic [1:0] first_resp);
    give_beat(rd, first_resp);
    tick();
    give_beat(rd, `LFE_AXI_RESP_OKAY);
    tick();
  endtask

  // PREFETCH HIT: the first hit counts as useful, the second does not
  task automatic test_pf_hit();
    line_t line = line_in(70, 'h800);
    read_t rd;
    obs_t resp;
    longint at;
    int allocations = model.seen("allocations");

    start_prefetch(line, 1, 5, rd);
    finish_read(rd, `LFE_AXI_RESP_OKAY);
    quiesce();
    lookup(line, 0, resp, at);
    verify(is_array_hit(resp) && resp.pf_useful_event === 1'b1, $sformatf(
           "first lookup of the prefetched line in cycle %0d: hit %b fwd %b useful %b",
           at,
           resp.resp_hit,
           resp.resp_fwd,
           resp.pf_useful_event
           ));
    lookup(line, 1, resp, at);
    verify(is_array_hit(resp) && resp.pf_useful_event !== 1'b1, $sformatf(
           "second lookup of the prefetched line in cycle %0d: hit %b useful %b",
           at,
           resp.resp_hit,
           resp.pf_useful_event
           ));
    verify(model.seen("allocations") == allocations, "a demand fill was allocated");
  endtask

  // DEMAND MISS JOINS A PREFETCH
  task automatic test_pf_join();
    line_t line = line_in(71, 'h810);
    read_t rd;
    obs_t resp;
    longint at;

    start_prefetch(line, 0, 6, rd);
    for (int k = 0; k < 4; k++) begin
      lookup(line, k % 2, resp, at);
      verify(is_miss(resp) && resp.miss_event !== 1'b1, $sformatf(
             "lookup in cycle %0d of a line being prefetched: miss %b, allocation %b",
             at,
             is_miss(
                 resp
             ),
             resp.miss_event
             ));
    end
    verify(reads.size() == 0, "second read of a line being prefetched");
    give_beat(rd, `LFE_AXI_RESP_OKAY);
    tick();
    lookup(line, 0, resp, at);
    verify(resp.resp_fwd === 1'b1 && resp.pf_useful_event === 1'b1, $sformatf(
           "lookup in cycle %0d after the first beat: fwd %b useful %b",
           at,
           resp.resp_fwd,
           resp.pf_useful_event
           ));
    give_beat(rd, `LFE_AXI_RESP_OKAY);
    tick();
    quiesce();
    lookup(line, 1, resp, at);
    verify(is_array_hit(resp) && resp.pf_useful_event !== 1'b1, $sformatf(
           "lookup in cycle %0d after install: hit %b useful %b",
           at,
           resp.resp_hit,
           resp.pf_useful_event
           ));
    expect_no_read(10, "after the joined prefetch");
  endtask

  // INVALIDATION OR FENCE.I RACING A PREFETCH FILL
  // Phase 0 publishes in the earliest allocation cycle, two cycles after the block is taken
  // (the take register's lookup and probe cycle comes between), phase 1 after the AR, phase 2
  // between the beats.
  task automatic pf_publish_race(bit fence);
    for (int phase = 0; phase < 3; phase++) begin
      line_t line = line_in(72 + phase, fence ? 'h840 : 'h820);
      read_t rd;
      obs_t resp;
      longint at;
      longint published = Never;
      bit taken;

      offer_prefetch(line, phase % 2, 7 + phase, 0, taken);
      if (phase == 0) begin
        tick();
        model.store(line, model.cycle + 1);
        if (fence) s_fencei_valid = 1'b1;
        else begin
          s_inval_valid = 1'b1;
          s_inval_addr  = line_address(line);
        end
        tick();
        published = model.cycle;
        verify(fence ? last.fencei_ready === 1'b1 : last.inval_ready === 1'b1,
               "publication not accepted in the earliest allocation cycle");
        s_fencei_valid = 1'b0;
        s_inval_valid  = 1'b0;
      end
      wait_read(rd, 1);
      verify(rd.prefetch && rd.line == line, $sformatf(
             "phase %0d: no prefetch read of line 0x%011h", phase, line));
      if (phase == 2) begin
        give_beat(rd, `LFE_AXI_RESP_OKAY);
        tick();
      end
      if (phase > 0) begin
        model.store(line, model.cycle + 1);
        if (fence) s_fencei_valid = 1'b1;
        else begin
          s_inval_valid = 1'b1;
          s_inval_addr  = line_address(line);
        end
        tick();
        published = model.cycle;
        verify(fence ? last.fencei_ready === 1'b1 : last.inval_ready === 1'b1,
               "publication not accepted while the prefetch was in flight");
        s_fencei_valid = 1'b0;
        s_inval_valid  = 1'b0;
      end
      if (phase == 2) begin
        give_beat(rd, `LFE_AXI_RESP_OKAY);
        tick();
      end else begin
        finish_read(rd, `LFE_AXI_RESP_OKAY);
      end
      repeat (8) tick();
      lookup(line, 0, resp, at);
      verify(is_miss(resp) && resp.miss_event === 1'b1, $sformatf(
             "phase %0d: lookup in cycle %0d after the stale prefetch (published in %0d) did not miss with an allocation",
             phase,
             at,
             published
             ));
      quiesce();
      expect_hit(line, "refetch after the stale prefetch");
    end
  endtask

  task automatic test_pf_inval_race();
    pf_publish_race(0);
  endtask

  task automatic test_pf_fencei_race();
    pf_publish_race(1);
  endtask

  // ERROR PREFETCH: no answer, not installed, fetched again on demand
  // Round 0 fails the first beat. In round 1 a demand lookup joins, takes the good first half,
  // and the second beat fails.
  task automatic test_pf_error();
    for (int round = 0; round < 2; round++) begin
      line_t line = line_in(76 + round, 'h850);
      read_t rd;
      read_t again;
      obs_t resp;
      longint at;
      longint allocated;

      start_prefetch(line, 1, 10 + round, rd);
      if (round == 1) begin
        lookup(line, 1, resp, at);
        verify(is_miss(resp) && resp.miss_event !== 1'b1, "lookup did not join the prefetch");
        give_beat(rd, `LFE_AXI_RESP_OKAY);
        tick();
        lookup(line, 1, resp, at);
        verify(resp.resp_fwd === 1'b1 && resp.pf_useful_event === 1'b1,
               "good first half of the prefetch not forwarded");
        give_beat(rd, `LFE_AXI_RESP_SLVERR);
      end else begin
        give_beat(rd, `LFE_AXI_RESP_DECERR);
        tick();
        give_beat(rd, `LFE_AXI_RESP_OKAY);
      end

      // lookups in every cycle from the last beat on, the release cycle included
      req_valid = 1'b1;
      req_pa = window_of(line, 0);
      allocated = Never;
      for (int i = 0; i < 8 && allocated == Never; i++) begin
        tick();
        verify(last.resp_err !== 1'b1, $sformatf(
               "round %0d: resp_err in cycle %0d for a failed prefetch", round, model.cycle));
        if (last.miss_event === 1'b1) allocated = model.cycle;
      end
      req_valid = 1'b0;
      verify(allocated != Never, $sformatf(
             "round %0d: no demand allocation within 8 cycles of the failed prefetch", round));
      wait_read(again, 0);
      verify(again.line == line && !again.prefetch, "no demand read after the failed prefetch");
      quiesce();
      expect_hit(line, "fetch after the failed prefetch");
    end
  endtask

  // PREFETCH KEEPS ONE BUFFER FOR DEMAND
  task automatic test_pf_keep_demand();
    read_t held[3];
    read_t demand;
    read_t late;
    line_t fourth = line_in(83, 'h870);
    line_t next = line_in(84, 'h871);
    line_t missed = line_in(85, 'h872);
    obs_t resp;
    longint at;
    bit taken;
    bit stalled = 0;

    for (int k = 0; k < 3; k++) start_prefetch(line_in(80 + k, 'h860 + k), 0, 12 + k, held[k]);
    offer_prefetch(fourth, 0, 15, 0, taken);
    pf_valid = 1'b1;
    pf_idx = 6'd16;
    pf_blk = block_of(window_of(next, 0), 4'd0, 0);
    for (int i = 0; i < 20; i++) begin
      tick();
      if (last.pf_ready !== 1'b1) stalled = 1;
    end
    pf_valid = 1'b0;
    verify(stalled, "prefetch port never stalled with one buffer left");
    verify(reads.size() == 0, "prefetch took the last free buffer");

    lookup(missed, 0, resp, at);
    verify(is_miss(resp) && resp.miss_event === 1'b1, "demand miss found no free buffer");
    wait_read(demand, 1);
    verify(demand.line == missed && !demand.prefetch, "no demand read for the miss");

    finish_read(held[0], `LFE_AXI_RESP_OKAY);
    repeat (6) tick();
    verify(reads.size() == 0, "prefetch allocated with one buffer free");
    finish_read(held[1], `LFE_AXI_RESP_OKAY);
    wait_read(late, 1);
    verify(late.prefetch && late.line == fourth, $sformatf(
           "read of line 0x%011h after two buffers freed, expected the held prefetch", late.line));
    reads.push_back(late);
    reads.push_back(held[2]);
    reads.push_back(demand);
    quiesce();
  endtask

  // PREFETCH BLOCKS THAT ALLOCATE NOTHING
  task automatic test_pf_drop();
    line_t cached = line_in(90, 'h880);
    line_t demand = line_in(91, 'h881);
    read_t rd;
    obs_t resp;
    longint at;
    bit taken;
    int way;

    // no translation
    tlb_hit_pm = 0;
    offer_prefetch(line_in(92, 'h882), 0, 20, 0, taken);
    expect_no_read(30, "block without a translation");
    tlb_hit_pm = 1000;

    // trace block
    offer_prefetch(line_in(93, 'h883), 0, 21, 1, taken);
    expect_no_read(30, "trace block");

    // taken by fetch in the same cycle
    fetch_take = 1'b1;
    fetch_idx = 6'd22;
    offer_prefetch(line_in(94, 'h884), 0, 22, 0, taken);
    fetch_take = 1'b0;
    expect_no_read(30, "block taken by fetch in the same cycle");

    // taken by fetch in the cycle after
    offer_prefetch(line_in(95, 'h885), 0, 23, 0, taken);
    fetch_take = 1'b1;
    fetch_idx = 6'd23;
    tick();
    fetch_take = 1'b0;
    expect_no_read(30, "block taken by fetch in the cycle after");

    // flushed and repaired in the cycle after
    offer_prefetch(line_in(96, 'h886), 0, 24, 0, taken);
    be_flush = 1'b1;
    tick();
    be_flush = 1'b0;
    expect_no_read(30, "block flushed in the cycle after");
    offer_prefetch(line_in(97, 'h887), 0, 25, 0, taken);
    rep_valid = 1'b1;
    tick();
    verify(last.pf_ready !== 1'b1, "pf_ready high in a repair cycle");
    rep_valid = 1'b0;
    expect_no_read(30, "block repaired in the cycle after");

    // line cached, or being fetched on demand
    cache_line(cached, way);
    quiesce();
    offer_prefetch(cached, 1, 26, 0, taken);
    expect_no_read(30, "cached line");
    lookup(demand, 0, resp, at);
    wait_read(rd, 1);
    offer_prefetch(demand, 1, 27, 0, taken);
    expect_no_read(30, "line of a demand fill");
    reads.push_back(rd);
    quiesce();
    expect_hit(demand, "demand fill");
  endtask

  // RESET WITH PREFETCHES IN FLIGHT, THEN EVERY PORT IN THE FIRST CYCLE
  task automatic test_pf_reset();
    line_t first_line = line_in(100, 'h890);
    line_t after = line_in(101, 'h891);
    line_t looked = line_in(102, 'h892);
    read_t rd[2];
    read_t again;
    obs_t resp;
    longint at;

    start_prefetch(first_line, 0, 30, rd[0]);
    start_prefetch(line_in(103, 'h893), 1, 31, rd[1]);
    give_beat(rd[0], `LFE_AXI_RESP_OKAY);
    tick();
    verify(model.flying_buffers() == 2, "case not reached: two prefetches in flight");

    rst_n = 1'b0;
    pf_valid = 1'b1;
    pf_blk = block_of(window_of(after, 0), 4'd0, 0);
    repeat (3) begin
      tick();
      verify(last.pf_ready === 1'b0, "pf_ready high in reset");
    end
    reads.delete();

    // first cycle after reset
    rst_n = 1'b1;
    pf_idx = 6'd32;
    req_valid = 1'b1;
    req_pa = window_of(looked, 0);
    s_fencei_valid = 1'b1;
    s_inval_valid = 1'b1;
    s_inval_addr = line_address(first_line);
    tick();
    verify(last.pf_ready === 1'b1 && last.req_ready === 1'b1 && last.fencei_ready === 1'b1 &&
               last.inval_ready === 1'b1, "a port was not ready in the first cycle after reset");
    pf_valid = 1'b0;
    req_valid = 1'b0;
    s_fencei_valid = 1'b0;
    s_inval_valid = 1'b0;
    tick();
    verify(is_miss(last) && last.miss_event === 1'b1, "first lookup after reset did not allocate");
    quiesce();
    expect_hit(looked, "line looked up in the first cycle");
    lookup(after, 0, resp, at);
    verify(is_array_hit(resp) && resp.pf_useful_event === 1'b1,
           "block taken in the first cycle after reset was not prefetched");
    lookup(first_line, 0, resp, at);
    verify(is_miss(resp), "line prefetched before reset hit after it");
    quiesce();
  endtask

  // CANCELLED LOOKUP BEHIND A MISS
  // Four reads are in flight and the first is stale, so its buffer is free two cycles after its
  // last beat. The older block misses with no buffer free, the request behind it is cancelled
  // and misses as the buffer frees, and the older block's retry must get that buffer.
  task automatic test_cancel_no_alloc();
    line_t older = line_in(110, 'h900);
    line_t younger = line_in(111, 'h901);
    read_t rd[4];
    read_t again;
    longint t;

    for (int k = 0; k < 4; k++) start_fill(line_in(112 + k, 'h910 + k), rd[k]);
    s_inval_valid = 1'b1;
    s_inval_addr  = line_address(rd[0].line);
    tick();
    verify(last.inval_ready === 1'b1, "case not reached: invalidation of a filling line refused");
    s_inval_valid = 1'b0;
    give_beat(rd[0], `LFE_AXI_RESP_OKAY);
    tick();

    // cycle t: older block looked up, last beat of the stale fill
    req_valid = 1'b1;
    req_pa = window_of(older, 0);
    give_beat(rd[0], `LFE_AXI_RESP_OKAY);
    tick();
    t = model.cycle;
    verify(last.req_ready === 1'b1, $sformatf("lookup of the older block in cycle %0d refused", t));

    // t + 1: the older block misses, and the request behind it is accepted
    req_pa = window_of(younger, 0);
    tick();
    verify(is_miss(last) && last.miss_event !== 1'b1, $sformatf(
           "case not reached: older block in cycle %0d did not miss without a free buffer", t + 1));
    verify(last.req_ready === 1'b1, $sformatf("younger lookup in cycle %0d refused", t + 1));

    // t + 2: the younger lookup is cancelled, and the older block is retried
    resp_cancel = 1'b1;
    req_pa = window_of(older, 0);
    tick();
    resp_cancel = 1'b0;
    req_valid = 1'b0;
    verify(is_miss(last), $sformatf("cancelled lookup in cycle %0d did not miss", t + 2));
    verify(last.miss_event !== 1'b1, $sformatf(
           "cancelled lookup of line 0x%011h in cycle %0d allocated a fill buffer", younger, t + 2));

    // t + 3: the retry takes the freed buffer
    tick();
    verify(is_miss(last) && last.miss_event === 1'b1, $sformatf(
           "retry of the older block in cycle %0d found no buffer after the stale fill freed one",
           t + 3));
    wait_read(again, 1);
    verify(again.line == older && !again.prefetch, $sformatf(
           "first read after the buffer freed is for line 0x%011h, expected the older block 0x%011h",
           again.line,
           older
           ));
    for (int k = 1; k < 4; k++) reads.push_back(rd[k]);
    reads.push_back(again);
    quiesce();
    expect_no_read(10, "after the cancelled lookup");
    expect_hit(older, "older block");
    expect_miss(younger, "line of the cancelled lookup");
  endtask

  // FIRST REQUEST AFTER A RESTART MEETS COMPLETED FILLS
  // Phase 0 is a back-end redirect, the FTQ's repair in the next cycle, and the repair of a
  // failed trace read four cycles later. Phase 1 is a repair alone. Fills complete in the
  // cycles up to the second after the last repair, and the request comes in the third. Phase 2
  // repairs every fourth cycle while two fills complete, and no install may wait more than the
  // two held cycles of a restart.
  task automatic test_restart_install();
    line_t hit_line = line_in(120, 'ha00);
    int way;

    cache_line(hit_line, way);
    quiesce();
    for (int phase = 0; phase < 3; phase++) begin
      int fills = phase == 0 ? 3 : 2;
      int beat_from = phase == 2 ? 2 : 3 - fills;  // loop cycle of the first last beat
      read_t rd[3];
      longint repaired = Never;
      longint asked = Never;
      int installs = 0;
      int held = 0;
      int held_most = 0;

      for (int k = 0; k < fills; k++) start_fill(line_in(121 + 4 * phase + k, 'ha10 + k), rd[k]);
      for (int k = 0; k < fills; k++) begin
        give_beat(rd[k], `LFE_AXI_RESP_OKAY);
        tick();
      end

      if (phase == 0) begin
        be_flush = 1'b1;
        tick();
        be_flush = 1'b0;
        rep_valid = 1'b1;
        tick();
        rep_valid = 1'b0;
        repeat (3) tick();
      end
      for (int i = 0; i < 24 && asked == Never; i++) begin
        if (phase < 2 ? i == 0 : i % 4 == 0) rep_valid = 1'b1;
        if (i >= beat_from && i < beat_from + fills)
          give_beat(rd[i-beat_from], `LFE_AXI_RESP_OKAY);
        if (phase < 2 && i == 3) begin
          req_valid = 1'b1;
          req_pa = window_of(hit_line, 0);
        end
        tick();
        rep_valid = 1'b0;
        if (i == 0) repaired = model.cycle;
        if (req_valid) asked = model.cycle;
        req_valid = 1'b0;
        if (last.fencei_ready === 1'b0) installs++;
        if (last.inval_ready === 1'b0 && last.fencei_ready === 1'b1) held++;
        else held = 0;
        if (held > held_most) held_most = held;
      end
      if (phase < 2) begin
        verify(last.req_ready === 1'b1, $sformatf(
               "phase %0d: request in cycle %0d, the third after the repair in cycle %0d, refused by an install",
               phase,
               asked,
               repaired
               ));
        tick();
        verify(is_array_hit(last), $sformatf("phase %0d: request in cycle %0d did not hit", phase,
                                             asked));
        verify(installs == fills - 1, $sformatf(
               "phase %0d: %0d installs before the request, expected %0d", phase, installs,
               fills - 1));
      end else begin
        verify(installs == fills, $sformatf(
               "phase 2: %0d of %0d fills installed while repairs came every fourth cycle",
               installs,
               fills
               ));
        verify(held_most <= 2, $sformatf(
               "phase 2: a completed fill waited %0d cycles in a row", held_most));
      end
      quiesce();
      for (int k = 0; k < fills; k++) expect_hit(rd[k].line, "line filled across the restart");
    end
  endtask

  task automatic run_directed();
    tlb_hit_pm = 1000;
    tlb_salt = rand64();
    va_xor = 36'(rand64());
    m_axi_arready = 1'b1;
    rst_n = 1'b0;
    repeat (3) tick();
    rst_n = 1'b1;
    repeat (2) tick();
    $display("icache test %s", test_name);

    case (test_name)
      "error_first_beat": test_error_first_beat();
      "install_after_inval": test_install_after_inval();
      "inval_without_install": test_inval_without_install();
      "fencei_install_cycle": test_fencei_install_cycle();
      "kill_f1_result": test_kill_f1_result();
      "valid_bits_f0": test_valid_bits_f0();
      "pf_hit": test_pf_hit();
      "pf_join": test_pf_join();
      "pf_inval_race": test_pf_inval_race();
      "pf_fencei_race": test_pf_fencei_race();
      "pf_error": test_pf_error();
      "pf_keep_demand": test_pf_keep_demand();
      "pf_drop": test_pf_drop();
      "pf_reset": test_pf_reset();
      "cancel_no_alloc": test_cancel_no_alloc();
      "restart_install": test_restart_install();
      default: verify(0, "unknown test");
    endcase

    quiesce();
    repeat (20) tick();
    done = 1;
    model.finish_checks();
    if (model.failures == 0) begin
      $display("icache test %s: %0d passed, 0 failed", test_name, model.checks);
      $finish;
    end else begin
      $display("TEST FAILED icache test %s: %0d passed, %0d failed", test_name, model.checks,
               model.failures);
      $fatal(1);
    end
  endtask

  // SEQUENCE
  initial begin
    if ($value$plusargs("test=%s", test_name)) directed = 1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", traffic_cycles)) traffic_cycles = 30000;
    rng_state = 64'h2545_f491_4f6c_dd1d ^ (longint'(seed) * 64'h9e37_79b9_7f4a_7c15);
    void'(rand64());
    salt  = rand64();
    model = new(salt);
    void'($value$plusargs("trace_from=%d", model.trace_from));
    void'($value$plusargs("trace_to=%d", model.trace_to));
    if (directed) run_directed();
    else run_random();
  end

  task automatic run_random();
    calm = below(2) == 0;
    pick_knobs();
    pick_lines(hot_lines, between(3, HotSetsMax), 5, HotTagsMax);
    pick_lines(calm_lines, 2, 5, 5);
    flush_at   = Never;
    reset_due  = 0;
    va_xor     = 36'(rand64());
    traffic_on = 1;
    $display(
        "icache seed %0d: %0d hot lines, %s first, sequential %0d, AR ready %0d, latency %0d-%0d, error %0d, store %0d, inval %0d per mille, fence.i %0d per 10000",
        seed, hot_lines.size(), calm ? "calm" : "busy", sequential_pm, ar_ready_pm, latency_min,
        latency_max, error_pm, store_pm, inval_pm, fencei_pm);

    while (model.cycle < longint'(traffic_cycles)) begin
      @(posedge clk);
      if (model.cycle % PhaseCycles == 0) begin
        calm = !calm;
        pick_knobs();
      end
    end
    traffic_on = 0;
    while (reset_left != 0) @(posedge clk);
    for (int i = 0; i < QuiesceLimit && !(slave_idle() && model_idle()); i++) @(posedge clk);
    repeat (20) @(posedge clk);
    done = 1;
    model.finish_checks();
    coverage_checks();
    $display(
        "icache seed %0d: %0d cycles, %0d resets, %0d stores, %0d allocations, %0d array hits, %0d forwarded hits, %0d errors, %0d kills",
        seed, model.cycle, resets, model.seen("stores"), model.seen("allocations"), model.seen(
        "hits_array"), model.seen("hits_forwarded"), model.seen("errors_answered"), model.seen(
        "kills"));
    foreach (model.count[name]) $display("  %-26s %0d", name, model.count[name]);
    $display("  %-26s %0d", "interleaved_beats", interleaved);
    if (model.failures == 0) begin
      $display("icache seed %0d: %0d passed, 0 failed", seed, model.checks);
      $finish;
    end else begin
      $display("TEST FAILED icache seed %0d: %0d passed, %0d failed", seed, model.checks,
               model.failures);
      $fatal(1);
    end
  endtask

  // WATCHDOG
  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 30000;
    repeat (limit + QuiesceLimit + 1000) @(posedge clk);
    $display("TEST FAILED icache seed %0d: watchdog expired at cycle %0d", seed, model.cycle);
    $fatal(1);
  end

  final
    if (!done)
      $display(
          "TEST FAILED icache seed %0d: simulation ended early at cycle %0d", seed, model.cycle
      );

endmodule
