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

  always #5 clk = ~clk;

  lfe_icache u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .be_flush      (be_flush),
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
      .kill_valid    (kill_valid),
      .kill_set      (kill_set),
      .kill_way      (kill_way),
      .priv          (priv),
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
      .miss_event    (miss_event)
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
  logic        [47:5] fetch_window;
  bit                 fetch_prev_accepted;
  logic        [47:5] fetch_prev_window;
  bit                 fetch_prev_live;
  longint             fetch_progress;
  bit                 fetch_pending;  // presented and not yet accepted
  longint             flush_at;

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

    if (done) begin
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
    end else begin
      bit first;
      first = after_reset;
      after_reset = 0;
      rst_n <= 1'b1;
      drive_stores(now, first);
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
  endtask

  task automatic drive_requests(bit first);
    if (first) begin
      fetch_active  = 1;
      fetch_stopped = 0;
      fetch_window  = any_window();
    end
    if (!traffic_on || !fetch_active || fetch_stopped) begin
      req_valid <= 1'b0;
      fetch_pending = 0;
    end else if (!fetch_pending && !first && chance(idle_pm)) begin
      req_valid <= 1'b0;
    end else begin
      req_valid <= 1'b1;
      req_pa <= fetch_window;
      fetch_pending = 1;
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
      o.beat_version = beat_version;
      model.step(o);
      update(o);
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

    // requester
    if (accepted) begin
      fetch_pending = 0;
      fetch_window  = next_window(o.req_pa);
    end
    if (o.be_flush) begin
      fetch_active = traffic_on;
      fetch_stopped = 0;
      fetch_pending = 0;
      fetch_window = any_window();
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
        fetch_window = fetch_prev_window;
      end
    end
    fetch_prev_accepted = accepted;
    fetch_prev_window = o.req_pa;
    fetch_prev_live = live;
    if (traffic_on && fetch_active && !fetch_stopped && now - fetch_progress > ProgressLimit) begin
      model.fail($sformatf(
                 "watchdog: no hit or error for the fetch of %s in %0d cycles",
                 model.window_name(
                     fetch_window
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
        "kill_replace_checked"
    };
    foreach (needed[i]) begin
      model.check(model.seen(needed[i]) > 0, {"scenario never reached: ", needed[i]});
    end
    model.check(interleaved > 0, "scenario never reached: interleaved R beats");
  endfunction

  // SEQUENCE
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", traffic_cycles)) traffic_cycles = 30000;
    rng_state = 64'h2545_f491_4f6c_dd1d ^ (longint'(seed) * 64'h9e37_79b9_7f4a_7c15);
    void'(rand64());
    salt  = rand64();
    model = new(salt);
    void'($value$plusargs("trace_from=%d", model.trace_from));
    void'($value$plusargs("trace_to=%d", model.trace_to));
    calm = below(2) == 0;
    pick_knobs();
    pick_lines(hot_lines, between(3, HotSetsMax), 5, HotTagsMax);
    pick_lines(calm_lines, 2, 5, 5);
    flush_at   = Never;
    reset_due  = 0;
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
  end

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
