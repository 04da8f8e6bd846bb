// Bound assertions for the I-cache, its fill buffers and its AXI read master.
`include "lfe_defs.vh"

module lfe_icache_chk (
    input wire clk,
    input wire rst_n,

    // F0 and F1
    input wire                              req_valid,
    input wire                              req_ready,
    // Only the line address of a request and of an invalidation is checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`LFE_PA_W-1:`LFE_WIN_OFF_W] req_pa,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                              resp_valid,
    input wire                              resp_hit,
    input wire                              resp_err,
    input wire                              resp_fwd,
    input wire [         `LFE_IC_SET_W-1:0] resp_set,
    input wire [         `LFE_IC_WAY_W-1:0] resp_way,
    input wire                              resp_cancel,
    input wire                              kill_valid,
    input wire [         `LFE_IC_SET_W-1:0] kill_set,
    input wire [         `LFE_IC_WAY_W-1:0] kill_way,
    input wire                              miss_event,
    input wire                              access_event,

    // prefetch and restarts
    input wire be_flush,
    input wire rep_valid,
    input wire trace_hold,
    input wire pf_valid,
    input wire pf_ready,
    input wire pf_issue_event,
    input wire pf_useful_event,

    // fence.i and invalidation
    input wire                 s_fencei_valid,
    input wire                 s_fencei_ready,
    input wire                 s_inval_valid,
    input wire                 s_inval_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`LFE_PA_W-1:0] s_inval_addr,
    /* verilator lint_on UNUSEDSIGNAL */

    // AXI4 read master
    input wire                      m_axi_arvalid,
    input wire                      m_axi_arready,
    input wire [ `LFE_AXI_ID_W-1:0] m_axi_arid,
    input wire [     `LFE_PA_W-1:0] m_axi_araddr,
    input wire [`LFE_AXI_LEN_W-1:0] m_axi_arlen,
    input wire [               2:0] m_axi_arsize,
    input wire [               1:0] m_axi_arburst,
    input wire [               3:0] m_axi_arcache,
    input wire [               2:0] m_axi_arprot,
    input wire                      m_axi_rvalid,
    input wire                      m_axi_rready,
    input wire [ `LFE_AXI_ID_W-1:0] m_axi_rid,
    input wire [               1:0] m_axi_rresp,
    input wire                      m_axi_rlast,

    // install and allocation
    input wire                                  alloc_valid,
    input wire [`LFE_PA_W-1:`LFE_IC_LINE_OFF_W] alloc_line,
    input wire                                  alloc_prefetch,
    input wire                                  inst_valid,
    input wire [`LFE_PA_W-1:`LFE_IC_LINE_OFF_W] inst_line,
    input wire [             `LFE_IC_WAY_W-1:0] inst_way,
    input wire                                  probe_valid_reg,
    input wire [              `LFE_IC_WAYS-1:0] hit_ways,
    input wire [              `LFE_IC_WAYS-1:0] probe_hits,
    input wire                                  inst_kill,
    input wire [              `LFE_IC_WAYS-1:0] probe_ways_reg,
    input wire [`LFE_PA_W-1:`LFE_IC_LINE_OFF_W] probe_line_reg,
    input wire [ `LFE_IC_SETS*`LFE_IC_WAYS-1:0] valid_reg,

    // fill buffer internals
    input wire [                               `LFE_IC_FILL_BUFS-1:0] fill_busy,
    input wire [                               `LFE_IC_FILL_BUFS-1:0] fill_stale,
    input wire [                               `LFE_IC_FILL_BUFS-1:0] fill_inst_cand,
    input wire [`LFE_IC_FILL_BUFS*(`LFE_PA_W-`LFE_IC_LINE_OFF_W)-1:0] fill_line,
    input wire [                                   `LFE_AXI_ID_W-1:0] fill_alloc_id,
    input wire [                                   `LFE_AXI_ID_W-1:0] fill_inst_id
);

  // CHECK ENABLE
  // The checks are off until rst_n has also been high at a falling edge. The edge that ends a
  // reset samples the reset cycle, and a simulator that reads rst_n after that edge finds it high.
  logic live_reg = 1'b0;
  logic live;

  always @(negedge clk) live_reg <= rst_n;

  assign live = rst_n && live_reg;

  localparam BUFS = `LFE_IC_FILL_BUFS;
  localparam SETS = `LFE_IC_SETS;
  localparam SET_W = `LFE_IC_SET_W;
  localparam WAYS = `LFE_IC_WAYS;
  localparam WAY_W = `LFE_IC_WAY_W;
  localparam TAG_W = `LFE_IC_TAG_W;
  localparam LINE_LSB = `LFE_IC_LINE_OFF_W;
  localparam LINE_W = `LFE_PA_W - LINE_LSB;
  localparam TAG_LSB = LINE_LSB + SET_W;

  // HANDSHAKES
  wire req_fire = req_valid && req_ready;
  wire fencei_fire = s_fencei_valid && s_fencei_ready;
  wire inval_fire = s_inval_valid && s_inval_ready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire beat_err = (m_axi_rresp == `LFE_AXI_RESP_SLVERR) || (m_axi_rresp == `LFE_AXI_RESP_DECERR);

  wire [LINE_W-1:0] inval_line = s_inval_addr[`LFE_PA_W-1:LINE_LSB];
  wire [SET_W-1:0] inval_set = s_inval_addr[TAG_LSB-1:LINE_LSB];
  wire [TAG_W-1:0] inval_tag = s_inval_addr[`LFE_PA_W-1:TAG_LSB];
  wire [SET_W-1:0] req_set = req_pa[TAG_LSB-1:LINE_LSB];
  wire [SET_W-1:0] inst_set = inst_line[TAG_LSB-1:LINE_LSB];
  wire [TAG_W-1:0] inst_tag = inst_line[`LFE_PA_W-1:TAG_LSB];

  // SHADOW OF EACH FILL, BY BUFFER NUMBER
  logic [BUFS-1:0] shadow_stale;
  logic [BUFS-1:0] shadow_err;
  logic [1:0] shadow_got[BUFS];
  logic [LINE_W-1:0] shadow_line[BUFS];
  logic [BUFS-1:0] shadow_prefetch;

  // SHADOW OF EACH READ, BY ARID
  logic [BUFS-1:0] ar_open;
  logic [BUFS-1:0] ar_first_done;

  // F1 copy of the request
  logic f1_valid;
  logic [TAG_W-1:0] f1_tag;
  logic [LINE_W-1:0] f1_line;
  logic [WAYS-1:0] f1_dead;

  // SHADOW TAGS
  // A location is dead from the edge after an invalidation of its line or a fence.i is
  // accepted (and from reset) until the next install writes it.
  logic [TAG_W-1:0] shadow_tag[SETS*WAYS];
  logic [SETS*WAYS-1:0] dead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_stale    <= '0;
      shadow_err      <= '0;
      shadow_prefetch <= '0;
      ar_open         <= '0;
      ar_first_done   <= '0;
      f1_valid        <= 1'b0;
      dead            <= '1;
      for (int buf_index = 0; buf_index < BUFS; buf_index++) begin
        shadow_got[buf_index] <= 2'd0;
      end
    end else begin
      // fills
      for (int buf_index = 0; buf_index < BUFS; buf_index++) begin
        if (fencei_fire || (inval_fire && (shadow_line[buf_index] == inval_line))) begin
          shadow_stale[buf_index] <= 1'b1;
        end
      end
      if (r_fire) begin
        shadow_got[m_axi_rid] <= {shadow_got[m_axi_rid][0], 1'b1};
        if (beat_err) begin
          shadow_err[m_axi_rid] <= 1'b1;
        end
      end
      if (alloc_valid) begin
        shadow_line[fill_alloc_id] <= alloc_line;
        shadow_prefetch[fill_alloc_id] <= alloc_prefetch;
        shadow_stale[fill_alloc_id] <= fencei_fire || (inval_fire && (alloc_line == inval_line));
        shadow_err[fill_alloc_id] <= 1'b0;
        shadow_got[fill_alloc_id] <= 2'd0;
      end

      // reads
      if (ar_fire) begin
        ar_open[m_axi_arid]       <= 1'b1;
        ar_first_done[m_axi_arid] <= 1'b0;
      end
      if (r_fire) begin
        ar_first_done[m_axi_rid] <= 1'b1;
        if (ar_first_done[m_axi_rid]) begin
          ar_open[m_axi_rid] <= 1'b0;
        end
      end

      // shadow tags
      if (inval_fire) begin
        for (int way_index = 0; way_index < WAYS; way_index++) begin
          if (shadow_tag[{inval_set, way_index[WAY_W-1:0]}] == inval_tag) begin
            dead[{inval_set, way_index[WAY_W-1:0]}] <= 1'b1;
          end
        end
      end
      if (fencei_fire) begin
        dead <= '1;
      end
      if (inst_valid) begin
        shadow_tag[{inst_set, inst_way}] <= inst_tag;
        dead[{inst_set, inst_way}]       <= 1'b0;
      end

      // lookups
      f1_valid <= req_fire;
      if (req_fire) begin
        f1_tag  <= req_pa[`LFE_PA_W-1:TAG_LSB];
        f1_line <= req_pa[`LFE_PA_W-1:LINE_LSB];
        f1_dead <= dead[req_set*WAYS+:WAYS];
      end
    end
  end

  // LIVE FILLS HOLDING THE SAME LINE
  logic live_duplicate;

  always_comb begin
    live_duplicate = 1'b0;
    for (int first = 0; first < BUFS; first++) begin
      for (int second = first + 1; second < BUFS; second++) begin
        if (fill_busy[first] && !fill_stale[first] && fill_busy[second] && !fill_stale[second] &&
            (fill_line[first*LINE_W+:LINE_W] == fill_line[second*LINE_W+:LINE_W])) begin
          live_duplicate = 1'b1;
        end
      end
    end
  end

  // PREFETCH VIEW OF THE BUFFERS
  wire  pf_alloc = alloc_valid && alloc_prefetch;
  logic line_busy;
  logic err_demand;
  logic join_prefetch;

  always_comb begin
    line_busy = 1'b0;
    err_demand = 1'b0;
    join_prefetch = 1'b0;
    for (int buf_index = 0; buf_index < BUFS; buf_index++) begin
      if (fill_busy[buf_index] && (fill_line[buf_index*LINE_W+:LINE_W] == alloc_line)) begin
        line_busy = 1'b1;
      end
      if (fill_busy[buf_index] && shadow_err[buf_index] && !shadow_prefetch[buf_index] &&
          (shadow_line[buf_index] == f1_line)) begin
        err_demand = 1'b1;
      end
      if (fill_busy[buf_index] && !fill_stale[buf_index] && shadow_prefetch[buf_index] &&
          (shadow_line[buf_index] == f1_line)) begin
        join_prefetch = 1'b1;
      end
    end
  end

  // RESTART HOLD
  // Cycles since the last flush or repair, 0 once a request is accepted or after the fourth,
  // and cycles in a row in which a completed fill waited to install.
  logic [2:0] restart_age;
  logic [3:0] install_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_age  <= '0;
      install_wait <= '0;
    end else begin
      if (be_flush || rep_valid) restart_age <= 3'd1;
      else if (req_fire || restart_age == 3'd0 || restart_age == 3'd4) restart_age <= 3'd0;
      else restart_age <= restart_age + 3'd1;
      if (fill_inst_cand == '0 || inst_valid) install_wait <= '0;
      else if (install_wait != 4'hf) install_wait <= install_wait + 4'd1;
    end
  end

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !req_ready && !s_inval_ready && !s_fencei_ready && !m_axi_arvalid && !m_axi_rready &&
      !resp_valid && !kill_valid && !miss_event && !pf_ready && !pf_issue_event &&
      !pf_useful_event && !access_event)
  else $error("icache: port active in reset");

  a_rready :
  assert property (@(posedge clk) rst_n |-> m_axi_rready)
  else $error("icache: RREADY low outside reset");

  // AR CHANNEL
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!live)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arprot
  ))
  else $error("icache: AR changed while not ready");

  a_ar_fields :
  assert property (@(posedge clk) disable iff (!live)
      m_axi_arvalid |-> (m_axi_arlen == 8'd1) && (m_axi_arsize == `LFE_AXI_SIZE_32B) &&
      (m_axi_arburst == `LFE_AXI_BURST_WRAP) && (m_axi_arcache == 4'b0010) &&
      (m_axi_arprot[2:1] == 2'b11) && (m_axi_araddr[`LFE_WIN_OFF_W-1:0] == '0))
  else $error("icache: AR fields wrong");

  a_arid_free :
  assert property (@(posedge clk) disable iff (!live) ar_fire |-> !ar_open[m_axi_arid])
  else $error("icache: ARID %0d reissued before its last beat", m_axi_arid);

  a_ar_own_line :
  assert property (@(posedge clk) disable iff (!live)
      ar_fire |-> fill_busy[m_axi_arid] &&
      (m_axi_araddr[`LFE_PA_W-1:LINE_LSB] == shadow_line[m_axi_arid]))
  else $error("icache: AR %0d not for its buffer's line", m_axi_arid);

  // R CHANNEL (driven by the L2)
  a_r_open :
  assert property (@(posedge clk) disable iff (!live)
      m_axi_rvalid |-> ar_open[m_axi_rid] && fill_busy[m_axi_rid])
  else $error("icache: R beat for idle ID %0d", m_axi_rid);

  a_rlast :
  assert property (@(posedge clk) disable iff (!live)
      m_axi_rvalid |-> (m_axi_rlast == ar_first_done[m_axi_rid]))
  else $error("icache: RLAST not on the second beat of ID %0d", m_axi_rid);

  // F1 RESULT
  a_resp_timing :
  assert property (@(posedge clk) disable iff (!live) resp_valid == f1_valid)
  else $error("icache: resp_valid not one cycle after the request");

  a_err_once :
  assert property (@(posedge clk) disable iff (!live) resp_err ##1 resp_valid && (f1_line == $past(
      f1_line
  )) |-> !resp_err)
  else $error("icache: error fill answered twice");

  a_resp_kind :
  assert property (@(posedge clk) disable iff (!live)
      !(resp_hit && resp_err) && (!resp_fwd || resp_hit) && (resp_valid || !(resp_hit || resp_err)))
  else $error("icache: inconsistent response flags");

  a_one_way :
  assert property (@(posedge clk) disable iff (!live) (!resp_valid || $onehot0(
      hit_ways
  )) && $onehot0(
      probe_hits
  ))
  else $error("icache: a line is valid in two ways");

  // INSTALL
  a_install_alone :
  assert property (@(posedge clk) disable iff (!live)
      inst_valid |-> !req_fire && !inval_fire && !fencei_fire && !probe_valid_reg)
  else $error("icache: install met a lookup, an invalidation, fence.i or a probe");

  a_one_install :
  assert property (@(posedge clk) disable iff (!live) $past(
      rst_n
  ) |-> $countones(
      $past(fill_inst_cand) & ~fill_busy
  ) <= 1)
  else $error("icache: more than one install in a cycle");

  a_install_released :
  assert property (@(posedge clk) disable iff (!live) $past(
      rst_n
  ) && (($past(
      fill_inst_cand
  ) & ~fill_busy) != '0) |-> $past(
      inst_valid
  ))
  else $error("icache: completed fill released without install");

  a_install_clean :
  assert property (@(posedge clk) disable iff (!live)
      inst_valid |-> !shadow_stale[fill_inst_id] && !shadow_err[fill_inst_id] &&
      (shadow_got[fill_inst_id] == 2'b11) && (shadow_line[fill_inst_id] == inst_line))
  else $error("icache: install of a stale, errored, partial or foreign fill");

  // INVALIDATION AND FENCE.I
  a_no_dead_hit :
  assert property (@(posedge clk) disable iff (!live) resp_hit && !resp_fwd |-> !f1_dead[resp_way])
  else $error("icache: hit on set %0d way %0d after its invalidation", resp_set, resp_way);

  a_hit_tag :
  assert property (@(posedge clk) disable iff (!live)
      resp_hit && !resp_fwd |-> (shadow_tag[{resp_set, resp_way}] == f1_tag))
  else $error("icache: array hit on set %0d way %0d returns another line", resp_set, resp_way);

  a_kill_source :
  assert property (@(posedge clk) disable iff (!live) kill_valid |-> inst_valid || $past(
      rst_n && inval_fire
  ))
  else $error("icache: kill without an install or a probe");

  a_kill_location :
  assert property (@(posedge clk) disable iff (!live)
      kill_valid && inst_valid |-> (kill_set == inst_set) && (kill_way == inst_way))
  else $error("icache: install kill at the wrong location");

  // Both kill terms come from copies of the valid bits, which must match the array.
  a_inst_kill :
  assert property (@(posedge clk) disable iff (!live)
      inst_kill == (inst_valid && valid_reg[{inst_set, inst_way}]))
  else
    $error(
        "icache: install kill differs from the valid bit of set %0d way %0d", inst_set, inst_way
    );

  a_probe_ways :
  assert property (@(posedge clk) disable iff (!live)
      probe_valid_reg |-> probe_ways_reg == valid_reg[probe_line_reg[TAG_LSB-1:LINE_LSB]*WAYS+:WAYS])
  else $error("icache: probed valid bits differ from the array");

  // FILL BUFFER LIMITS
  a_live_unique :
  assert property (@(posedge clk) disable iff (!live) !live_duplicate)
  else $error("icache: two live fills hold one line");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!live)
      alloc_valid |-> !fill_busy[fill_alloc_id] ||
      (&fill_busy && shadow_err[fill_alloc_id] && (shadow_got[fill_alloc_id] == 2'b11)))
  else $error("icache: allocation into a busy buffer");

  a_miss_event :
  assert property (@(posedge clk) disable iff (!live) miss_event |-> alloc_valid)
  else $error("icache: miss_event without an allocation");

  a_cancel_no_alloc :
  assert property (@(posedge clk) disable iff (!live)
      resp_valid && (resp_cancel || be_flush || rep_valid) |-> !miss_event)
  else $error("icache: demand allocation for a cancelled or squashed lookup");

  // The first request of a restart comes in the third cycle after its flush or repair. A
  // repair in that cycle starts another restart, whose own request comes later.
  a_restart_request :
  assert property (@(posedge clk) disable iff (!live)
      req_valid && !rep_valid && (restart_age == 3'd3 || restart_age == 3'd4) |-> req_ready)
  else $error("icache: install refused the first request after a flush or repair");

  // Every hold after a restart gives way in a repair cycle and ends eight cycles after it, and a
  // probe can take that repair cycle, so nine cycles is the longest wait.
  a_install_wait :
  assert property (@(posedge clk) disable iff (!live) install_wait <= 4'd9)
  else $error("icache: completed fill held back for %0d cycles in a row", install_wait);

  // A kill in the cycle in which the selected trace line waits for its read would fail it.
  a_trace_hold :
  assert property (@(posedge clk) disable iff (!live) trace_hold && !rep_valid |-> !inst_valid)
  else $error("icache: install while the trace line selected after a restart waits for its read");

  // PREFETCH
  a_access_event :
  assert property (@(posedge clk) disable iff (!live) access_event == req_fire)
  else $error("icache: access_event is not the accepted request");

  a_pf_keep_demand :
  assert property (@(posedge clk) disable iff (!live) pf_alloc |-> $countones(~fill_busy) >= 2)
  else $error("icache: prefetch took the last free fill buffer");

  a_pf_new_line :
  assert property (@(posedge clk) disable iff (!live) pf_alloc |-> !line_busy)
  else $error("icache: prefetch allocated a line that a busy fill holds");

  a_pf_not_flushed :
  assert property (@(posedge clk) disable iff (!live) pf_alloc |-> !be_flush && !rep_valid)
  else $error("icache: prefetch allocated in a flush cycle");

  a_pf_alone :
  assert property (@(posedge clk) disable iff (!live) pf_alloc |-> !miss_event)
  else $error("icache: prefetch and demand allocated in one cycle");

  a_pf_ready_flush :
  assert property (@(posedge clk) disable iff (!live) be_flush || rep_valid |-> !pf_ready)
  else $error("icache: prefetch port ready in a flush cycle");

  a_err_demand_only :
  assert property (@(posedge clk) disable iff (!live) resp_err |-> err_demand)
  else $error("icache: resp_err without a failed demand fill of the line");

  a_pf_issue :
  assert property (@(posedge clk) disable iff (!live)
      pf_issue_event == (ar_fire && shadow_prefetch[m_axi_arid]))
  else $error("icache: pf_issue_event is not the AR of a prefetch buffer");

  a_pf_useful_hit :
  assert property (@(posedge clk) disable iff (!live) pf_useful_event |-> resp_hit)
  else $error("icache: pf_useful_event without a hit");

  // COVER
  c_pf_alloc :
  cover property (@(posedge clk) disable iff (!live) pf_alloc);
  c_pf_join :
  cover property (@(posedge clk) disable iff (!live)
      resp_valid && !resp_hit && !resp_err && join_prefetch);
  c_pf_useful :
  cover property (@(posedge clk) disable iff (!live) pf_useful_event);
  c_pf_useful_fwd :
  cover property (@(posedge clk) disable iff (!live) pf_useful_event && resp_fwd);
  c_pf_error :
  cover property (@(posedge clk) disable iff (!live)
      m_axi_rvalid && beat_err && shadow_prefetch[m_axi_rid]);
  c_pf_stale :
  cover property (@(posedge clk) disable iff (!live) |(fill_busy & fill_stale & shadow_prefetch));
  c_pf_waits :
  cover property (@(posedge clk) disable iff (!live) pf_valid && !pf_ready);

  c_forward :
  cover property (@(posedge clk) disable iff (!live) resp_fwd);
  c_error :
  cover property (@(posedge clk) disable iff (!live) resp_err);
  c_probe_kill :
  cover property (@(posedge clk) disable iff (!live) kill_valid && !inst_valid);
  c_install_kill :
  cover property (@(posedge clk) disable iff (!live) kill_valid && inst_valid);
  c_stale_fill :
  cover property (@(posedge clk) disable iff (!live) $past(
      rst_n
  ) && $fell(
      fill_busy[0]
  ) && $past(
      fill_stale[0]
  ));
  c_all_busy :
  cover property (@(posedge clk) disable iff (!live) &fill_busy);
  c_cancel_miss :
  cover property (@(posedge clk) disable iff (!live)
      resp_valid && resp_cancel && !resp_hit && !resp_err && !(&fill_busy));
  c_restart_held :
  cover property (@(posedge clk) disable iff (!live)
      fill_inst_cand != '0 && (restart_age == 3'd3 || restart_age == 3'd4));
  c_trace_held :
  cover property (@(posedge clk) disable iff (!live)
      fill_inst_cand != '0 && trace_hold && !rep_valid && restart_age < 3'd3);

endmodule
