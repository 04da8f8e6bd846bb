// Formal harness for fetch from the first FTQ offer after a flush to the bundle or trace group.
`include "lfe_defs.vh"

module fetch_redirect (
    input wire clk,
    input wire rst_n,

    input wire be_flush,
    input wire rep_valid,
    input wire trace_hold,  // the trace cache is left out, so its install hold is free

    input wire                      fetch_valid,
    input wire [`LFE_FTQ_IDX_W-1:0] fetch_idx,
    input wire [    `LFE_BLK_W-1:0] fetch_blk,
    input wire                      fetch2_valid,
    input wire [`LFE_FTQ_IDX_W-1:0] fetch2_idx,
    input wire [    `LFE_BLK_W-1:0] fetch2_blk,
    input wire                      pair_disable,

    input wire                  bpu_wr_valid,
    input wire                  bpu_wr_ready,
    input wire [`LFE_BLK_W-1:0] bpu_wr_blk,

    input wire                       fence_clear,
    input wire                       tc_disable,
    input wire                       f3_valid,
    input wire [`LFE_UOPQ_CNT_W-1:0] uopq_free,
    input wire                       fb_pop,

    input wire                               tc_rd_ok,
    input wire [`LFE_TC_UOPS*`LFE_TCU_W-1:0] tc_rd_uops,
    input wire                               tc_rdb_ok,
    input wire [`LFE_TC_UOPS*`LFE_TCU_W-1:0] tc_rdb_uops,

    input wire [  `LFE_PRIV_W-1:0] s_ctx_priv,
    input wire [    `LFE_XLEN-1:0] s_ctx_satp,
    input wire                     s_sfence_valid,
    input wire                     s_sfence_addr_valid,
    input wire [    `LFE_VA_W-1:0] s_sfence_addr,
    input wire                     s_sfence_asid_valid,
    input wire [  `LFE_ASID_W-1:0] s_sfence_asid,
    input wire                     m_ptw_req_ready,
    input wire                     s_ptw_resp_valid,
    input wire [    `LFE_XLEN-1:0] s_ptw_resp_pte,
    input wire [   `LFE_LVL_W-1:0] s_ptw_resp_level,
    input wire [`LFE_PTW_ST_W-1:0] s_ptw_resp_status,

    input wire                      pf_valid,
    input wire [`LFE_FTQ_IDX_W-1:0] pf_idx,
    input wire [    `LFE_BLK_W-1:0] pf_blk,
    input wire                      s_fencei_valid,
    input wire                      s_inval_valid,
    input wire [     `LFE_PA_W-1:0] s_inval_addr,

    input wire                       m_axi_arready,
    input wire                       m_axi_rvalid,
    input wire [  `LFE_AXI_ID_W-1:0] m_axi_rid,
    input wire [`LFE_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [                1:0] m_axi_rresp,
    input wire                       m_axi_rlast
);

  localparam integer VA_W = `LFE_VA_W;
  localparam integer LANES = `LFE_LANES;

  // UNIT CONNECTIONS
  wire                              fetch_ready;
  wire                              bpu_wr_take;
  wire                              tlb_lk_valid;
  wire [                  VA_W-1:0] tlb_lk_va;
  wire                              tlb_lk_hit;
  wire                              tlb_lk_fault;
  wire [            `LFE_EXC_W-1:0] tlb_lk_exc;
  wire [             `LFE_PA_W-1:0] tlb_lk_pa;
  wire                              ic_req_valid;
  wire                              ic_req_ready;
  wire [`LFE_PA_W-1:`LFE_WIN_OFF_W] ic_req_pa;
  wire                              ic_resp_valid;
  wire                              ic_resp_hit;
  wire                              ic_resp_err;
  wire                              ic_resp_fwd;
  wire [        `LFE_IC_HALF_W-1:0] ic_resp_data;
  wire [         `LFE_IC_SET_W-1:0] ic_resp_set;
  wire [         `LFE_IC_WAY_W-1:0] ic_resp_way;
  wire                              ic_resp_cancel;
  wire                              kill_valid;
  wire [         `LFE_IC_SET_W-1:0] kill_set;
  wire [         `LFE_IC_WAY_W-1:0] kill_way;
  wire                              tc_rd_valid;
  wire [          `LFE_UOPQ_IN-1:0] trace_pd_valid;
  wire                              fb_valid;
  wire [                  VA_W-1:0] fb_start_pc;
  wire                              fb_cont;
  wire [            `LFE_EXC_W-1:0] fb_exc;
  wire [           `LFE_PRIV_W-1:0] ctx_priv;
  wire                              pf_tlb_valid;
  wire [                  VA_W-1:0] pf_tlb_va;
  wire                              pf_tlb_hit;
  wire [             `LFE_PA_W-1:0] pf_tlb_pa;

  // FETCH SEQUENCER
  lfe_fseq u_fseq (
      .clk             (clk),
      .rst_n           (rst_n),
      .fetch_valid     (fetch_valid),
      .fetch_ready     (fetch_ready),
      .fetch_idx       (fetch_idx),
      .fetch_blk       (fetch_blk),
      .fetch2_valid    (fetch2_valid),
      .fetch2_ready    (),
      .fetch2_idx      (fetch2_idx),
      .fetch2_blk      (fetch2_blk),
      .pair_disable    (pair_disable),
      .bpu_wr_valid    (bpu_wr_valid),
      .bpu_wr_ready    (bpu_wr_ready),
      .bpu_wr_blk      (bpu_wr_blk),
      .bpu_wr_take     (bpu_wr_take),
      .be_flush        (be_flush),
      .rep_valid       (rep_valid),
      .tlb_lk_valid    (tlb_lk_valid),
      .tlb_lk_va       (tlb_lk_va),
      .tlb_lk_hit      (tlb_lk_hit),
      .tlb_lk_fault    (tlb_lk_fault),
      .tlb_lk_exc      (tlb_lk_exc),
      .tlb_lk_pa       (tlb_lk_pa),
      .ic_req_valid    (ic_req_valid),
      .ic_req_ready    (ic_req_ready),
      .ic_req_pa       (ic_req_pa),
      .ic_resp_valid   (ic_resp_valid),
      .ic_resp_hit     (ic_resp_hit),
      .ic_resp_err     (ic_resp_err),
      .ic_resp_fwd     (ic_resp_fwd),
      .ic_resp_data    (ic_resp_data),
      .ic_resp_set     (ic_resp_set),
      .ic_resp_way     (ic_resp_way),
      .ic_resp_cancel  (ic_resp_cancel),
      .kill_valid      (kill_valid),
      .kill_set        (kill_set),
      .kill_way        (kill_way),
      .fence_clear     (fence_clear),
      .tc_disable      (tc_disable),
      .tc_clear        (),
      .f3_valid        (f3_valid),
      .uopq_free       (uopq_free),
      .tc_rd_valid     (tc_rd_valid),
      .tc_rd_set       (),
      .tc_rd_way       (),
      .tc_rd_name      (),
      .tc_rd_mark      (),
      .tc_rd_ok        (tc_rd_ok),
      .tc_rd_uops      (tc_rd_uops),
      .tc_rdb_valid    (),
      .tc_rdb_set      (),
      .tc_rdb_way      (),
      .tc_rdb_name     (),
      .tc_rdb_mark     (),
      .tc_rdb_ok       (tc_rdb_ok),
      .tc_rdb_uops     (tc_rdb_uops),
      .trace_pd_valid  (trace_pd_valid),
      .trace_pd_lane   (),
      .trace2_valid    (),
      .trace2_idx      (),
      .trc_rdr_valid   (),
      .trc_rdr_idx     (),
      .fl_gap          (),
      .fb_valid        (fb_valid),
      .fb_pop          (fb_pop),
      .fb_ftq_idx      (),
      .fb_start_pc     (fb_start_pc),
      .fb_end_hoff     (),
      .fb_taken        (),
      .fb_kind         (),
      .fb_next_pc      (),
      .fb_win_va       (),
      .fb_cont         (fb_cont),
      .fb_last         (),
      .fb_exc          (fb_exc),
      .fb_data         (),
      .fb_src_valid    (),
      .fb_src_set      (),
      .fb_src_way      (),
      .fb_unfit        (),
      .block_event     (),
      .block2_event    (),
      .tc_hit_event    (),
      .tc_hit2_event   (),
      .tc_partial_event(),
      .tc_partial2_event()
  );

  // ITLB
  lfe_itlb u_itlb (
      .clk                (clk),
      .rst_n              (rst_n),
      .lk_valid           (tlb_lk_valid),
      .lk_va              (tlb_lk_va),
      .lk_hit             (tlb_lk_hit),
      .lk_fault           (tlb_lk_fault),
      .lk_exc             (tlb_lk_exc),
      .lk_pa              (tlb_lk_pa),
      .lk_miss_event      (),
      .pf_lk_valid        (pf_tlb_valid),
      .pf_lk_va           (pf_tlb_va),
      .pf_lk_hit          (pf_tlb_hit),
      .pf_lk_pa           (pf_tlb_pa),
      .s_redirect_valid   (be_flush),
      .s_ctx_priv         (s_ctx_priv),
      .s_ctx_satp         (s_ctx_satp),
      .ctx_priv           (ctx_priv),
      .ctx                (),
      .s_sfence_valid     (s_sfence_valid),
      .s_sfence_ready     (),
      .s_sfence_addr_valid(s_sfence_addr_valid),
      .s_sfence_addr      (s_sfence_addr),
      .s_sfence_asid_valid(s_sfence_asid_valid),
      .s_sfence_asid      (s_sfence_asid),
      .m_ptw_req_valid    (),
      .m_ptw_req_ready    (m_ptw_req_ready),
      .m_ptw_req_vpn      (),
      .m_ptw_req_mode     (),
      .m_ptw_req_root_ppn (),
      .m_ptw_req_asid     (),
      .s_ptw_resp_valid   (s_ptw_resp_valid),
      .s_ptw_resp_pte     (s_ptw_resp_pte),
      .s_ptw_resp_level   (s_ptw_resp_level),
      .s_ptw_resp_status  (s_ptw_resp_status),
      .miss_event         ()
  );

  // I-CACHE
  lfe_icache u_icache (
      .clk            (clk),
      .rst_n          (rst_n),
      .be_flush       (be_flush),
      .rep_valid      (rep_valid),
      .trace_hold     (trace_hold),
      .req_valid      (ic_req_valid),
      .req_ready      (ic_req_ready),
      .req_pa         (ic_req_pa),
      .resp_valid     (ic_resp_valid),
      .resp_hit       (ic_resp_hit),
      .resp_err       (ic_resp_err),
      .resp_fwd       (ic_resp_fwd),
      .resp_data      (ic_resp_data),
      .resp_set       (ic_resp_set),
      .resp_way       (ic_resp_way),
      .resp_cancel    (ic_resp_cancel),
      .kill_valid     (kill_valid),
      .kill_set       (kill_set),
      .kill_way       (kill_way),
      .priv           (ctx_priv),
      .pf_valid       (pf_valid),
      .pf_ready       (),
      .pf_idx         (pf_idx),
      .pf_blk         (pf_blk),
      .fetch_take     (fetch_valid & fetch_ready),
      .fetch_idx      (fetch_idx),
      .pf_tlb_valid   (pf_tlb_valid),
      .pf_tlb_va      (pf_tlb_va),
      .pf_tlb_hit     (pf_tlb_hit),
      .pf_tlb_pa      (pf_tlb_pa),
      .s_fencei_valid (s_fencei_valid),
      .s_fencei_ready (),
      .s_inval_valid  (s_inval_valid),
      .s_inval_ready  (),
      .s_inval_addr   (s_inval_addr),
      .m_axi_arvalid  (),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (),
      .m_axi_araddr   (),
      .m_axi_arlen    (),
      .m_axi_arsize   (),
      .m_axi_arburst  (),
      .m_axi_arcache  (),
      .m_axi_arprot   (),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .miss_event     (),
      .access_event   (),
      .pf_issue_event (),
      .demand_issue_event (),
      .pf_useful_event()
  );

  // INPUT RULES
  // The start state is free, so a flush in the first cycle stands for one in any reachable state.
  wire flush = be_flush || rep_valid;

  always @* begin
    assume (rst_n);
  end

  // FIRST BLOCK AFTER A FLUSH
  // Until fetch takes a block, predecode and the queue are empty and rename is ready, so F3
  // holds nothing and every entry of the queue is free.
  reg fresh_reg;  // no block taken since the last flush

  initial fresh_reg = 1'b0;

  always @(posedge clk) begin
    if (flush) fresh_reg <= 1'b1;
    else if ((fetch_valid && fetch_ready) || bpu_wr_take) fresh_reg <= 1'b0;
  end

  always @* begin
    if (fresh_reg) assume (!f3_valid && uopq_free == `LFE_UOPQ_DEPTH);
  end

  wire window_first = fresh_reg && !flush && fetch_valid && !fetch_blk[`LFE_BLK_TRACE_BIT];
  wire trace_first = fresh_reg && !flush && tc_rd_valid;
  wire trace_offer = fresh_reg && !flush && (fetch_valid ? fetch_blk[`LFE_BLK_TRACE_BIT] :
      bpu_wr_valid && bpu_wr_ready && bpu_wr_blk[`LFE_BLK_TRACE_BIT]);

  // TRACE LENGTH
  wire [`LFE_BLK_W-1:0] offered_blk = fetch_valid ? fetch_blk : bpu_wr_blk;
  wire [`LFE_TC_LEN_W-1:0] offered_len = offered_blk[`LFE_BLK_TLEN_LSB+:`LFE_TC_LEN_W];

  always @* begin
    if (trace_offer) assume (offered_len != 0 && offered_len <= `LFE_TC_UOPS);
  end

  // WINDOW BLOCK
  reg f1_reg;  // the first window block is in F1
  reg f2_reg;
  reg [VA_W-1:0] start_reg;

  initial f1_reg = 1'b0;
  initial f2_reg = 1'b0;

  always @(posedge clk) begin
    f1_reg <= window_first && fetch_ready;
    f2_reg <= f1_reg;
    if (window_first) start_reg <= fetch_blk[`LFE_BLK_START_LSB+:VA_W];
  end

  // The FTQ offers a restart's block in the third cycle after its repair (ftq_order and
  // npc_redirect), and the FTQ repairs a back-end redirect in the cycle after it, so the first
  // window comes three or four cycles after the last flush or repair.
  reg [2:0] since_flush_reg;

  initial since_flush_reg = 3'd0;

  always @(posedge clk) begin
    if (flush) since_flush_reg <= 3'd1;
    else if (since_flush_reg != 3'd0 && since_flush_reg != 3'd7)
      since_flush_reg <= since_flush_reg + 3'd1;
  end

  always @* begin
    if (window_first) assume (since_flush_reg == 3'd3 || since_flush_reg == 3'd4);
  end

  // The ITLB holds the translation and the I-cache the window, and no redirect follows.
  always @* begin
    if (window_first) assume (tlb_lk_hit);
  end

  always @* begin
    if (f1_reg) assume (u_icache.array_hit && !flush);
  end

  always @* begin
    if (f2_reg) assume (!flush);
  end

  // TRACE BLOCK
  reg trace_r1_reg;  // the first trace block was read in the last cycle

  initial trace_r1_reg = 1'b0;

  always @(posedge clk) begin
    trace_r1_reg <= trace_first;
  end

  // The trace cache still holds the line, and no redirect follows.
  always @* begin
    if (trace_r1_reg) assume (tc_rd_ok && !flush);
  end

  // PROPERTIES
  // F0 takes the block and sends its request in the cycle the FTQ offers it.
  always @* begin
    if (window_first) assert (fetch_ready && ic_req_valid && ic_req_ready);
  end

  // F1 pushes the first window into the fetch buffer, and predecode sees it in F2.
  always @* begin
    if (f2_reg)
      assert (fb_valid && fb_start_pc == start_reg && !fb_cont && fb_exc == `LFE_EXC_NONE);
  end

  // A trace block is read in the cycle it is offered.
  always @* begin
    if (trace_offer) assert (tc_rd_valid);
  end

  // Its micro-ops go to the trace decoder in the next cycle.
  always @* begin
    if (trace_r1_reg) assert (trace_pd_valid[0]);
  end

endmodule
