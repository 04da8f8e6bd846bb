`include "lfe_defs.vh"

module lfe_tb_l2 (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       s_axi_arvalid,
    output logic                       s_axi_arready,
    input  logic [  `LFE_AXI_ID_W-1:0] s_axi_arid,
    input  logic [      `LFE_PA_W-1:0] s_axi_araddr,
    input  logic [ `LFE_AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [                2:0] s_axi_arsize,
    input  logic [                1:0] s_axi_arburst,
    input  logic [                3:0] s_axi_arcache,
    input  logic [                2:0] s_axi_arprot,
    output logic                       s_axi_rvalid,
    input  logic                       s_axi_rready,
    output logic [  `LFE_AXI_ID_W-1:0] s_axi_rid,
    output logic [`LFE_AXI_DATA_W-1:0] s_axi_rdata,
    output logic [                1:0] s_axi_rresp,
    output logic                       s_axi_rlast,
    output logic                       m_inval_valid,
    input  logic                       m_inval_ready,
    output logic [      `LFE_PA_W-1:0] m_inval_addr
);
  import lfe_tb_pkg::*;

  localparam int BeatBytes = `LFE_AXI_DATA_W / 8;
  localparam int LineBytes = `LFE_IC_LINE_BYTES;
  localparam int RecentLines = 64;
  // A fill buffer can be allocated some cycles before its AR is issued, and one allocated in
  // the cycle of a fence.i or an invalidation of its line starts stale. A read is taken as
  // stale when such an event was accepted up to this many cycles before its AR handshake.
  localparam longint StaleWindow = 32;

  typedef logic [`LFE_PA_W-1:0] pa_t;

  typedef struct {
    int unsigned              serial;
    logic [`LFE_AXI_ID_W-1:0] id;
    pa_t                      addr;         // address of the next beat
    pa_t                      line;
    logic [1:0]               burst;
    int unsigned              size_bytes;
    int unsigned              beats_left;
    int unsigned              beat;         // index of the next beat
    longint unsigned          ready_cycle;  // first cycle in which the next beat may be driven
    longint unsigned          last_cycle;   // 0: the last beat goes once due
    logic [1:0]               error_resp;   // OKAY for a clean burst
    int                       error_beat;   // -1: every beat
    longint unsigned          inval_cycle;  // 0: no invalidation while in flight
    bit                       stale;        // a fence.i or an invalidation of its line met it
  } burst_t;

  lfe_tb_mem mem;
  lfe_tb_random stream;

  // KNOBS
  int unsigned min_latency = 4;  // AR handshake to first R handshake, uncontended
  int unsigned max_latency = 30;
  int unsigned ar_ready_pct = 70;
  int unsigned beat_gap_pct = 10;  // a due beat waits one more cycle
  bit interleave = 1;  // beats of different IDs mix
  int unsigned error_pct = 0;  // bursts answered with SLVERR or DECERR
  bit decerr_outside = 1;  // DECERR for a line outside the memory regions
  int unsigned inval_per_mille = 0;  // random invalidations per 1000 cycles
  int unsigned inval_inflight_pct = 0;  // accepted reads that get their line invalidated early
  int unsigned inval_cold_pct = 25;  // random invalidations of a line not read recently
  bit dup_read_check = 1;  // no line is read twice at once unless the earlier read is stale

  // STATISTICS
  int unsigned reads;
  int unsigned beats;
  int unsigned error_bursts;
  int unsigned invals_sent;
  int unsigned invals_inflight;
  int unsigned interleaved_beats;
  int unsigned dup_reads;
  int unsigned stale_dup_reads;  // allowed: the earlier read of the line was stale
  int unsigned patches_done;

  // STATE
  burst_t bursts[$];
  pa_t inval_queue[$];
  bit inval_is_patch[$];
  longint last_fencei_cycle = -1000;
  longint inval_cycle_of[pa_t];
  pa_t recent[$];
  logic [1:0] forced_error[pa_t];
  int forced_beat[pa_t];
  longint unsigned cycle = 0;
  int unsigned next_serial = 1;
  int unsigned driven_serial = 0;
  int unsigned last_serial = 0;
  logic arready_reg;
  logic rvalid_reg;
  logic inval_valid_reg;

  assign s_axi_arready = arready_reg && rst_n;
  assign s_axi_rvalid  = rvalid_reg && rst_n;
  assign m_inval_valid = inval_valid_reg && rst_n;

  // TASKS FOR THE TESTBENCH
  task automatic invalidate(input pa_t addr);
    queue_inval(line_of(addr), 0);
  endtask

  // Another core writes the image, then the L2 invalidates the line.
  task automatic patch(input pa_t addr, input logic [63:0] data, input int bytes);
    mem.write_bytes(addr_t'(addr), data, bytes);
    queue_inval(line_of(addr), 1);
  endtask

  // port events that make a read in flight stale
  function automatic void fencei_accepted();
    last_fencei_cycle = longint'(cycle);
    foreach (bursts[i]) bursts[i].stale = 1;
  endfunction

  function automatic void line_invalidated(input pa_t addr);
    inval_cycle_of[line_of(addr)] = longint'(cycle);
    foreach (bursts[i]) if (bursts[i].line == line_of(addr)) bursts[i].stale = 1;
  endfunction

  // No beat of a read in flight is driven before the model's cycle at, so the next beat
  // handshakes at at + 1 or later.
  function automatic void hold_beats(input longint unsigned at);
    foreach (bursts[i]) if (bursts[i].ready_cycle < at) bursts[i].ready_cycle = at;
  endfunction

  // The read whose next beat is due first drives its last beat by cycle at, and every other
  // read waits until after it.
  function automatic void land_first(input longint unsigned at);
    int first = -1;
    longint unsigned due;
    foreach (bursts[i]) begin
      if (first < 0 || bursts[i].ready_cycle < bursts[first].ready_cycle) first = i;
    end
    foreach (bursts[i]) begin
      if (i == first) begin
        due = at - 64'(bursts[i].beats_left - 1);
        if (bursts[i].ready_cycle > due) bursts[i].ready_cycle = due;
      end else if (bursts[i].ready_cycle <= at) begin
        bursts[i].ready_cycle = at + 1;
      end
    end
  endfunction

  // The last beats of the reads in flight are driven one per cycle from the model's cycle at on,
  // in the order of their ARs and ahead of any other beat, so that they handshake at at + 1,
  // at + 2 and so on. Their earlier beats may be driven at once.
  function automatic void land_in_row(input longint unsigned at);
    longint unsigned slot = at;
    foreach (bursts[i]) begin
      bursts[i].last_cycle = slot++;
      bursts[i].ready_cycle = bursts[i].beats_left > 1 ? cycle : bursts[i].last_cycle;
    end
  endfunction

  // The last beats of the reads in flight are driven at distinct cycles of the model drawn from
  // low to high, and one per cycle after high for reads that find every one of those taken, so
  // that they handshake one cycle later. Their earlier beats may be driven at once.
  function automatic void land_between(input longint unsigned low, input longint unsigned high);
    longint unsigned slots[$];
    longint unsigned swap;
    int window = int'(high - low) + 1;
    int other;

    for (int k = 0; k < window; k++) slots.push_back(low + 64'(k));
    for (int k = window - 1; k > 0; k--) begin
      other = int'(stream.range(k));
      swap = slots[k];
      slots[k] = slots[other];
      slots[other] = swap;
    end
    foreach (bursts[i]) begin
      other = i - window + 1;
      bursts[i].last_cycle = i < window ? slots[i] : high + 64'(other);
      bursts[i].ready_cycle = bursts[i].beats_left > 1 ? cycle : bursts[i].last_cycle;
    end
  endfunction

  // The next read of the line gets resp on beat (-1 for every beat).
  task automatic force_error(input pa_t addr, input logic [1:0] resp = `LFE_AXI_RESP_SLVERR,
                             input int beat = -1);
    forced_error[line_of(addr)] = resp;
    forced_beat[line_of(addr)]  = beat;
  endtask

  function automatic int unsigned in_flight();
    return bursts.size();
  endfunction

  function automatic void report(string name = "l2");
    $display(
        "%s: %0d reads, %0d beats (%0d interleaved), %0d error bursts, %0d invalidations (%0d while filling), %0d lines read twice at once (%0d after a stale read)",
        name, reads, beats, interleaved_beats, error_bursts, invals_sent, invals_inflight,
        dup_reads + stale_dup_reads, stale_dup_reads);
  endfunction

  // HELPERS
  function automatic void queue_inval(pa_t line, bit is_patch);
    inval_queue.push_back(line);
    inval_is_patch.push_back(is_patch);
  endfunction

  function automatic pa_t line_of(pa_t addr);
    return {addr[`LFE_PA_W-1:`LFE_IC_LINE_OFF_W], {`LFE_IC_LINE_OFF_W{1'b0}}};
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return stream.range(high, low);
  endfunction

  function automatic bit chance(int unsigned percent);
    return stream.range(99) < percent;
  endfunction

  function automatic pa_t next_beat_addr(burst_t b);
    int unsigned burst_bytes = b.size_bytes * (b.beat + b.beats_left);
    pa_t container = pa_t'(burst_bytes);
    case (b.burst)
      2'd0: return b.addr;
      2'd2: begin
        return (b.addr & ~(container - 1)) | ((b.addr + pa_t'(b.size_bytes)) & (container - 1));
      end
      default: return b.addr + pa_t'(b.size_bytes);
    endcase
  endfunction

  function automatic logic [`LFE_AXI_DATA_W-1:0] beat_data(pa_t addr);
    logic [`LFE_AXI_DATA_W-1:0] data;
    pa_t base = addr & ~(pa_t'(BeatBytes) - 1);
    for (int k = 0; k < BeatBytes / 8; k++) data[64*k+:64] = mem.read64(addr_t'(base) + 8 * k);
    return data;
  endfunction

  function automatic logic [`LFE_AXI_DATA_W-1:0] junk_data();
    logic [`LFE_AXI_DATA_W-1:0] data;
    for (int k = 0; k < `LFE_AXI_DATA_W / 32; k++) data[32*k+:32] = stream.next();
    return data;
  endfunction

  // AR ACCEPT
  function automatic void accept_read();
    burst_t b;
    int unsigned latency;

    if (mem == null) $fatal(1, "lfe_tb_l2: mem handle not set");
    foreach (bursts[i]) begin
      assert (bursts[i].id != s_axi_arid)
      else $error("lfe_tb_l2: ARID %0d reused before its last beat", s_axi_arid);
      if (bursts[i].line == line_of(s_axi_araddr) && bursts[i].stale) stale_dup_reads++;
      if (bursts[i].line == line_of(s_axi_araddr) && !bursts[i].stale) begin
        dup_reads++;
        assert (!dup_read_check)
        else
          $error(
              "lfe_tb_l2: line %h read on ARID %0d while ARID %0d still reads it",
              line_of(
                  s_axi_araddr
              ),
              s_axi_arid,
              bursts[i].id
          );
      end
    end

    latency = pick(min_latency < 1 ? 1 : min_latency, max_latency);
    b.serial = next_serial++;
    b.id = s_axi_arid;
    b.addr = s_axi_araddr;
    b.line = line_of(s_axi_araddr);
    b.burst = s_axi_arburst;
    b.size_bytes = 1 << s_axi_arsize;
    b.beats_left = int'(s_axi_arlen) + 1;
    b.beat = 0;
    b.ready_cycle = cycle + 64'(latency) - 1;
    b.last_cycle = 0;
    b.error_resp = `LFE_AXI_RESP_OKAY;
    b.error_beat = -1;
    b.inval_cycle = 0;
    b.stale = longint'(cycle) - last_fencei_cycle <= StaleWindow ||
        (inval_cycle_of.exists(b.line) && longint'(cycle) - inval_cycle_of[b.line] <= StaleWindow);

    if (decerr_outside && !mem.contains(addr_t'(b.line))) begin
      b.error_resp = `LFE_AXI_RESP_DECERR;
    end else if (forced_error.exists(b.line)) begin
      b.error_resp = forced_error[b.line];
      b.error_beat = forced_beat[b.line];
      forced_error.delete(b.line);
      forced_beat.delete(b.line);
    end else if (chance(error_pct)) begin
      b.error_resp = chance(50) ? `LFE_AXI_RESP_SLVERR : `LFE_AXI_RESP_DECERR;
      b.error_beat = int'(pick(0, b.beats_left)) - 1;
    end
    if (b.error_resp != `LFE_AXI_RESP_OKAY) error_bursts++;

    if (chance(inval_inflight_pct)) b.inval_cycle = cycle + 64'(pick(1, latency + 1));

    bursts.push_back(b);
    recent.push_back(b.line);
    if (recent.size() > RecentLines) void'(recent.pop_front());
    reads++;
  endfunction

  // R BEATS
  function automatic void retire_beat();
    foreach (bursts[i]) begin
      if (bursts[i].serial == driven_serial) begin
        if (bursts[i].beats_left == 1) begin
          bursts.delete(i);
        end else begin
          bursts[i].addr        = next_beat_addr(bursts[i]);
          bursts[i].beat        = bursts[i].beat + 1;
          bursts[i].beats_left  = bursts[i].beats_left - 1;
          bursts[i].ready_cycle = cycle;
        end
        beats++;
        return;
      end
    end
    $fatal(1, "lfe_tb_l2: beat of an unknown burst");
  endfunction

  task automatic drive_beat();
    int candidates[$];
    int started[$];
    int choice;
    burst_t b;

    rvalid_reg <= 1'b0;
    if (chance(beat_gap_pct)) return;

    choice = -1;
    foreach (bursts[i]) begin
      if (bursts[i].beats_left == 1 && bursts[i].last_cycle != 0) begin
        if (bursts[i].last_cycle <= cycle &&
            (choice < 0 || bursts[i].last_cycle < bursts[choice].last_cycle)) begin
          choice = i;
        end
      end else if (bursts[i].ready_cycle <= cycle) begin
        candidates.push_back(i);
        if (bursts[i].beat != 0) started.push_back(i);
      end
    end
    if (choice < 0) begin
      if (candidates.size() == 0) return;
      if (!interleave && started.size() != 0) choice = started[0];
      else if (!interleave) choice = candidates[0];
      else choice = candidates[stream.range(candidates.size() - 1)];
    end

    b = bursts[choice];
    foreach (bursts[i]) begin
      if (bursts[i].serial == last_serial && bursts[i].serial != b.serial) interleaved_beats++;
    end
    driven_serial = b.serial;
    last_serial   = b.serial;

    rvalid_reg  <= 1'b1;
    s_axi_rid   <= b.id;
    s_axi_rlast <= b.beats_left == 1;
    if (b.error_resp != `LFE_AXI_RESP_OKAY && (b.error_beat < 0 || b.error_beat == int'(b.beat)))
    begin
      s_axi_rresp <= b.error_resp;
      s_axi_rdata <= junk_data();
    end else begin
      s_axi_rresp <= `LFE_AXI_RESP_OKAY;
      s_axi_rdata <= beat_data(b.addr);
    end
  endtask

  // INVALIDATIONS
  function automatic void schedule_invalidations();
    foreach (bursts[i]) begin
      if (bursts[i].inval_cycle != 0 && bursts[i].inval_cycle <= cycle) begin
        queue_inval(bursts[i].line, 0);
        bursts[i].inval_cycle = 0;
        invals_inflight++;
      end
    end

    if (stream.range(999) < inval_per_mille) begin
      if (recent.size() != 0 && !chance(inval_cold_pct)) begin
        queue_inval(recent[stream.range(recent.size() - 1)], 0);
      end else if (recent.size() != 0) begin
        queue_inval(line_of(recent[$] + pa_t'(stream.range(63, 1) * LineBytes)), 0);
      end
    end
  endfunction

  // MAIN LOOP
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      bursts.delete();
      foreach (inval_is_patch[i]) patches_done += inval_is_patch[i];
      inval_queue.delete();
      inval_is_patch.delete();
      arready_reg     <= 1'b0;
      rvalid_reg      <= 1'b0;
      inval_valid_reg <= 1'b0;
      s_axi_rid       <= '0;
      s_axi_rdata     <= '0;
      s_axi_rresp     <= '0;
      s_axi_rlast     <= 1'b0;
      m_inval_addr    <= '0;
    end else begin
      if (s_axi_rvalid && s_axi_rready) retire_beat();
      if (s_axi_arvalid && s_axi_arready) accept_read();
      if (m_inval_valid && m_inval_ready) begin
        void'(inval_queue.pop_front());
        if (inval_is_patch.pop_front()) patches_done++;
        invals_sent++;
      end

      schedule_invalidations();

      if (!s_axi_rvalid || s_axi_rready) drive_beat();

      arready_reg <= chance(ar_ready_pct);

      if (!m_inval_valid || m_inval_ready) begin
        inval_valid_reg <= inval_queue.size() != 0;
        if (inval_queue.size() != 0) m_inval_addr <= inval_queue[0];
      end
    end
  end

  // MASTER CHECKS
  property ar_held;
    @(posedge clk) disable iff (!rst_n)
    s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
        {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, s_axi_arcache, s_axi_arprot}
    );
  endproperty

  property ar_fields;
    @(posedge clk) disable iff (!rst_n)
    s_axi_arvalid |-> s_axi_arlen == `LFE_AXI_LEN_W'(1) && s_axi_arsize == `LFE_AXI_SIZE_32B &&
        s_axi_arburst == `LFE_AXI_BURST_WRAP && s_axi_araddr[`LFE_WIN_OFF_W-1:0] == '0 &&
        s_axi_arcache == 4'b0010 && s_axi_arprot[2:1] == 2'b11;
  endproperty

  property r_always_ready;
    @(posedge clk) rst_n |-> s_axi_rready;
  endproperty

  // Outputs are checked from the second edge of reset, because a synchronous reset clears
  // them only at the first.
  property quiet_in_reset;
    @(posedge clk) !rst_n && $past(
        !rst_n
    ) |-> !s_axi_arvalid && !s_axi_rready && !m_inval_ready;
  endproperty

  property r_held;
    @(posedge clk) disable iff (!rst_n) s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
        {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
    );
  endproperty

  property inval_held;
    @(posedge clk) disable iff (!rst_n)
    m_inval_valid && !m_inval_ready |=> m_inval_valid && $stable(
        m_inval_addr
    );
  endproperty

  a_ar_held :
  assert property (ar_held)
  else $error("lfe_tb_l2: AR changed or dropped before ARREADY");
  a_ar_fields :
  assert property (ar_fields)
  else
    $error(
        "lfe_tb_l2: AR fields len %0d size %0d burst %0d addr %h cache %b prot %b",
        s_axi_arlen,
        s_axi_arsize,
        s_axi_arburst,
        s_axi_araddr,
        s_axi_arcache,
        s_axi_arprot
    );
  a_r_always_ready :
  assert property (r_always_ready)
  else $error("lfe_tb_l2: RREADY low outside reset");
  a_quiet_in_reset :
  assert property (quiet_in_reset)
  else $error("lfe_tb_l2: ARVALID, RREADY or invalidate ready high in reset");
  a_r_held :
  assert property (r_held)
  else $error("lfe_tb_l2: model changed a beat before RREADY");
  a_inval_held :
  assert property (inval_held)
  else $error("lfe_tb_l2: model changed an invalidation before ready");

endmodule
