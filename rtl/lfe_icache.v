// 64 KB four-way instruction cache with fill buffers, L2 invalidation and fence.i.
`include "lfe_defs.vh"

module lfe_icache (
    input wire clk,
    input wire rst_n,
    input wire be_flush,
    input wire rep_valid,
    input wire trace_hold,  // trace line selected after a restart waits for its read

    // F0 request
    input  wire                              req_valid,
    output wire                              req_ready,
    input  wire [`LFE_PA_W-1:`LFE_WIN_OFF_W] req_pa,

    // F1 result
    output wire                      resp_valid,
    output wire                      resp_hit,
    output wire                      resp_err,
    output wire                      resp_fwd,
    output wire [`LFE_IC_HALF_W-1:0] resp_data,
    output wire [ `LFE_IC_SET_W-1:0] resp_set,
    output wire [ `LFE_IC_WAY_W-1:0] resp_way,
    input  wire                      resp_cancel,  // fetch dropped the request answered now

    // kill broadcast
    output wire                     kill_valid,
    output wire [`LFE_IC_SET_W-1:0] kill_set,
    output wire [`LFE_IC_WAY_W-1:0] kill_way,

    input wire [`LFE_PRIV_W-1:0] priv,

    // FTQ prefetch port and fetch takes
    input  wire                      pf_valid,
    output wire                      pf_ready,
    input  wire [`LFE_FTQ_IDX_W-1:0] pf_idx,
    input  wire [    `LFE_BLK_W-1:0] pf_blk,
    input  wire                      fetch_take,
    input  wire [`LFE_FTQ_IDX_W-1:0] fetch_idx,

    // ITLB prefetch port
    output wire                 pf_tlb_valid,
    output wire [`LFE_VA_W-1:0] pf_tlb_va,
    input  wire                 pf_tlb_hit,
    input  wire [`LFE_PA_W-1:0] pf_tlb_pa,

    // fence.i and L2 invalidation
    input  wire                 s_fencei_valid,
    output wire                 s_fencei_ready,
    input  wire                 s_inval_valid,
    output wire                 s_inval_ready,
    // The line offset of an invalidation address is ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`LFE_PA_W-1:0] s_inval_addr,
    /* verilator lint_on UNUSEDSIGNAL */

    // AXI4 read master
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [  `LFE_AXI_ID_W-1:0] m_axi_arid,
    output wire [      `LFE_PA_W-1:0] m_axi_araddr,
    output wire [ `LFE_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire [                3:0] m_axi_arcache,
    output wire [                2:0] m_axi_arprot,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [  `LFE_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`LFE_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,

    output wire miss_event,
    output wire access_event,
    output wire pf_issue_event,
    output wire demand_issue_event,
    output wire pf_useful_event
);

  localparam PA_W = `LFE_PA_W;
  localparam SETS = `LFE_IC_SETS;
  localparam SET_W = `LFE_IC_SET_W;
  localparam WAYS = `LFE_IC_WAYS;
  localparam WAY_W = `LFE_IC_WAY_W;
  localparam TAG_W = `LFE_IC_TAG_W;
  localparam HALF_W = `LFE_IC_HALF_W;
  localparam HALF_BIT = `LFE_WIN_OFF_W;  // PA[5] picks the half
  localparam SET_LSB = `LFE_IC_LINE_OFF_W;
  localparam TAG_LSB = SET_LSB + SET_W;
  localparam HOLD_FIRST = 3;  // held cycles after a flush or repair
  localparam HOLD_LAST = 4;
  localparam HOLD_W = 3;
  localparam PLRU_W = WAYS - 1;
  localparam [8*24-1:0] DATA_MACRO = "fakeram7_256x256";
  localparam [8*24-1:0] TAG_MACRO = "fakeram7_256x34";

  // FILL SIDE WIRES
  wire                  lk_fwd;
  wire [    HALF_W-1:0] lk_fwd_data;
  wire                  lk_err;
  wire                  lk_busy;
  wire                  lk_free;
  wire [      WAYS-1:0] lk_way_taken;
  wire                  lk_fwd_fresh;
  wire                  pf_held;
  wire [      WAYS-1:0] pf_way_taken;
  wire                  pf_room;
  wire                  alloc_valid;
  wire [PA_W-1:SET_LSB] alloc_line;
  wire                  alloc_half;
  wire [     WAY_W-1:0] alloc_way;
  wire                  alloc_prefetch;
  wire                  err_ack;
  wire                  inst_pending;
  wire                  inst_valid;
  wire [PA_W-1:SET_LSB] inst_line;
  wire [     WAY_W-1:0] inst_way;
  wire [  2*HALF_W-1:0] inst_data;
  wire                  inst_fresh;
  wire                  inst_kill;
  wire [     SET_W-1:0] inst_set = inst_line[TAG_LSB-1:SET_LSB];
  wire [     TAG_W-1:0] inst_tag = inst_line[PA_W-1:TAG_LSB];

  // HANDSHAKES
  wire                  req_fire = req_valid && req_ready;
  wire                  fencei_fire = s_fencei_valid && s_fencei_ready;
  wire                  inval_fire = s_inval_valid && s_inval_ready;

  assign req_ready = rst_n && !inst_valid;
  assign s_fencei_ready = rst_n && !inst_valid;

  // INSTALL HOLDS AFTER A RESTART
  // An install takes the port that F0 reads, so it would refuse the first request of a restart.
  // That request reaches F0 in the third cycle after the last flush or repair, so installs wait
  // in the third and fourth cycles until F0 takes a request.
  reg [HOLD_W-1:0] restart_age_reg;  // cycles since the last flush or repair, 0 once F0 sends

  always @(posedge clk) begin
    if (!rst_n) begin
      restart_age_reg <= {HOLD_W{1'b0}};
    end else if (be_flush || rep_valid) begin
      restart_age_reg <= {{(HOLD_W - 1) {1'b0}}, 1'b1};
    end else if (req_fire || (restart_age_reg == HOLD_LAST[HOLD_W-1:0])) begin
      restart_age_reg <= {HOLD_W{1'b0}};
    end else if (restart_age_reg != {HOLD_W{1'b0}}) begin
      restart_age_reg <= restart_age_reg + 1'b1;
    end
  end

  wire restart_hold = restart_age_reg >= HOLD_FIRST[HOLD_W-1:0];

  // Installs also wait while the trace line selected for the first block of a restart waits for
  // its read, because the install's kill would fail that read. Both holds give way in a repair
  // cycle, when F0 has nothing of the new path to send and a kill only turns the trace lookup
  // into a miss, so a run of restarts cannot hold completed fills back, nor the invalidations
  // that they block.
  wire install_hold = (restart_hold || trace_hold) && !rep_valid;

  // A completed fill blocks new invalidations until it is installed. Otherwise a stream of
  // invalidations would hold every install back, since an install waits for the probe ahead of
  // it to finish and free the kill broadcast.
  assign s_inval_ready = rst_n && !inst_pending;

  wire [SET_W-1:0] req_set = req_pa[TAG_LSB-1:SET_LSB];
  wire             req_half = req_pa[HALF_BIT];
  wire [SET_W-1:0] inval_set = s_inval_addr[TAG_LSB-1:SET_LSB];

  assign access_event = req_fire;

  // PREFETCHER
  wire                  pf_probe_valid;
  wire                  pf_probe_grant = !inst_valid && !inval_fire;
  wire [     SET_W-1:0] pf_probe_set;
  wire                  pf_cand_valid;
  wire [PA_W-1:SET_LSB] pf_cand_line;
  wire                  pf_cand_half;
  wire                  pf_cand_done;
  wire                  pf_probe_fire = pf_probe_valid && pf_probe_grant;

  lfe_pfetch u_pfetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .be_flush   (be_flush),
      .rep_valid  (rep_valid),
      .pf_valid   (pf_valid),
      .pf_ready   (pf_ready),
      .pf_idx     (pf_idx),
      .pf_blk     (pf_blk),
      .fetch_take (fetch_take),
      .fetch_idx  (fetch_idx),
      .tlb_valid  (pf_tlb_valid),
      .tlb_va     (pf_tlb_va),
      .tlb_hit    (pf_tlb_hit),
      .tlb_pa     (pf_tlb_pa),
      .probe_valid(pf_probe_valid),
      .probe_grant(pf_probe_grant),
      .probe_set  (pf_probe_set),
      .cand_valid (pf_cand_valid),
      .cand_line  (pf_cand_line),
      .cand_half  (pf_cand_half),
      .cand_done  (pf_cand_done)
  );

  // PIPELINE REGISTERS
  reg                   f1_valid_reg;
  reg [PA_W-1:HALF_BIT] f1_pa_reg;
  reg                   probe_valid_reg;
  reg [ PA_W-1:SET_LSB] probe_line_reg;
  reg [       WAYS-1:0] probe_ways_reg;  // valid bits of the probed set in the probe cycle

  always @(posedge clk) begin
    if (!rst_n) begin
      f1_valid_reg    <= 1'b0;
      f1_pa_reg       <= {(PA_W - HALF_BIT) {1'b0}};
      probe_valid_reg <= 1'b0;
      probe_line_reg  <= {(PA_W - SET_LSB) {1'b0}};
    end else begin
      f1_valid_reg    <= req_fire;
      probe_valid_reg <= inval_fire;
      if (req_fire) begin
        f1_pa_reg <= req_pa;
      end
      if (inval_fire) begin
        probe_line_reg <= s_inval_addr[PA_W-1:SET_LSB];
      end
    end
  end

  wire f1_active = rst_n && f1_valid_reg;
  wire [SET_W-1:0] f1_set = f1_pa_reg[TAG_LSB-1:SET_LSB];
  wire [TAG_W-1:0] f1_tag = f1_pa_reg[PA_W-1:TAG_LSB];
  wire f1_half = f1_pa_reg[HALF_BIT];
  wire [SET_W-1:0] probe_set = probe_line_reg[TAG_LSB-1:SET_LSB];
  wire [TAG_W-1:0] probe_tag = probe_line_reg[PA_W-1:TAG_LSB];

  // TAG AND DATA MACROS
  wire [SET_W-1:0] macro_set = inst_valid ? inst_set : req_set;
  wire [SET_W-1:0] probe_macro_set = inst_valid ? inst_set : inval_fire ? inval_set : pf_probe_set;
  wire [WAYS*TAG_W-1:0] tag_fetch_rdata;
  wire [WAYS*TAG_W-1:0] tag_probe_rdata;
  wire [2*WAYS*HALF_W-1:0] data_rdata;

  genvar way;
  genvar half;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      wire inst_here = inst_valid && (inst_way == way);

      lfe_ram_1rw #(
          .DEPTH(SETS),
          .WIDTH(TAG_W),
          .MACRO(TAG_MACRO)
      ) u_tag_fetch (
          .clk  (clk),
          .ce   (req_fire || inst_here),
          .we   (inst_here),
          .addr (macro_set),
          .wdata(inst_tag),
          .rdata(tag_fetch_rdata[way*TAG_W+:TAG_W])
      );

      lfe_ram_1rw #(
          .DEPTH(SETS),
          .WIDTH(TAG_W),
          .MACRO(TAG_MACRO)
      ) u_tag_probe (
          .clk  (clk),
          .ce   (inval_fire || inst_here || pf_probe_fire),
          .we   (inst_here),
          .addr (probe_macro_set),
          .wdata(inst_tag),
          .rdata(tag_probe_rdata[way*TAG_W+:TAG_W])
      );

      for (half = 0; half < 2; half = half + 1) begin : g_half
        lfe_ram_1rw #(
            .DEPTH(SETS),
            .WIDTH(HALF_W),
            .MACRO(DATA_MACRO)
        ) u_data (
            .clk  (clk),
            .ce   ((req_fire && (req_half == half)) || inst_here),
            .we   (inst_here),
            .addr (macro_set),
            .wdata(inst_data[half*HALF_W+:HALF_W]),
            .rdata(data_rdata[(2*way+half)*HALF_W+:HALF_W])
        );
      end
    end
  endgenerate

  // VALID BITS AND REPLACEMENT STATE
  reg  [  SETS*WAYS-1:0] valid_reg;
  reg  [  SETS*WAYS-1:0] valid_next;
  reg  [SETS*PLRU_W-1:0] plru_reg;
  reg  [SETS*PLRU_W-1:0] plru_next;

  wire [       WAYS-1:0] f1_valid_ways = valid_reg[f1_set*WAYS+:WAYS];
  wire [     PLRU_W-1:0] f1_plru = plru_reg[f1_set*PLRU_W+:PLRU_W];

  // Lines installed by a prefetch and not yet hit, for the useful-prefetch count.
  reg  [  SETS*WAYS-1:0] mark_reg;
  reg  [  SETS*WAYS-1:0] mark_next;

  // Tree bits point at the victim: bit 0 picks the pair, bits 1 and 2 the way inside it.
  function [PLRU_W-1:0] plru_touch;
    input [PLRU_W-1:0] bits;
    input [WAY_W-1:0] used_way;
    begin
      plru_touch    = bits;
      plru_touch[0] = !used_way[1];
      if (used_way[1]) begin
        plru_touch[2] = !used_way[0];
      end else begin
        plru_touch[1] = !used_way[0];
      end
    end
  endfunction

  // F1 LOOKUP
  integer              hit_index;
  reg     [  WAYS-1:0] hit_ways;
  reg     [ WAY_W-1:0] hit_way;
  reg     [HALF_W-1:0] hit_data;

  always @* begin
    hit_ways = {WAYS{1'b0}};
    hit_way  = {WAY_W{1'b0}};
    hit_data = {HALF_W{1'b0}};
    for (hit_index = 0; hit_index < WAYS; hit_index = hit_index + 1) begin
      if (f1_valid_ways[hit_index] && (tag_fetch_rdata[hit_index*TAG_W+:TAG_W] == f1_tag)) begin
        hit_ways[hit_index] = 1'b1;
        hit_way = hit_index[WAY_W-1:0];
        hit_data = hit_data | data_rdata[(2*hit_index+f1_half)*HALF_W+:HALF_W];
      end
    end
  end

  wire array_hit = |hit_ways;

  assign resp_valid = f1_active;
  assign resp_hit   = f1_active && (array_hit || lk_fwd);
  assign resp_fwd   = f1_active && !array_hit && lk_fwd;
  assign resp_err   = f1_active && !array_hit && !lk_fwd && lk_err;
  assign resp_data  = array_hit ? hit_data : lk_fwd_data;
  assign resp_set   = f1_set;
  assign resp_way   = hit_way;

  // Victim order: an empty way, then the tree's choice, then any way that no live fill
  // has already claimed in this set.
  function [WAY_W-1:0] pick_victim;
    input [WAYS-1:0] valid_ways;
    input [PLRU_W-1:0] bits;
    input [WAYS-1:0] taken;
    reg [WAYS-1:0] way_open;
    reg [WAYS-1:0] way_empty;
    reg [WAY_W-1:0] plru_way;
    integer victim_index;
    begin
      way_open = ~taken;
      way_empty = way_open & ~valid_ways;
      plru_way = bits[0] ? {1'b1, bits[2]} : {1'b0, bits[1]};
      pick_victim = plru_way;
      if (!way_open[plru_way]) begin
        for (victim_index = WAYS - 1; victim_index >= 0; victim_index = victim_index - 1) begin
          if (way_open[victim_index]) begin
            pick_victim = victim_index[WAY_W-1:0];
          end
        end
      end
      if (|way_empty) begin
        for (victim_index = WAYS - 1; victim_index >= 0; victim_index = victim_index - 1) begin
          if (way_empty[victim_index]) begin
            pick_victim = victim_index[WAY_W-1:0];
          end
        end
      end
    end
  endfunction

  // MISS ALLOCATION
  // A miss allocates only for a request that fetch still holds. Fetch drops the request behind
  // a miss (resp_cancel), and a flush or repair in the F1 cycle squashes its block.
  wire demand_alloc = f1_active && !array_hit && !lk_busy && lk_free && !resp_cancel &&
      !be_flush && !rep_valid;
  wire [WAY_W-1:0] demand_way = pick_victim(f1_valid_ways, f1_plru, lk_way_taken);

  assign err_ack = resp_err;
  assign miss_event = demand_alloc;

  // PREFETCH PROBE RESULT
  // A demand miss takes the one allocation of the cycle, and the candidate is probed again.
  wire [SET_W-1:0] pf_cand_set = pf_cand_line[TAG_LSB-1:SET_LSB];
  wire [TAG_W-1:0] pf_cand_tag = pf_cand_line[PA_W-1:TAG_LSB];
  wire [WAYS-1:0] pf_valid_ways = valid_reg[pf_cand_set*WAYS+:WAYS];
  wire [PLRU_W-1:0] pf_plru = plru_reg[pf_cand_set*PLRU_W+:PLRU_W];
  reg [WAYS-1:0] pf_hit_ways;
  integer pf_index;

  always @* begin
    pf_hit_ways = {WAYS{1'b0}};
    for (pf_index = 0; pf_index < WAYS; pf_index = pf_index + 1) begin
      if (pf_valid_ways[pf_index] && (tag_probe_rdata[pf_index*TAG_W+:TAG_W] == pf_cand_tag)) begin
        pf_hit_ways[pf_index] = 1'b1;
      end
    end
  end

  wire pf_cand_hit = |pf_hit_ways;
  wire pf_alloc = pf_cand_valid && !pf_cand_hit && !pf_held && pf_room && !demand_alloc;
  wire [WAY_W-1:0] pf_way = pick_victim(pf_valid_ways, pf_plru, pf_way_taken);

  assign pf_cand_done = pf_cand_hit || pf_held || pf_alloc;

  assign alloc_valid = demand_alloc || pf_alloc;
  assign alloc_line = demand_alloc ? f1_pa_reg[PA_W-1:SET_LSB] : pf_cand_line;
  assign alloc_half = demand_alloc ? f1_half : pf_cand_half;
  assign alloc_way = demand_alloc ? demand_way : pf_way;
  assign alloc_prefetch = !demand_alloc;

  // valid bit of the chosen way, which the fill unit keeps until it installs
  wire alloc_victim = demand_alloc ? f1_valid_ways[demand_way] : pf_valid_ways[pf_way];

  // USEFUL PREFETCH
  wire f1_mark = mark_reg[{f1_set, hit_way}];

  assign pf_useful_event = f1_active && (array_hit ? f1_mark : (lk_fwd && lk_fwd_fresh));

  // INVALIDATION PROBE
  integer probe_index;
  reg [WAYS-1:0] probe_hits;
  reg [WAY_W-1:0] probe_way;

  always @* begin
    probe_hits = {WAYS{1'b0}};
    probe_way  = {WAY_W{1'b0}};
    for (probe_index = 0; probe_index < WAYS; probe_index = probe_index + 1) begin
      if (probe_valid_reg && probe_ways_reg[probe_index] &&
          (tag_probe_rdata[probe_index*TAG_W+:TAG_W] == probe_tag)) begin
        probe_hits[probe_index] = 1'b1;
        probe_way = probe_index[WAY_W-1:0];
      end
    end
  end

  wire probe_kill = rst_n && (|probe_hits);

  // An install never meets a probe result, because inst_hold keeps it back for that cycle, so
  // the probe register picks the location. Both are meant only with kill_valid.
  assign kill_valid = inst_kill || probe_kill;
  assign kill_set   = probe_valid_reg ? probe_set : inst_set;
  assign kill_way   = probe_valid_reg ? probe_way : inst_way;

  // STATE UPDATE
  integer clear_index;

  always @* begin
    valid_next = valid_reg;
    plru_next  = plru_reg;
    mark_next  = mark_reg;

    if (probe_kill) begin
      for (clear_index = 0; clear_index < WAYS; clear_index = clear_index + 1) begin
        if (probe_hits[clear_index]) begin
          valid_next[probe_set*WAYS+clear_index] = 1'b0;
        end
      end
    end
    if (f1_active && array_hit) begin
      mark_next[{f1_set, hit_way}] = 1'b0;
    end
    if (inst_valid) begin
      valid_next[{inst_set, inst_way}] = 1'b1;
      mark_next[{inst_set, inst_way}]  = inst_fresh;
    end
    if (fencei_fire) begin
      valid_next = {SETS * WAYS{1'b0}};
    end

    if (f1_active && array_hit) begin
      plru_next[f1_set*PLRU_W+:PLRU_W] = plru_touch(f1_plru, hit_way);
    end
    if (inst_valid) begin
      plru_next[inst_set*PLRU_W+:PLRU_W] = plru_touch(plru_next[inst_set*PLRU_W+:PLRU_W], inst_way);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {SETS * WAYS{1'b0}};
      plru_reg  <= {SETS * PLRU_W{1'b0}};
      mark_reg  <= {SETS * WAYS{1'b0}};
    end else begin
      valid_reg <= valid_next;
      plru_reg  <= plru_next;
      mark_reg  <= mark_next;
    end
  end

  // PROBED SET
  // The probe reads the valid bits of its set from the next state of the accepting cycle, which
  // are the bits of the probe cycle, so no set mux sits behind the tag compare on the kill path.
  always @(posedge clk) begin
    if (!rst_n) begin
      probe_ways_reg <= {WAYS{1'b0}};
    end else if (inval_fire) begin
      probe_ways_reg <= valid_next[inval_set*WAYS+:WAYS];
    end
  end

  // FILL BUFFERS
  lfe_icache_fill u_fill (
      .clk               (clk),
      .rst_n             (rst_n),
      .priv              (priv),
      .lk_line           (f1_pa_reg[PA_W-1:SET_LSB]),
      .lk_half           (f1_half),
      .lk_fwd            (lk_fwd),
      .lk_fwd_data       (lk_fwd_data),
      .lk_err            (lk_err),
      .lk_busy           (lk_busy),
      .lk_free           (lk_free),
      .lk_way_taken      (lk_way_taken),
      .lk_fwd_fresh      (lk_fwd_fresh),
      .fwd_take          (f1_active && !array_hit),
      .err_ack           (err_ack),
      .be_flush          (be_flush),
      .pf_line           (pf_cand_line),
      .pf_held           (pf_held),
      .pf_way_taken      (pf_way_taken),
      .pf_room           (pf_room),
      .alloc_valid       (alloc_valid),
      .alloc_line        (alloc_line),
      .alloc_half        (alloc_half),
      .alloc_way         (alloc_way),
      .alloc_prefetch    (alloc_prefetch),
      .alloc_victim      (alloc_victim),
      .fencei_fire       (fencei_fire),
      .inval_fire        (inval_fire),
      .inval_line        (s_inval_addr[PA_W-1:SET_LSB]),
      .probe_kill        (probe_kill),
      .probe_set         (probe_set),
      .probe_hits        (probe_hits),
      .inst_hold         (probe_valid_reg || install_hold),
      .inst_pending      (inst_pending),
      .inst_valid        (inst_valid),
      .inst_line         (inst_line),
      .inst_way          (inst_way),
      .inst_data         (inst_data),
      .inst_fresh        (inst_fresh),
      .inst_kill         (inst_kill),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .pf_issue_event    (pf_issue_event),
      .demand_issue_event(demand_issue_event)
  );

endmodule
