`include "lfe_defs.vh"

package lfe_icache_model_pkg;

  localparam int Ways = 4;
  localparam int Sets = 256;
  localparam int FillBuffers = 4;
  localparam longint KillLatency = 4;  // invalidation accepted to kill broadcast
  localparam longint InstallLimit = 16;  // last beat to install cycle
  localparam int InstallWaitLimit = 9;  // cycles in a row a completed fill waits
  localparam longint ArLimit = 2000;  // allocation to AR handshake
  localparam longint HoldLimit = 4000;  // prefetch block held without a decision
  localparam longint Never = -1;

  typedef longint unsigned line_t;

  // SAMPLED PORTS
  // One posedge worth of DUT and testbench values, taken before the edge.
  typedef struct {
    logic         rst_n;
    logic         be_flush;
    logic         req_valid;
    logic         req_ready;
    logic [47:5]  req_pa;
    logic         resp_valid;
    logic         resp_hit;
    logic         resp_err;
    logic         resp_fwd;
    logic [255:0] resp_data;
    logic [7:0]   resp_set;
    logic [1:0]   resp_way;
    logic         resp_cancel;
    logic         kill_valid;
    logic [7:0]   kill_set;
    logic [1:0]   kill_way;
    logic [1:0]   priv;
    logic         fencei_valid;
    logic         fencei_ready;
    logic         inval_valid;
    logic         inval_ready;
    logic [47:0]  inval_addr;
    logic         arvalid;
    logic         arready;
    logic [1:0]   arid;
    logic [47:0]  araddr;
    logic [7:0]   arlen;
    logic [2:0]   arsize;
    logic [1:0]   arburst;
    logic [3:0]   arcache;
    logic [2:0]   arprot;
    logic         rvalid;
    logic         rready;
    logic [1:0]   rid;
    logic [255:0] rdata;
    logic [1:0]   rresp;
    logic         rlast;
    logic         miss_event;
    logic         access_event;
    logic         rep_valid;
    logic         trace_hold;
    logic         pf_valid;
    logic         pf_ready;
    logic [5:0]   pf_idx;
    logic         pf_trace;
    logic [63:0]  pf_start;
    logic         pf_tlb_valid;
    logic [63:0]  pf_tlb_va;
    logic         pf_tlb_hit;
    logic [47:0]  pf_tlb_pa;
    logic         fetch_take;
    logic [5:0]   fetch_idx;
    logic         pf_issue_event;
    logic         pf_useful_event;
    int           beat_version;  // version the slave put on rdata
  } obs_t;

  typedef enum int {
    FillWaitAr,
    FillInFlight,
    FillWaitInstall,
    FillInstalled,
    FillError,
    FillRetired
  } fill_state_e;

  typedef enum int {
    ExpectInvalKill,
    ExpectMissOnLine,
    ExpectReplaceKill,
    ExpectDuplicateKill
  } expect_kind_e;

  class fill_c;
    line_t       line;
    int          half;
    longint      alloc;
    int          id;

    // beats by half of the line
    bit          got             [2];
    int          version         [2];
    longint      got_cycle       [2];
    bit          bad             [2];

    longint      done_cycle;
    bit          err;
    longint      stale_at;
    fill_state_e state;
    longint      install_cycle;
    bit          install_sure;
    bit          maybe_freed;
    bit          reuse_candidate;

    // The AR of this buffer could belong to another buffer of the same line, so the newest
    // allocation of the group stands for all of them.
    bit          ambiguous;
    longint      alloc_max;

    // A prefetch fill is seen first at its AR, so its allocation is known only to lie
    // between the cycle after its block was taken and the cycle before the AR.
    bit          prefetch;
    bit          used;  // a lookup has taken a forwarded half
    bit          use_unknown;  // a forwarded hit may have come from this fill or another

    function new(line_t line, int half, longint alloc);
      this.line = line;
      this.half = half;
      this.alloc = alloc;
      id = -1;
      got = '{0, 0};
      version = '{0, 0};
      got_cycle = '{Never, Never};
      bad = '{0, 0};
      done_cycle = Never;
      err = 0;
      stale_at = Never;
      state = FillWaitAr;
      install_cycle = Never;
      install_sure = 0;
      maybe_freed = 0;
      reuse_candidate = 0;
      ambiguous = 0;
      alloc_max = alloc;
      prefetch = 0;
      used = 0;
      use_unknown = 0;
    endfunction

    function longint alloc_hi();
      return ambiguous ? alloc_max : alloc;
    endfunction

    function bit fresh();
      return stale_at == Never && !ambiguous;
    endfunction

    function bit maybe_fresh();
      return stale_at == Never || ambiguous;
    endfunction

    function bit holds_line(bit surely);
      return (surely ? fresh() : maybe_fresh()) &&
          (state == FillWaitAr || state == FillInFlight || state == FillWaitInstall);
    endfunction

    // Upper bound: a stale fill that has completed may free its buffer at once, in its install
    // slot, or a cycle later.
    function bit busy(longint now);
      return state == FillWaitAr || state == FillInFlight || state == FillError ||
          state == FillWaitInstall ||
          (state == FillRetired && (stale_at != Never || prefetch) && done_cycle >= now - 2);
    endfunction
  endclass

  // A window block taken on the prefetch port with a translation. It may allocate a buffer from
  // the cycle after it was taken up to the last cycle in which it was held.
  class cand_c;
    line_t  line;
    int     half;
    int     idx;
    longint take;
    longint last;  // last cycle it may allocate in, Never while held
    bit     matched;
  endclass

  class expect_c;
    expect_kind_e kind;
    int           set;
    int           way;  // -1 any way of the set
    longint       deadline;
    string        what;
  endclass

  function automatic longint unsigned mix64(longint unsigned x);
    x = x + 64'h9e37_79b9_7f4a_7c15;
    x = (x ^ (x >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    x = (x ^ (x >> 27)) * 64'h94d0_49bb_1331_11eb;
    return x ^ (x >> 31);
  endfunction

  // Memory contents of one half of a line at one version.
  function automatic logic [255:0] half_data(line_t line, int half, int version,
                                             longint unsigned salt);
    logic [255:0] data;
    for (int word = 0; word < 4; word++) begin
      data[64*word+:64] = mix64(
          salt ^ mix64(
              line * 64'd8 + longint'(half) * 4 + longint'(word)) ^ (longint'(version) << 40)
      );
    end
    return data;
  endfunction

  class icache_model;
    longint unsigned salt;
    longint cycle;
    int max_reports;
    longint trace_from;
    longint trace_to;

    // memory versions and publication
    int mem_version[line_t];
    longint store_cycles[line_t][$];
    longint inval_cycles[line_t][$];
    longint global_cycles[$];
    longint delivered[line_t][$];  // {version, half} seen on R
    longint good_alloc[line_t][$];  // installed fills, allocation cycle
    longint good_done[line_t][$];  // and last beat

    // fill buffers as seen at the ports
    fill_c fills[$];

    // prefetch blocks and prefetched lines not yet hit (1), hit or demand-filled (0), unknown (2)
    cand_c cands[$];
    int pf_mark[line_t];

    // the block in the prefetcher's take register, looked up in the ITLB until it moves on
    bit take_valid;
    bit take_trace;
    bit take_passed;
    int take_idx;
    logic [63:0] take_start;

    // lines known to sit in a way
    line_t way_line[Sets][Ways];
    bit way_known[Sets][Ways];
    longint way_since[Sets][Ways];
    longint kill_cycle[Sets][Ways];
    longint set_kill_cycle[Sets];
    bit killed_known;  // state of the way killed in this cycle
    line_t killed_line;
    int killed_way;

    expect_c expects[$];
    longint install_history[$];
    longint inval_history[$];  // {cycle, line}
    longint priv_history[$];  // {cycle, priv}

    // previous cycle
    bit prev_accepted;
    logic [47:5] prev_pa;
    bit prev_flush;
    bit prev_inval_accepted;
    int restart_age;  // cycles since the last flush or repair, 0 once a request is accepted
    bit install_due;  // a completed fill waited, so an install comes unless a hold applies
    int install_wait;  // cycles in a row in which a completed fill waited
    bit prev_ar_wait;
    logic [47:0] prev_araddr;
    longint ar_since;  // first cycle of the request now on AR
    logic [1:0] prev_arid;
    logic [14:0] prev_ar_fields;
    bit prev_rst_n;

    // results
    int checks;
    int failures;
    int count[string];

    function new(longint unsigned salt);
      this.salt = salt;
      cycle = 0;
      max_reports = 40;
      trace_from = 0;
      trace_to = -1;
      checks = 0;
      failures = 0;
      prev_rst_n = 0;
      clear_state();
    endfunction

    // REPORTING
    function void fail(string what);
      failures++;
      if (failures <= max_reports) $display("ERROR cycle %0d: %s", cycle, what);
    endfunction

    function void pass();
      checks++;
    endfunction

    function void check(bit ok, string what);
      if (ok) pass();
      else fail(what);
    endfunction

    function void bump(string name);
      if (count.exists(name)) count[name]++;
      else count[name] = 1;
    endfunction

    function int seen(string name);
      return count.exists(name) ? count[name] : 0;
    endfunction

    // MEMORY
    function int version_now(line_t line);
      return mem_version.exists(line) ? mem_version[line] : 0;
    endfunction

    function void store(line_t line, longint at);
      mem_version[line] = version_now(line) + 1;
      store_cycles[line].push_back(at);
      bump("stores");
    endfunction

    function int version_at(line_t line, longint at);
      int version = 0;
      if (at < 0 || !store_cycles.exists(line)) return 0;
      foreach (store_cycles[line][i]) if (store_cycles[line][i] <= at) version++;
      return version;
    endfunction

    // Latest invalidation, fence.i or reset of the line before the given cycle.
    function longint last_publish_before(line_t line, longint limit);
      longint latest = Never;
      if (inval_cycles.exists(line)) begin
        foreach (inval_cycles[line][i]) begin
          if (inval_cycles[line][i] < limit && inval_cycles[line][i] > latest)
            latest = inval_cycles[line][i];
        end
      end
      foreach (global_cycles[i]) begin
        if (global_cycles[i] < limit && global_cycles[i] > latest) latest = global_cycles[i];
      end
      return latest;
    endfunction

    function bit published_between(line_t line, longint first, longint last);
      if (inval_cycles.exists(line)) begin
        foreach (inval_cycles[line][i]) begin
          if (inval_cycles[line][i] >= first && inval_cycles[line][i] <= last) return 1;
        end
      end
      foreach (global_cycles[i]) begin
        if (global_cycles[i] >= first && global_cycles[i] <= last) return 1;
      end
      return 0;
    endfunction

    function bit was_delivered(line_t line, int half, int version);
      if (!delivered.exists(line)) return 0;
      foreach (delivered[line][i]) begin
        if (delivered[line][i] == longint'(version) * 2 + longint'(half)) return 1;
      end
      return 0;
    endfunction

    // PRIVILEGE HISTORY
    function void note_priv(logic [1:0] priv);
      if (priv_history.size() == 0 || priv_history[$] != longint'(priv)) begin
        priv_history.push_back(cycle);
        priv_history.push_back(longint'(priv));
      end
      while (priv_history.size() > 64) begin
        void'(priv_history.pop_front());
        void'(priv_history.pop_front());
      end
    endfunction

    // Whether ARPROT[0] matches the privilege at some cycle between allocation and AR.
    function bit priv_matches(bit privileged, longint first, longint last);
      for (int i = 0; i < priv_history.size(); i += 2) begin
        longint from = priv_history[i];
        longint last_held = (i + 2 < priv_history.size()) ? priv_history[i+2] - 1 : last;
        if (last_held >= first && from <= last && ((priv_history[i+1] != 0) == privileged))
          return 1;
      end
      return 0;
    endfunction

    // STATE
    function void clear_state();
      fills.delete();
      cands.delete();
      take_valid = 0;
      pf_mark.delete();
      expects.delete();
      install_history.delete();
      inval_history.delete();
      for (int s = 0; s < Sets; s++) begin
        set_kill_cycle[s] = Never;
        for (int w = 0; w < Ways; w++) begin
          way_known[s][w]  = 0;
          way_line[s][w]   = 0;
          way_since[s][w]  = Never;
          kill_cycle[s][w] = Never;
        end
      end
      prev_accepted = 0;
      prev_flush = 0;
      prev_inval_accepted = 0;
      restart_age = 0;
      install_due = 0;
      install_wait = 0;
      prev_ar_wait = 0;
    endfunction

    function int busy_buffers();
      int n = 0;
      foreach (fills[i]) if (fills[i].busy(cycle)) n++;
      return n;
    endfunction

    function int flying_buffers();
      int n = 0;
      foreach (fills[i]) if (fills[i].state == FillWaitAr || fills[i].state == FillInFlight) n++;
      return n;
    endfunction

    // a failed buffer that no allocation can have taken yet
    function bit any_error_buffer();
      foreach (fills[i]) begin
        if (fills[i].state == FillError && !fills[i].ambiguous && !fills[i].reuse_candidate &&
            !fills[i].maybe_freed)
          return 1;
      end
      return 0;
    endfunction

    function void add_expect(expect_kind_e kind, int set, int way, longint deadline, string what);
      expect_c e = new();
      e.kind = kind;
      e.set = set;
      e.way = way;
      e.deadline = deadline;
      e.what = what;
      expects.push_back(e);
    endfunction

    function string window_name(logic [47:5] pa);
      return $sformatf("window 0x%012h (line 0x%011h set %0d half %0d)", {pa, 5'b0}, pa[47:6],
                       pa[13:6], pa[5]);
    endfunction

    // STEP
    function void trace(obs_t o);
      string line = $sformatf(
          "TRACE %0d rst %b fl %b priv %0d", cycle, o.rst_n, o.be_flush, o.priv
      );
      if (o.req_valid)
        line = {line, $sformatf(" req %h%s", {o.req_pa, 5'b0}, o.req_ready ? "" : "(wait)")};
      if (o.resp_valid)
        line = {
          line,
          $sformatf(
              " resp hit %b err %b fwd %b set %0d way %0d",
              o.resp_hit,
              o.resp_err,
              o.resp_fwd,
              o.resp_set,
              o.resp_way
          )
        };
      if (o.kill_valid) line = {line, $sformatf(" KILL %0d/%0d", o.kill_set, o.kill_way)};
      if (o.miss_event) line = {line, " MISS_EVENT"};
      if (o.rep_valid) line = {line, " REPAIR"};
      if (o.fetch_take) line = {line, $sformatf(" take %0d", o.fetch_idx)};
      if (o.pf_valid)
        line = {
          line,
          $sformatf(
              " pf %0d%s%s -> %h%s",
              o.pf_idx,
              o.pf_trace ? " trace" : "",
              o.pf_ready ? "" : "(wait)",
              o.pf_tlb_pa[47:6],
              o.pf_tlb_hit ? "" : " no-tlb"
          )
        };
      if (o.pf_issue_event) line = {line, " PF_ISSUE"};
      if (o.pf_useful_event) line = {line, " PF_USEFUL"};
      line = {line, $sformatf(" [busy %0d]", busy_buffers())};
      if (o.fencei_valid) line = {line, o.fencei_ready ? " FENCEI" : " fencei(wait)"};
      if (!o.fencei_ready) line = {line, " INSTALL"};
      if (o.inval_valid)
        line = {
          line,
          $sformatf(
              " inval %h set %0d%s",
              o.inval_addr[47:6],
              o.inval_addr[13:6],
              o.inval_ready ? "" : "(wait)"
          )
        };
      if (o.arvalid)
        line = {
          line,
          $sformatf(
              " AR id %0d prot %b line %h h%0d%s",
              o.arid,
              o.arprot,
              o.araddr[47:6],
              o.araddr[5],
              o.arready ? "" : "(wait)"
          )
        };
      if (o.rvalid)
        line = {
          line,
          $sformatf(" R id %0d last %b resp %0d v%0d", o.rid, o.rlast, o.rresp, o.beat_version)
        };
      $display("%s", line);
      foreach (fills[i]) begin
        if (fills[i].state != FillRetired && fills[i].state != FillInstalled)
          $display(
              "      fill line %h set %0d alloc %0d id %0d state %s stale %0d done %0d%s%s",
              fills[i].line,
              fills[i].line[7:0],
              fills[i].alloc,
              fills[i].id,
              fills[i].state.name(),
              fills[i].stale_at,
              fills[i].done_cycle,
              fills[i].prefetch ? " prefetch" : "",
              fills[i].used ? " used" : ""
          );
      end
    endfunction

    function void step(obs_t o);
      cycle++;
      if (cycle >= trace_from && cycle <= trace_to) trace(o);
      if (o.rst_n !== 1'b1) begin
        check_reset_outputs(o);
        if (flying_buffers() > 0 && prev_rst_n) bump("reset_with_fills");
        if (prev_rst_n) foreach (fills[i]) begin
          if (fills[i].prefetch && fills[i].state == FillInFlight) begin
            bump("pf_reset_in_flight");
            break;
          end
        end
        clear_state();
        global_cycles.push_back(cycle);
        prev_rst_n = 0;
        return;
      end
      if (!prev_rst_n) begin
        if (o.req_valid && o.req_ready) bump("first_cycle_request");
        if (o.fencei_valid && o.fencei_ready) bump("first_cycle_fencei");
        if (o.inval_valid && o.inval_ready) bump("first_cycle_inval");
      end
      note_priv(o.priv);
      check_ready_rules(o);
      on_prefetch_port(o);
      on_kill(o);
      on_response(o);
      on_miss_event(o);
      on_ar(o);
      on_r(o);
      on_install(o);
      on_fencei(o);
      on_inval(o);
      on_flush(o);
      prev_accepted = o.req_valid && o.req_ready;
      prev_pa = o.req_pa;
      prev_flush = o.be_flush;
      prev_inval_accepted = o.inval_valid && o.inval_ready;
      restart_age = next_restart_age(o);
      if (o.arvalid && !prev_ar_wait) ar_since = cycle;
      prev_ar_wait = o.arvalid && !o.arready;
      prev_araddr = o.araddr;
      prev_arid = o.arid;
      prev_ar_fields = {o.arlen, o.arsize, o.arburst, o.arcache[1:0]};
      prev_rst_n = 1;
      check_deadlines();
      prune();
    endfunction

    function void check_reset_outputs(obs_t o);
      check(o.req_ready === 1'b0, "req_ready high in reset");
      check(o.resp_valid === 1'b0, "resp_valid high in reset");
      check(o.kill_valid === 1'b0, "kill_valid high in reset");
      check(o.fencei_ready === 1'b0, "s_fencei_ready high in reset");
      check(o.inval_ready === 1'b0, "s_inval_ready high in reset");
      check(o.arvalid === 1'b0, "m_axi_arvalid high in reset");
      check(o.rready === 1'b0, "m_axi_rready high in reset");
      check(o.miss_event === 1'b0, "miss_event high in reset");
      check(o.access_event === 1'b0, "access_event high in reset");
      check(o.pf_ready === 1'b0, "pf_ready high in reset");
      check(o.pf_issue_event === 1'b0, "pf_issue_event high in reset");
      check(o.pf_useful_event === 1'b0, "pf_useful_event high in reset");
    endfunction

    // READY RULES
    // Installs wait in the third and fourth cycles after a flush or repair until a request is
    // accepted, so that the first request of the restart is not refused. They also wait while
    // trace_hold is high, and both holds give way in a repair cycle.
    function int next_restart_age(obs_t o);
      int age = restart_age + 1;
      if ((o.req_valid === 1'b1 && o.req_ready === 1'b1) || restart_age == 0 || restart_age == 4)
        age = 0;
      if (o.be_flush === 1'b1 || o.rep_valid === 1'b1) age = 1;
      return age;
    endfunction

    function void check_ready_rules(obs_t o);
      bit waiting = 0;
      bit repair = o.rep_valid === 1'b1;
      bit restart_hold = restart_age >= 3 && !repair;
      bit trace_hold = o.trace_hold === 1'b1 && !repair;
      bit installing = o.fencei_ready === 1'b0;
      check(o.rready === 1'b1, "m_axi_rready low outside reset");
      check(o.req_ready === o.fencei_ready, $sformatf(
            "req_ready (%b) and s_fencei_ready (%b) differ; both are low exactly in install cycles",
            o.req_ready,
            o.fencei_ready
            ));
      if (installing) begin
        check(o.inval_ready === 1'b0, "s_inval_ready high in an install cycle");
        check(!trace_hold, "install while trace_hold is high outside a repair cycle");
        check(!restart_hold, $sformatf(
              "install %0d cycles after a flush or repair, with no request accepted since",
              restart_age
              ));
        if (o.trace_hold === 1'b1 && repair) bump("install_in_repair_under_trace_hold");
        if (restart_age >= 3 && repair) bump("install_in_repair_under_restart_hold");
      end

      // the install that the previous cycle's wait made due
      if (install_due && !restart_hold && !trace_hold)
        check(installing, $sformatf(
              "a completed fill waited in the previous cycle and no hold applies (repair %0b, trace_hold %0b, cycles since a flush or repair %0d), but no install followed",
              repair,
              o.trace_hold,
              restart_age
              ));
      install_due = 0;

      if (o.inval_ready === 1'b0 && !installing) begin
        foreach (fills[i]) begin
          if (fills[i].state == FillWaitInstall) waiting = 1;
          if (fills[i].state == FillInFlight && fills[i].id == int'(o.rid) && o.rvalid === 1'b1 &&
              o.rlast === 1'b1)
            waiting = 1;
        end
        check((prev_inval_accepted || restart_hold || trace_hold) && waiting, $sformatf(
              "s_inval_ready low outside an install cycle (previous cycle accepted an invalidation: %0b, cycles since a flush or repair: %0d, trace_hold: %0b, repair: %0b, completed fill waiting: %0b)",
              prev_inval_accepted,
              restart_age,
              o.trace_hold,
              repair,
              waiting
              ));
        install_due = !(o.fencei_valid && o.fencei_ready);
        if (trace_hold && !prev_inval_accepted && !restart_hold) bump("trace_hold_waits");
        install_wait++;
        check(install_wait <= InstallWaitLimit, $sformatf(
              "a completed fill waited %0d cycles in a row, more than %0d",
              install_wait,
              InstallWaitLimit
              ));
        if (install_wait == InstallWaitLimit) bump("install_wait_longest");
      end else begin
        install_wait = 0;
      end
      if (prev_ar_wait && prev_rst_n) begin
        check(o.arvalid === 1'b1, "m_axi_arvalid dropped before m_axi_arready");
        check(
            o.araddr == prev_araddr && o.arid == prev_arid &&
                  {o.arlen, o.arsize, o.arburst, o.arcache[1:0]} == prev_ar_fields,
            "AR fields changed while m_axi_arvalid waited for m_axi_arready");
      end
    endfunction

    // PREFETCH PORT
    // A taken block waits in the take register, which is looked up in the ITLB in every cycle
    // from the next one on and moves on in the next cycle with pf_ready high. A block that
    // moves on with a translation becomes the held line, and it is held until the cycle in
    // which pf_ready is high again. Both are dropped at a flush, a repair or a fetch take of
    // their entry. ARVALID low in a cycle proves that every allocation of an earlier cycle has
    // issued its read, so older blocks without a prefetch AR are known to have allocated
    // nothing.
    function void on_prefetch_port(obs_t o);
      bit flush = o.be_flush === 1'b1 || o.rep_valid === 1'b1;
      bit held = 0;

      check(o.access_event === (o.req_valid === 1'b1 && o.req_ready === 1'b1),
            "access_event differs from the accepted request");
      check(o.pf_tlb_valid === (take_valid && !take_trace), $sformatf(
            "ITLB prefetch lookup valid %b with %s in the take register",
            o.pf_tlb_valid,
            !take_valid ? "no block" : take_trace ? "a trace block" : "a window block"
            ));
      if (o.pf_tlb_valid === 1'b1)
        check(o.pf_tlb_va == {take_start[63:5], 5'd0}, $sformatf(
              "ITLB prefetch lookup of 0x%016h for a block starting at 0x%016h",
              o.pf_tlb_va,
              take_start
              ));
      if (flush) check(o.pf_ready !== 1'b1, "pf_ready high in a flush or repair cycle");

      foreach (cands[i]) begin
        cand_c c = cands[i];
        if (c.last != Never) continue;
        if (flush || (o.fetch_take === 1'b1 && int'(o.fetch_idx) == c.idx)) begin
          c.last = cycle - 1;
        end else if (o.pf_ready === 1'b1) begin
          c.last = cycle;
        end else begin
          held = 1;
          if (c.take + HoldLimit < cycle) begin
            fail($sformatf(
                 "prefetch block of line 0x%011h taken in cycle %0d still held after %0d cycles",
                 c.line,
                 c.take,
                 HoldLimit
                 ));
            c.last = cycle;
          end
        end
      end
      if (o.pf_ready !== 1'b1 && !flush)
        check(held, "pf_ready low outside a flush with no prefetch block held");
      if (held) bump("pf_held_cycles");

      if (take_valid && o.fetch_take === 1'b1 && int'(o.fetch_idx) == take_idx) take_passed = 1;
      if (flush) begin
        take_valid = 0;
      end else if (o.pf_ready === 1'b1) begin
        if (take_valid) begin
          if (take_trace) bump("pf_trace_skipped");
          else if (o.pf_tlb_hit !== 1'b1) bump("pf_tlb_skipped");
          else if (take_passed) bump("pf_passed_at_take");
          else begin
            cand_c c = new();
            c.line = line_t'(o.pf_tlb_pa[47:6]);
            c.half = int'(o.pf_tlb_pa[5]);
            c.idx = take_idx;
            c.take = cycle;
            c.last = Never;
            c.matched = 0;
            cands.push_back(c);
          end
        end
        take_valid = o.pf_valid === 1'b1;
        if (take_valid) begin
          bump("pf_takes");
          take_trace = o.pf_trace === 1'b1;
          take_passed = o.fetch_take === 1'b1 && o.fetch_idx == o.pf_idx;
          take_idx = int'(o.pf_idx);
          take_start = o.pf_start;
        end
      end

      if (o.arvalid !== 1'b1) begin
        for (int i = 0; i < cands.size(); i++) begin
          if (cands[i].last != Never && cands[i].last < cycle) begin
            if (!cands[i].matched) bump("pf_dropped");
            cands.delete(i);
            i--;
          end
        end
      end
    endfunction

    // KILL
    function void on_kill(obs_t o);
      int s;
      int w;
      bit plausible = 0;
      bit matched = 0;
      bit installing = o.fencei_ready === 1'b0;
      bit named = 0;
      if (o.kill_valid !== 1'b1) return;
      s = int'(o.kill_set);
      w = int'(o.kill_way);
      bump("kills");
      foreach (install_history[i]) if (install_history[i] >= cycle - 3) installing = 1;
      for (int i = 0; i + 1 < inval_history.size(); i += 2) begin
        if (inval_history[i] >= cycle - KillLatency && inval_history[i+1][7:0] == 8'(s)) begin
          plausible = 1;
          if (way_known[s][w] && line_t'(inval_history[i+1]) == way_line[s][w]) named = 1;
        end
      end
      if (installing) plausible = 1;
      // an invalidation of another line, or of a line not cached, must leave this one alone
      if (!installing && way_known[s][w] && !named)
        fail($sformatf(
             "kill of set %0d way %0d, which holds line 0x%011h, with no install and no invalidation of that line",
             s,
             w,
             way_line[s][w]
             ));
      check(plausible, $sformatf(
            "kill of set %0d way %0d with no install or invalidation of that set in the last %0d cycles",
            s,
            w,
            KillLatency
            ));
      for (int i = 0; i < expects.size(); i++) begin
        expect_c e = expects[i];
        if (e.set == s && (e.way == w || e.way == -1)) begin
          if (e.kind == ExpectInvalKill) begin
            if (matched) continue;
            matched = 1;
            bump("kill_inval");
          end else if (e.kind == ExpectReplaceKill) begin
            bump("kill_replace_checked");
          end
          expects.delete(i);
          i--;
          pass();
        end
      end
      if (!matched) bump("kill_install");
      killed_known = way_known[s][w];
      killed_line = way_line[s][w];
      killed_way = w;
      way_known[s][w] = 0;
      kill_cycle[s][w] = cycle;
      set_kill_cycle[s] = cycle;
    endfunction

    // RESPONSE
    function void on_response(obs_t o);
      bit relaxed = prev_flush || o.be_flush === 1'b1;
      check_useful(o);
      if (o.resp_valid === 1'b1 && !prev_accepted) begin
        fail("resp_valid without a request accepted in the previous cycle");
        return;
      end
      if (prev_accepted && o.resp_valid !== 1'b1) begin
        if (!relaxed) fail({"no response for the lookup of ", window_name(prev_pa)});
        else bump("responses_dropped_by_flush");
        return;
      end
      if (!prev_accepted) return;
      pass();
      check_response(o, relaxed);
    endfunction

    // USEFUL PREFETCH
    // The first hit on a line brought by a prefetch, forwarded or from the arrays, raises
    // pf_useful_event, and no other lookup does.
    function void check_useful(obs_t o);
      line_t line = line_t'(prev_pa[47:6]);
      int    half = int'(prev_pa[5]);
      bit    useful = o.pf_useful_event === 1'b1;
      if (!(prev_accepted && o.resp_valid === 1'b1 && o.resp_hit === 1'b1)) begin
        check(!useful, "pf_useful_event without a hit");
        return;
      end
      if (o.resp_fwd === 1'b1) begin
        int sources = 0;
        int unused = 0;
        bit unknown = 0;
        foreach (fills[i]) begin
          fill_c f = fills[i];
          bit bad_before = (f.bad[0] && f.got_cycle[0] < cycle) ||
              (f.bad[1] && f.got_cycle[1] < cycle);
          if (f.line != line || !f.got[half] || f.got_cycle[half] >= cycle || bad_before ||
              !(f.state == FillInFlight || f.state == FillWaitInstall) ||
              (f.stale_at != Never && f.stale_at < cycle && !f.ambiguous))
            continue;
          sources++;
          if (f.prefetch && !f.used) unused++;
          if (f.ambiguous || f.use_unknown) unknown = 1;
        end
        if (sources > 1) unknown = 1;
        if (useful) begin
          bump("pf_useful_forwarded");
          check(unused > 0, $sformatf(
                "%s: pf_useful_event on a forwarded hit from no unused prefetch fill",
                window_name(
                    prev_pa
                )));
        end else if (!unknown && unused > 0) begin
          fail($sformatf(
               "%s: first forwarded hit from a prefetch fill without pf_useful_event",
               window_name(
                   prev_pa
               )));
        end
        foreach (fills[i]) begin
          fill_c f = fills[i];
          if (f.line == line && f.got[half] && f.got_cycle[half] < cycle &&
              (f.state == FillInFlight || f.state == FillWaitInstall)) begin
            f.used = 1;
            if (unknown) f.use_unknown = 1;
          end
        end
      end else begin
        int mark = pf_mark.exists(line) ? pf_mark[line] : 0;
        if (useful) bump("pf_useful_array");
        if (mark == 1)
          check(useful, $sformatf(
                "%s: first hit on a prefetched line without pf_useful_event", window_name(prev_pa)
                ));
        else if (mark == 0)
          check(!useful, $sformatf(
                "%s: pf_useful_event on a line not brought by an unused prefetch",
                window_name(
                    prev_pa
                )));
        pf_mark[line] = 0;
      end
    endfunction

    function void check_response(obs_t o, bit relaxed);
      line_t  line = line_t'(prev_pa[47:6]);
      int     half = int'(prev_pa[5]);
      int     set = int'(prev_pa[13:6]);
      longint accepted = cycle - 1;
      longint published = last_publish_before(line, accepted);
      int     oldest = version_at(line, published);
      int     newest = version_now(line);
      string  name = window_name(prev_pa);

      check(!(o.resp_hit && o.resp_err), {"resp_hit and resp_err together for ", name});
      check(!(o.resp_fwd && !o.resp_hit), {"resp_fwd without resp_hit for ", name});

      if (o.resp_hit === 1'b1) begin
        int found = -1;
        int stale = -1;
        for (int v = newest; v >= 0; v--) begin
          if (half_data(line, half, v, salt) == o.resp_data) begin
            if (v >= oldest) found = v;
            else if (stale < 0) stale = v;
            if (found >= 0) break;
          end
        end
        if (found < 0) begin
          if (stale >= 0)
            fail($sformatf(
                 "%s: lookup accepted in cycle %0d returned version %0d, but version %0d was published by the invalidation/fence.i/reset in cycle %0d",
                 name,
                 accepted,
                 stale,
                 oldest,
                 published
                 ));
          else
            fail($sformatf(
                 "%s: returned data matches no version of the line (newest %0d): %h",
                 name,
                 newest,
                 o.resp_data
                 ));
        end else begin
          pass();
          check(was_delivered(line, half, found), $sformatf(
                "%s: returned version %0d, which was never delivered on AXI", name, found));
        end
        if (o.resp_fwd === 1'b1) check_forward(o, line, half, accepted, published, found, name);
        else check_array_hit(o, line, set, accepted, published, name);
      end else if (o.resp_err === 1'b1) begin
        check_error(line, accepted, name);
      end else begin
        bump("misses");
        if (!relaxed) check_miss(line, half, set, accepted, name);
      end
    endfunction

    function void check_forward(obs_t o, line_t line, int half, longint accepted, longint published,
                                int version, string name);
      bit ok = 0;
      bump("hits_forwarded");
      foreach (fills[i]) begin
        fill_c f = fills[i];
        if (f.line != line || f.alloc_hi() <= published || !f.got[half] ||
            f.got_cycle[half] > cycle)
          continue;
        if (f.stale_at != Never && f.stale_at < accepted && !f.ambiguous) continue;
        if (f.err && f.done_cycle != Never && f.done_cycle < accepted) continue;
        if (version >= 0 && f.version[half] != version) continue;
        ok = 1;
      end
      check(ok, $sformatf(
            "%s: forwarded hit (lookup in cycle %0d) with no live, non-stale fill holding that half since the last invalidation in cycle %0d",
            name,
            accepted,
            published
            ));
    endfunction

    function void check_array_hit(obs_t o, line_t line, int set, longint accepted,
                                  longint published, string name);
      bit ok = 0;
      int w = int'(o.resp_way);
      bump("hits_array");
      check(int'(o.resp_set) == set, $sformatf(
            "%s: resp_set %0d, expected %0d", name, o.resp_set, set));
      if (good_alloc.exists(line))
        foreach (good_alloc[line][i]) begin
          if (good_alloc[line][i] > published && good_done[line][i] < accepted) ok = 1;
        end
      foreach (fills[i]) begin
        if (fills[i].line == line && fills[i].ambiguous && !fills[i].err &&
            fills[i].done_cycle != Never && fills[i].done_cycle < accepted &&
            fills[i].alloc_hi() > published)
          ok = 1;
      end
      check(ok, $sformatf(
            "%s: hit from the arrays (lookup in cycle %0d) with no successful, non-stale fill of the line completed since the last invalidation in cycle %0d",
            name,
            accepted,
            published
            ));

      // a valid line in this way must have been killed before it was replaced
      if (way_known[set][w] && way_line[set][w] != line && way_since[set][w] < accepted)
        add_expect(ExpectReplaceKill, set, w, cycle + 3, $sformatf(
                   "line 0x%011h replaced line 0x%011h in set %0d way %0d without a kill",
                   line,
                   way_line[set][w],
                   set,
                   w
                   ));
      for (int other = 0; other < Ways; other++) begin
        if (other != w && way_known[set][other] && way_line[set][other] == line &&
            way_since[set][other] < accepted)
          add_expect(ExpectDuplicateKill, set, other, cycle + 3, $sformatf(
                     "line 0x%011h hit in way %0d while still valid in way %0d of set %0d",
                     line,
                     w,
                     other,
                     set
                     ));
      end
      if (kill_cycle[set][w] < accepted && !published_between(line, accepted, cycle)) begin
        way_known[set][w] = 1;
        way_line[set][w]  = line;
        way_since[set][w] = accepted;
      end
    endfunction

    function void check_error(line_t line, longint accepted, string name);
      int pick = -1;
      bump("errors_answered");
      foreach (fills[i]) begin
        fill_c f = fills[i];
        if (pick < 0 && f.line == line && f.state == FillError && f.done_cycle <= cycle &&
            (f.stale_at == Never || f.stale_at >= accepted || f.ambiguous))
          pick = i;
      end
      if (pick < 0) begin
        fail($sformatf("%s: resp_err with no failed fill of the line waiting for an answer", name));
      end else begin
        pass();
        fills[pick].state = FillRetired;
      end
    endfunction

    function void check_miss(line_t line, int half, int set, longint accepted, string name);
      longint published = last_publish_before(line, cycle + 1);
      // the answer to a failed fill
      foreach (fills[i]) begin
        fill_c f = fills[i];
        if (f.line == line && f.state == FillError && !f.maybe_freed && !f.reuse_candidate &&
            f.done_cycle < accepted && f.fresh() && f.alloc > published)
          fail($sformatf(
               "%s: lookup in cycle %0d missed, but the fill of the line ended in error in cycle %0d and must answer it with resp_err",
               name,
               accepted,
               f.done_cycle
               ));
      end
      // the needed half has arrived or the line is installed
      foreach (fills[i]) begin
        fill_c f = fills[i];
        if (f.line != line || f.alloc <= published || !f.fresh() || f.err ||
            f.bad[0] || f.bad[1] || f.state == FillRetired)
          continue;
        // a later kill of the set may have evicted it
        if (set_kill_cycle[set] != Never && set_kill_cycle[set] >= f.got_cycle[half] - 1) continue;
        if (f.got[half] && f.got_cycle[half] < accepted) begin
          add_expect(ExpectMissOnLine, set, -1, cycle + 3, $sformatf(
                     "%s: lookup in cycle %0d missed although half %0d arrived in cycle %0d (fill allocated in cycle %0d) and no kill of the set followed",
                     name,
                     accepted,
                     half,
                     f.got_cycle[half],
                     f.alloc
                     ));
          break;
        end
      end
      for (int w = 0; w < Ways; w++) begin
        if (way_known[set][w] && way_line[set][w] == line && way_since[set][w] < accepted &&
            !published_between(
                line, way_since[set][w], cycle
            ))
          add_expect(ExpectMissOnLine, set, w, cycle + 3, $sformatf(
                     "%s: lookup in cycle %0d missed although the line hit in way %0d (lookup in cycle %0d) and was not killed",
                     name,
                     accepted,
                     w,
                     way_since[set][w]
                     ));
      end
    endfunction

    // ALLOCATION
    function void on_miss_event(obs_t o);
      line_t line = line_t'(prev_pa[47:6]);
      bit is_miss = prev_accepted && o.resp_valid === 1'b1 && o.resp_hit !== 1'b1 &&
          o.resp_err !== 1'b1;
      bit same_cycle_publish = (o.fencei_valid && o.fencei_ready) ||
          (o.inval_valid && o.inval_ready && line_t'(o.inval_addr[47:6]) == line);
      bit holding = 0;
      bit stale_copy = 0;
      bit relaxed = prev_flush || o.be_flush === 1'b1;
      bit dropped = o.resp_cancel === 1'b1 || o.be_flush === 1'b1 || o.rep_valid === 1'b1;
      int pending = 0;
      fill_c f;

      if (is_miss) begin
        foreach (fills[i]) begin
          if (fills[i].line == line) begin
            if ((fills[i].holds_line(
                    0
                ) && (fills[i].state != FillWaitInstall || set_kill_cycle[int'(line[7:0])] <
                      fills[i].done_cycle)) || (fills[i].state == FillError &&
                                                !fills[i].maybe_freed && !fills[i].reuse_candidate))
              holding = 1;
            // a prefetch that failed frees its buffer a cycle after its last beat
            else if (fills[i].prefetch && fills[i].err && fills[i].done_cycle >= cycle - 2)
              holding = 1;
            else if (fills[i].state == FillWaitAr || fills[i].state == FillInFlight) stale_copy = 1;
            if (fills[i].prefetch && fills[i].holds_line(0) && o.miss_event !== 1'b1)
              bump("pf_join");
          end
        end
        // prefetch blocks that may hold a buffer not yet seen on AR
        foreach (cands[i]) begin
          if (!cands[i].matched && cands[i].take < cycle) begin
            pending++;
            if (cands[i].line == line) holding = 1;
          end
        end
        // fetch cancelled the request, or a flush or repair squashes its block
        if (dropped) begin
          if (o.resp_cancel === 1'b1) bump("cancelled_misses");
          check(o.miss_event !== 1'b1, $sformatf(
                "%s: miss_event for a lookup that fetch cancelled (%b) or in a flush (%b) or repair (%b)",
                window_name(
                    prev_pa
                ),
                o.resp_cancel,
                o.be_flush,
                o.rep_valid
                ));
        end
        if (!holding && !relaxed && !dropped && !published_between(
                line, cycle - 2, cycle
            ) && !same_cycle_publish &&
            (busy_buffers() + pending < FillBuffers || any_error_buffer()))
          check(o.miss_event === 1'b1, $sformatf(
                "%s: miss with no fill holding the line and a buffer free (%0d busy), but no miss_event",
                window_name(
                    prev_pa
                ),
                busy_buffers()
                ));
      end

      if (o.miss_event !== 1'b1) return;
      bump("allocations");
      if (!is_miss) begin
        fail("miss_event in a cycle without a miss response");
        return;
      end
      pass();
      if (holding && !same_cycle_publish)
        foreach (fills[i]) begin
          if (fills[i].line == line && fills[i].holds_line(
                  1
              ) && (fills[i].state != FillWaitInstall ||
                    set_kill_cycle[int'(line[7:0])] < fills[i].done_cycle))
            fail($sformatf(
                 "%s: second fill buffer allocated while the fill allocated in cycle %0d still holds the line",
                 window_name(
                     prev_pa
                 ),
                 fills[i].alloc
                 ));
        end
      if (stale_copy) bump("realloc_over_stale");
      if (flying_buffers() >= FillBuffers)
        fail("fill buffer allocated while all four buffers have reads in flight");
      f = new(line, int'(prev_pa[5]), cycle);
      // the AR ID tells which failed buffer, if any, was taken
      if (busy_buffers() + pending >= FillBuffers)
        foreach (fills[i]) if (fills[i].state == FillError) fills[i].reuse_candidate = 1;
      fills.push_back(f);
    endfunction

    // PREFETCH FILL
    // A prefetch AR names a block taken on the prefetch port with the same line and half. A
    // publication between the latest allocation cycle and the AR makes the fill stale, and one
    // inside the allocation window leaves it unknown.
    function longint first_publish_in(line_t line, longint first, longint last);
      longint earliest = Never;
      if (inval_cycles.exists(line)) begin
        foreach (inval_cycles[line][i]) begin
          if (inval_cycles[line][i] >= first && inval_cycles[line][i] <= last &&
              (earliest == Never || inval_cycles[line][i] < earliest))
            earliest = inval_cycles[line][i];
        end
      end
      foreach (global_cycles[i]) begin
        if (global_cycles[i] >= first && global_cycles[i] <= last &&
            (earliest == Never || global_cycles[i] < earliest))
          earliest = global_cycles[i];
      end
      return earliest;
    endfunction

    function int prefetch_fill(obs_t o, line_t line);
      int     half = int'(o.araddr[5]);
      int     pick = -1;
      longint low;
      longint high;
      longint stale_at;
      fill_c  f;
      int     eligible = 0;
      // Blocks of one line taken again after a flush cannot be told apart, so the window
      // spans all of them.
      low = Never;
      high = Never;
      foreach (cands[i]) begin
        if (!cands[i].matched && cands[i].line == line && cands[i].half == half &&
            cands[i].take <= cycle - 2 &&
            (cands[i].last == Never || cands[i].last >= cands[i].take + 1)) begin
          longint last = (cands[i].last == Never || cands[i].last > cycle - 1) ? cycle - 1 :
              cands[i].last;
          if (pick < 0) pick = i;
          if (low == Never || cands[i].take + 1 < low) low = cands[i].take + 1;
          if (high == Never || last > high) high = last;
          eligible++;
        end
      end
      if (eligible > 1) bump("pf_ar_ambiguous");
      if (pick < 0) begin
        fail($sformatf(
             "prefetch AR for line 0x%011h half %0d (ID %0d) with no prefetch block of that line waiting to allocate",
             line,
             half,
             o.arid
             ));
        return -1;
      end
      cands[pick].matched = 1;
      f = new(line, half, low);
      f.prefetch = 1;
      f.alloc_max = high;
      stale_at = first_publish_in(line, high, cycle - 1);
      if (stale_at != Never) begin
        f.stale_at = stale_at;
        bump("pf_stale");
      end else if (published_between(line, low, high - 1)) begin
        f.ambiguous = 1;
        bump("pf_stale_unknown");
      end
      check(priv_matches(o.arprot[0], low, cycle), $sformatf(
            "prefetch ARPROT privileged bit %b matches no privilege since the block was taken",
            o.arprot[0]));
      if (f.fresh())
        foreach (fills[i]) begin
          if (fills[i].line == line && fills[i].holds_line(1) &&
              (fills[i].state == FillWaitAr || fills[i].state == FillInFlight))
            fail($sformatf(
                 "prefetch AR for line 0x%011h while the fill allocated in cycle %0d holds it",
                 line,
                 fills[i].alloc
                 ));
        end
      bump("pf_ar");
      fills.push_back(f);
      return fills.size() - 1;
    endfunction

    // AR CHANNEL
    function void on_ar(obs_t o);
      line_t line;
      int    pick = -1;
      if (o.pf_issue_event === 1'b1 && !(o.arvalid === 1'b1 && o.arready === 1'b1))
        fail("pf_issue_event without an AR handshake");
      if (o.arvalid !== 1'b1) return;
      if (o.arready !== 1'b1) begin
        bump("ar_stalls");
        return;
      end
      line = line_t'(o.araddr[47:6]);
      bump("ar_handshakes");
      if (o.pf_issue_event === 1'b1) pick = prefetch_fill(o, line);
      check(o.arlen == 8'd1, $sformatf("ARLEN %0d, expected 1", o.arlen));
      check(o.arsize == `LFE_AXI_SIZE_32B, $sformatf("ARSIZE %0d, expected 5", o.arsize));
      check(o.arburst == `LFE_AXI_BURST_WRAP, $sformatf("ARBURST %0d, expected WRAP", o.arburst));
      check(o.arcache == 4'b0010, $sformatf("ARCACHE %b, expected 0010", o.arcache));
      check(o.araddr[4:0] == 5'd0, $sformatf("ARADDR 0x%012h not 32-byte aligned", o.araddr));
      check(o.arprot[2:1] == 2'b11, $sformatf(
            "ARPROT %b, expected instruction and non-secure", o.arprot));
      foreach (fills[i]) begin
        if (pick < 0 && o.pf_issue_event !== 1'b1 && fills[i].state == FillWaitAr &&
            fills[i].line == line && !fills[i].prefetch && fills[i].half == int'(o.araddr[5]) &&
            priv_matches(
                o.arprot[0], fills[i].alloc, fills[i].alloc
            ))
          pick = i;
      end
      foreach (fills[i]) begin
        if (pick < 0 && fills[i].state == FillWaitAr && fills[i].line == line &&
            !fills[i].prefetch && fills[i].half == int'(o.araddr[5]) && priv_matches(
                o.arprot[0], fills[i].alloc, cycle
            ))
          pick = i;
      end
      foreach (fills[i]) begin
        if (pick < 0 && fills[i].state == FillWaitAr && fills[i].line == line &&
            !fills[i].prefetch && fills[i].half == int'(o.araddr[5]))
          pick = i;
      end
      foreach (fills[i]) begin
        if (pick < 0 && fills[i].state == FillWaitAr && fills[i].line == line &&
            !fills[i].prefetch)
          pick = i;
      end
      if (pick < 0) begin
        if (o.pf_issue_event !== 1'b1)
          fail($sformatf(
               "AR for line 0x%011h (ID %0d) with no fill buffer allocated for it", line, o.arid));
        return;
      end
      // Two buffers of one line waiting for AR cannot be told apart at the ports, so every
      // buffer of the line that this AR might belong to takes the newest allocation.
      begin
        int     group = 0;
        longint newest = fills[pick].alloc_hi();
        foreach (fills[i]) begin
          if (i != pick && fills[i].line == line &&
              (fills[i].state == FillWaitAr || (fills[i].ambiguous &&
                                                (fills[i].state == FillInFlight ||
                                                 fills[i].state == FillWaitInstall)))) begin
            group++;
            if (fills[i].alloc_hi() > newest) newest = fills[i].alloc_hi();
          end
        end
        if (group > 0) begin
          bump("ambiguous_ar");
          fills[pick].ambiguous = 1;
          fills[pick].alloc_max = newest;
          foreach (fills[i]) begin
            if (i != pick && fills[i].line == line &&
                (fills[i].state == FillWaitAr || (fills[i].ambiguous &&
                                                  (fills[i].state == FillInFlight ||
                                                   fills[i].state == FillWaitInstall)))) begin
              fills[i].ambiguous = 1;
              fills[i].alloc_max = newest;
            end
          end
        end
      end
      pass();
      check(int'(o.araddr[5]) == fills[pick].half, $sformatf(
            "AR for line 0x%011h starts at half %0d, but the missed lookup needed half %0d",
            line,
            o.araddr[5],
            fills[pick].half
            ));
      begin
        bit prot_ok = priv_matches(o.arprot[0], fills[pick].alloc, cycle);
        foreach (fills[i]) begin
          if (fills[i].state == FillWaitAr && fills[i].line == line && priv_matches(
                  o.arprot[0], fills[i].alloc, cycle
              ))
            prot_ok = 1;
        end
        check(prot_ok, $sformatf(
              "ARPROT privileged bit %b matches no privilege between allocation (cycle %0d) and AR",
              o.arprot[0],
              fills[pick].alloc
              ));
      end
      foreach (fills[i]) begin
        if (fills[i].id == int'(o.arid)) begin
          if (fills[i].state == FillInFlight)
            fail($sformatf("ARID %0d reused before the last beat of its previous read", o.arid));
          else if (fills[i].state == FillError) begin
            fills[i].state = FillRetired;
            bump("error_buffer_reused");
          end else if (fills[i].state == FillWaitInstall && fills[i].stale_at != Never) begin
            // the buffer was freed at its last beat
            fills[i].state = FillRetired;
          end
          fills[i].id = -1;
        end
      end
      fills[pick].id = int'(o.arid);
      fills[pick].state = FillInFlight;
    endfunction

    // R CHANNEL
    function void on_r(obs_t o);
      int    pick = -1;
      fill_c f;
      int    half;
      if (o.rvalid !== 1'b1 || o.rready !== 1'b1) return;
      foreach (fills[i]) if (fills[i].state == FillInFlight && fills[i].id == int'(o.rid)) pick = i;
      if (pick < 0) begin
        fail($sformatf("R beat with ID %0d matches no fill in flight (testbench slave)", o.rid));
        return;
      end
      f = fills[pick];
      half = f.got[f.half] ? 1 - f.half : f.half;
      f.got[half] = 1;
      f.version[half] = o.beat_version;
      f.got_cycle[half] = cycle;
      f.bad[half] = o.rresp != `LFE_AXI_RESP_OKAY;
      if (o.rresp == `LFE_AXI_RESP_SLVERR) bump("beats_slverr");
      if (o.rresp == `LFE_AXI_RESP_DECERR) bump("beats_decerr");
      delivered[f.line].push_back(longint'(o.beat_version) * 2 + longint'(half));
      if (o.rlast === 1'b1) begin
        f.done_cycle = cycle;
        f.err = f.bad[0] || f.bad[1];
        if (f.err && f.prefetch) begin
          f.state = FillRetired;
          bump("pf_errors");
        end else if (f.err) begin
          f.state = (f.stale_at != Never && !f.ambiguous) ? FillRetired : FillError;
          bump(f.stale_at != Never ? "fills_error_stale" : "fills_error");
        end else begin
          f.state = FillWaitInstall;
          bump(f.stale_at != Never ? "fills_stale" : "fills_ok");
        end
      end
    endfunction

    // INSTALL
    function void on_install(obs_t o);
      int pick = -1;
      int fresh = 0;
      if (o.fencei_ready !== 1'b0) return;
      install_history.push_back(cycle);
      bump("installs");
      foreach (fills[i]) begin
        if (fills[i].state == FillWaitInstall && fills[i].fresh()) begin
          fresh++;
          if (pick < 0) pick = i;
        end
      end
      foreach (fills[i]) begin
        if (pick < 0 && fills[i].state == FillWaitInstall && fills[i].ambiguous) pick = i;
      end
      if (pick < 0) foreach (fills[i]) if (pick < 0 && fills[i].state == FillWaitInstall) pick = i;
      if (pick < 0) begin
        fail("install cycle (s_fencei_ready low) with no completed fill waiting");
        return;
      end
      pass();
      begin
        bit mark_sure = fresh == 1 && fills[pick].fresh() && !fills[pick].use_unknown;
        foreach (fills[i]) if (fills[i].state == FillWaitInstall && fills[i].ambiguous) mark_sure = 0;
        if (mark_sure) begin
          pf_mark[fills[pick].line] = (fills[pick].prefetch && !fills[pick].used) ? 1 : 0;
          if (fills[pick].prefetch) bump("pf_installs");
        end else begin
          foreach (fills[i]) if (fills[i].state == FillWaitInstall) pf_mark[fills[i].line] = 2;
        end
      end
      if (fills[pick].stale_at != Never && !fills[pick].ambiguous) begin
        fills[pick].state = FillRetired;
      end else begin
        fills[pick].state = FillInstalled;
        fills[pick].install_cycle = cycle;
        fills[pick].install_sure = (fresh == 1) && !fills[pick].ambiguous;
        good_alloc[fills[pick].line].push_back(fills[pick].alloc_hi());
        if (fills[pick].install_sure) expect_replace_kill(fills[pick].line);
        good_done[fills[pick].line].push_back(fills[pick].done_cycle);
        if (good_alloc[fills[pick].line].size() > 4) begin
          void'(good_alloc[fills[pick].line].pop_front());
          void'(good_done[fills[pick].line].pop_front());
        end
      end
    endfunction

    // An install into a set whose four ways hold other known lines must evict one with a kill.
    function void expect_replace_kill(line_t line);
      int set = int'(line[7:0]);
      for (int w = 0; w < Ways; w++) begin
        // the kill may come in the install cycle itself
        bit known = way_known[set][w] ||
            (kill_cycle[set][w] == cycle && killed_known && killed_way == w);
        line_t held = way_known[set][w] ? way_line[set][w] : killed_line;
        if (!known || held == line) return;
      end
      bump("kill_replace_expected");
      if (set_kill_cycle[set] == cycle) begin
        bump("kill_replace_checked");
        pass();
        return;
      end
      add_expect(ExpectReplaceKill, set, -1, cycle + 3, $sformatf(
                 "install of line 0x%011h in cycle %0d into set %0d, whose four ways hold valid lines, without a kill",
                 line,
                 cycle,
                 set
                 ));
    endfunction

    // FENCE.I
    function void on_fencei(obs_t o);
      bit flying = 0;
      if (!(o.fencei_valid === 1'b1 && o.fencei_ready === 1'b1)) return;
      bump("fencei");
      global_cycles.push_back(cycle);
      foreach (fills[i]) begin
        fill_c f = fills[i];
        if (f.state == FillWaitAr || f.state == FillInFlight || f.state == FillWaitInstall) begin
          if (f.state != FillWaitInstall) flying = 1;
          if (f.stale_at == Never) f.stale_at = cycle;
        end
      end
      if (flying) bump("fencei_with_fills");
      for (int s = 0; s < Sets; s++) for (int w = 0; w < Ways; w++) way_known[s][w] = 0;
      // fence.i and invalidation take effect in either order, so an invalidation may find nothing
      for (int i = 0; i < expects.size(); i++) begin
        if (expects[i].kind == ExpectInvalKill) begin
          expects.delete(i);
          i--;
        end
      end
    endfunction

    // INVALIDATION
    function void on_inval(obs_t o);
      line_t line;
      int    set;
      bit    expected = 0;
      if (!(o.inval_valid === 1'b1 && o.inval_ready === 1'b1)) return;
      line = line_t'(o.inval_addr[47:6]);
      set  = int'(o.inval_addr[13:6]);
      bump("invals");
      inval_cycles[line].push_back(cycle);
      inval_history.push_back(cycle);
      inval_history.push_back(longint'(line));
      foreach (fills[i]) begin
        fill_c f = fills[i];
        if (f.line != line) continue;
        if (f.state == FillWaitAr || f.state == FillInFlight || f.state == FillWaitInstall) begin
          if (f.stale_at == Never) begin
            f.stale_at = cycle;
            bump("inval_of_filling_line");
          end
        end
        if (f.state == FillInstalled && f.install_cycle == cycle - 1) bump("inval_after_install");
      end
      // fence.i in the same cycle may clear the line first
      if (o.fencei_valid === 1'b1 && o.fencei_ready === 1'b1) return;
      for (int w = 0; w < Ways; w++) begin
        if (way_known[set][w] && way_line[set][w] == line) begin
          expected = 1;
          add_expect(ExpectInvalKill, set, w, cycle + KillLatency, $sformatf(
                     "invalidation of line 0x%011h (accepted in cycle %0d) hit way %0d of set %0d but no kill followed",
                     line,
                     cycle,
                     w,
                     set
                     ));
        end
      end
      if (!expected)
        foreach (fills[i]) begin
          fill_c f = fills[i];
          if (!expected && f.line == line && f.state == FillInstalled && f.install_sure &&
              f.install_cycle < cycle && last_publish_before(
                  line, cycle
              ) < f.alloc && (set_kill_cycle[set] == Never ||
                              set_kill_cycle[set] <= f.install_cycle + 1)) begin
            expected = 1;
            add_expect(ExpectInvalKill, set, -1, cycle + KillLatency, $sformatf(
                       "invalidation of line 0x%011h (accepted in cycle %0d) after its install in cycle %0d but no kill of set %0d followed",
                       line,
                       cycle,
                       f.install_cycle,
                       set
                       ));
          end
        end
      if (expected) bump("inval_hits_expected");
    endfunction

    // FLUSH
    function void on_flush(obs_t o);
      bit on_ar_kept = 0;
      if (o.be_flush !== 1'b1) return;
      bump("flushes");
      // A fill whose read is not on AR at a back-end flush is dropped without a read. Waiting
      // reads go to AR before new ones, so the read on AR is the oldest waiting fill of its line
      // allocated before that read became valid.
      foreach (fills[i]) begin
        if (fills[i].state == FillWaitAr) begin
          if (o.arvalid === 1'b1 && o.arready !== 1'b1 && !on_ar_kept &&
              line_t'(o.araddr[47:6]) == fills[i].line &&
              fills[i].alloc < (prev_ar_wait ? ar_since : cycle)) begin
            on_ar_kept = 1;
          end else begin
            fills[i].state = FillRetired;
            bump("dropped_by_flush");
          end
        end
      end
      foreach (fills[i]) begin
        if (fills[i].state == FillError) begin
          if (fills[i].done_cycle < cycle) begin
            fills[i].state = FillRetired;
            bump("error_freed_by_flush");
          end else fills[i].maybe_freed = 1;
        end
      end
    endfunction

    // DEADLINES
    function void check_deadlines();
      for (int i = 0; i < expects.size(); i++) begin
        if (expects[i].deadline < cycle) begin
          fail(expects[i].what);
          expects.delete(i);
          i--;
        end
      end
      foreach (fills[i]) begin
        fill_c f = fills[i];
        if (f.state == FillWaitInstall && f.done_cycle + InstallLimit < cycle) begin
          if (f.fresh())
            fail($sformatf(
                 "fill of line 0x%011h completed in cycle %0d but no install cycle followed within %0d cycles",
                 f.line,
                 f.done_cycle,
                 InstallLimit
                 ));
          f.state = FillRetired;
        end
        if (f.state == FillWaitAr && f.alloc + ArLimit < cycle) begin
          fail($sformatf(
               "fill of line 0x%011h allocated in cycle %0d never issued its AR", f.line, f.alloc));
          f.state = FillRetired;
        end
      end
    endfunction

    function void prune();
      while (fills.size() > 64 && (fills[0].state == FillRetired ||
                                   fills[0].state == FillInstalled))
      void'(fills.pop_front());
      for (int i = 0; i < fills.size(); i++) begin
        if (fills[i].state == FillRetired && fills[i].done_cycle != Never &&
            fills[i].done_cycle + 4096 < cycle && fills.size() > 64) begin
          fills.delete(i);
          i--;
        end
      end
      while (install_history.size() > 0 && install_history[0] < cycle - 8)
      void'(install_history.pop_front());
      while (inval_history.size() > 0 && inval_history[0] < cycle - 8) begin
        void'(inval_history.pop_front());
        void'(inval_history.pop_front());
      end
    endfunction

    // END OF TEST
    function void finish_checks();
      foreach (expects[i]) fail({"at end of test: ", expects[i].what});
      foreach (fills[i]) begin
        if (fills[i].state == FillWaitAr || fills[i].state == FillInFlight)
          fail($sformatf(
               "at end of test: fill of line 0x%011h (allocated in cycle %0d) never completed",
               fills[i].line,
               fills[i].alloc
               ));
      end
    endfunction
  endclass

endpackage
