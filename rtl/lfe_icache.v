// 64 KB four-way instruction cache with fill buffers, L2 invalidation and fence.i.
`include "lfe_defs.vh"

module lfe_icache (
    input wire clk,
    input wire rst_n,
    input wire be_flush,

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

    // kill broadcast
    output wire                     kill_valid,
    output wire [`LFE_IC_SET_W-1:0] kill_set,
    output wire [`LFE_IC_WAY_W-1:0] kill_way,

    input wire [`LFE_PRIV_W-1:0] priv,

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

    output wire miss_event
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
  wire                  alloc_valid;
  reg  [     WAY_W-1:0] alloc_way;
  wire                  err_ack;
  wire                  inst_pending;
  wire                  inst_valid;
  wire [PA_W-1:SET_LSB] inst_line;
  wire [     WAY_W-1:0] inst_way;
  wire [  2*HALF_W-1:0] inst_data;
  wire [     SET_W-1:0] inst_set = inst_line[TAG_LSB-1:SET_LSB];
  wire [     TAG_W-1:0] inst_tag = inst_line[PA_W-1:TAG_LSB];

  // HANDSHAKES
  wire                  req_fire = req_valid && req_ready;
  wire                  fencei_fire = s_fencei_valid && s_fencei_ready;
  wire                  inval_fire = s_inval_valid && s_inval_ready;

  assign req_ready = rst_n && !inst_valid;
  assign s_fencei_ready = rst_n && !inst_valid;

  // A completed fill blocks new invalidations until it is installed. Otherwise a stream of
  // invalidations would hold every install back, since an install waits for the probe ahead of
  // it to finish and free the kill broadcast.
  assign s_inval_ready = rst_n && !inst_pending;

  wire [      SET_W-1:0] req_set = req_pa[TAG_LSB-1:SET_LSB];
  wire                   req_half = req_pa[HALF_BIT];
  wire [      SET_W-1:0] inval_set = s_inval_addr[TAG_LSB-1:SET_LSB];

  // PIPELINE REGISTERS
  reg                    f1_valid_reg;
  reg  [PA_W-1:HALF_BIT] f1_pa_reg;
  reg                    probe_valid_reg;
  reg  [ PA_W-1:SET_LSB] probe_line_reg;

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

  wire                     f1_active = rst_n && f1_valid_reg;
  wire [        SET_W-1:0] f1_set = f1_pa_reg[TAG_LSB-1:SET_LSB];
  wire [        TAG_W-1:0] f1_tag = f1_pa_reg[PA_W-1:TAG_LSB];
  wire                     f1_half = f1_pa_reg[HALF_BIT];
  wire [        SET_W-1:0] probe_set = probe_line_reg[TAG_LSB-1:SET_LSB];
  wire [        TAG_W-1:0] probe_tag = probe_line_reg[PA_W-1:TAG_LSB];

  // TAG AND DATA MACROS
  wire [        SET_W-1:0] macro_set = inst_valid ? inst_set : req_set;
  wire [        SET_W-1:0] probe_macro_set = inst_valid ? inst_set : inval_set;
  wire [   WAYS*TAG_W-1:0] tag_fetch_rdata;
  wire [   WAYS*TAG_W-1:0] tag_probe_rdata;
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
          .ce   (inval_fire || inst_here),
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
  wire [       WAYS-1:0] probe_valid_ways = valid_reg[probe_set*WAYS+:WAYS];
  wire [     PLRU_W-1:0] f1_plru = plru_reg[f1_set*PLRU_W+:PLRU_W];
  wire                   victim_valid = valid_reg[{inst_set, inst_way}];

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
  assign resp_hit = f1_active && (array_hit || lk_fwd);
  assign resp_fwd = f1_active && !array_hit && lk_fwd;
  assign resp_err = f1_active && !array_hit && !lk_fwd && lk_err;
  assign resp_data = array_hit ? hit_data : lk_fwd_data;
  assign resp_set = f1_set;
  assign resp_way = hit_way;

  // MISS ALLOCATION
  assign alloc_valid = f1_active && !array_hit && !lk_busy && lk_free;
  assign err_ack = resp_err;
  assign miss_event = alloc_valid;

  // Victim order: an empty way, then the tree's choice, then any way that no live fill
  // has already claimed in this set.
  wire [WAYS-1:0] way_open = ~lk_way_taken;
  wire [WAYS-1:0] way_empty = way_open & ~f1_valid_ways;
  wire [WAY_W-1:0] plru_way = f1_plru[0] ? {1'b1, f1_plru[2]} : {1'b0, f1_plru[1]};
  integer victim_index;

  always @* begin
    victim_index = 0;
    alloc_way = plru_way;
    if (!way_open[plru_way]) begin
      for (victim_index = WAYS - 1; victim_index >= 0; victim_index = victim_index - 1) begin
        if (way_open[victim_index]) begin
          alloc_way = victim_index[WAY_W-1:0];
        end
      end
    end
    if (|way_empty) begin
      for (victim_index = WAYS - 1; victim_index >= 0; victim_index = victim_index - 1) begin
        if (way_empty[victim_index]) begin
          alloc_way = victim_index[WAY_W-1:0];
        end
      end
    end
  end

  // INVALIDATION PROBE
  integer probe_index;
  reg [WAYS-1:0] probe_hits;
  reg [WAY_W-1:0] probe_way;

  always @* begin
    probe_hits = {WAYS{1'b0}};
    probe_way  = {WAY_W{1'b0}};
    for (probe_index = 0; probe_index < WAYS; probe_index = probe_index + 1) begin
      if (probe_valid_reg && probe_valid_ways[probe_index] &&
          (tag_probe_rdata[probe_index*TAG_W+:TAG_W] == probe_tag)) begin
        probe_hits[probe_index] = 1'b1;
        probe_way = probe_index[WAY_W-1:0];
      end
    end
  end

  wire probe_kill = rst_n && (|probe_hits);
  wire install_kill = inst_valid && victim_valid;

  // An install never meets a probe result, because inst_hold keeps it back for that cycle.
  assign kill_valid = install_kill || probe_kill;
  assign kill_set   = inst_valid ? inst_set : probe_set;
  assign kill_way   = inst_valid ? inst_way : probe_way;

  // STATE UPDATE
  integer clear_index;

  always @* begin
    valid_next = valid_reg;
    plru_next  = plru_reg;

    if (probe_kill) begin
      for (clear_index = 0; clear_index < WAYS; clear_index = clear_index + 1) begin
        if (probe_hits[clear_index]) begin
          valid_next[probe_set*WAYS+clear_index] = 1'b0;
        end
      end
    end
    if (inst_valid) begin
      valid_next[{inst_set, inst_way}] = 1'b1;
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
    end else begin
      valid_reg <= valid_next;
      plru_reg  <= plru_next;
    end
  end

  // FILL BUFFERS
  lfe_icache_fill u_fill (
      .clk          (clk),
      .rst_n        (rst_n),
      .priv         (priv),
      .lk_line      (f1_pa_reg[PA_W-1:SET_LSB]),
      .lk_half      (f1_half),
      .lk_fwd       (lk_fwd),
      .lk_fwd_data  (lk_fwd_data),
      .lk_err       (lk_err),
      .lk_busy      (lk_busy),
      .lk_free      (lk_free),
      .lk_way_taken (lk_way_taken),
      .alloc_valid  (alloc_valid),
      .alloc_way    (alloc_way),
      .err_ack      (err_ack),
      .be_flush     (be_flush),
      .fencei_fire  (fencei_fire),
      .inval_fire   (inval_fire),
      .inval_line   (s_inval_addr[PA_W-1:SET_LSB]),
      .inst_hold    (probe_valid_reg),
      .inst_pending (inst_pending),
      .inst_valid   (inst_valid),
      .inst_line    (inst_line),
      .inst_way     (inst_way),
      .inst_data    (inst_data),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

endmodule
