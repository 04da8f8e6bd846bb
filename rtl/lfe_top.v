// Larawag-IFU instruction fetch unit, one hart.
`include "lfe_defs.vh"

module lfe_top (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire [                 `LFE_HART_ID_W-1:0] hart_id,

    // redirect
    input  wire                                      s_redirect_valid,
    input  wire [                `LFE_RDR_KIND_W-1:0] s_redirect_kind,
    input  wire                                      s_redirect_ftq_valid,
    input  wire [                 `LFE_FTQ_IDX_W-1:0] s_redirect_ftq_idx,
    input  wire [                    `LFE_SLOT_W-1:0] s_redirect_slot,
    input  wire [                      `LFE_VA_W-1:0] s_redirect_pc,
    input  wire                                      s_redirect_rvc,
    input  wire [                    `LFE_XFER_W-1:0] s_redirect_xfer,
    input  wire                                      s_redirect_taken,
    input  wire [                      `LFE_VA_W-1:0] s_redirect_target,

    // commit
    input  wire                                      s_commit_valid,
    input  wire [                 `LFE_FTQ_IDX_W-1:0] s_commit_ftq_idx,
    input  wire                                      s_commit_second,

    // context
    input  wire [                    `LFE_PRIV_W-1:0] s_ctx_priv,
    input  wire [                    `LFE_XLEN-1:0]   s_ctx_satp,

    // fence.i
    input  wire                                      s_fencei_valid,
    output wire                                      s_fencei_ready,

    // sfence.vma
    input  wire                                      s_sfence_valid,
    output wire                                      s_sfence_ready,
    input  wire                                      s_sfence_addr_valid,
    input  wire [                      `LFE_VA_W-1:0] s_sfence_addr,
    input  wire                                      s_sfence_asid_valid,
    input  wire [                    `LFE_ASID_W-1:0] s_sfence_asid,

    // AXI4 read master
    output wire                                      m_axi_arvalid,
    input  wire                                      m_axi_arready,
    output wire [                  `LFE_AXI_ID_W-1:0] m_axi_arid,
    output wire [                      `LFE_PA_W-1:0] m_axi_araddr,
    output wire [                 `LFE_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [                                2:0] m_axi_arsize,
    output wire [                                1:0] m_axi_arburst,
    output wire [                                3:0] m_axi_arcache,
    output wire [                                2:0] m_axi_arprot,
    input  wire                                      m_axi_rvalid,
    output wire                                      m_axi_rready,
    input  wire [                  `LFE_AXI_ID_W-1:0] m_axi_rid,
    input  wire [                `LFE_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                                1:0] m_axi_rresp,
    input  wire                                      m_axi_rlast,

    // L2 invalidate
    input  wire                                      s_inval_valid,
    output wire                                      s_inval_ready,
    input  wire [                      `LFE_PA_W-1:0] s_inval_addr,

    // page walker
    output wire                                      m_ptw_req_valid,
    input  wire                                      m_ptw_req_ready,
    output wire [                     `LFE_VPN_W-1:0] m_ptw_req_vpn,
    output wire [                `LFE_SATP_MODE_W-1:0] m_ptw_req_mode,
    output wire [                     `LFE_PPN_W-1:0] m_ptw_req_root_ppn,
    output wire [                    `LFE_ASID_W-1:0] m_ptw_req_asid,
    input  wire                                      s_ptw_resp_valid,
    input  wire [                      `LFE_XLEN-1:0] s_ptw_resp_pte,
    input  wire [                     `LFE_LVL_W-1:0] s_ptw_resp_level,
    input  wire [                  `LFE_PTW_ST_W-1:0] s_ptw_resp_status,

    // micro-ops to rename
    output wire [                      `LFE_LANES-1:0] m_uop_valid,
    input  wire                                      m_uop_ready,
    output wire [         `LFE_LANES*`LFE_VA_W-1:0]   m_uop_pc,
    output wire [     `LFE_LANES*`LFE_FTQ_IDX_W-1:0]  m_uop_ftq_idx,
    output wire [        `LFE_LANES*`LFE_SLOT_W-1:0]  m_uop_slot,
    output wire [       `LFE_LANES*`LFE_INSTR_W-1:0]  m_uop_instr,
    output wire [                      `LFE_LANES-1:0] m_uop_rvc,
    output wire [                      `LFE_LANES-1:0] m_uop_pred_taken,
    output wire [         `LFE_LANES*`LFE_VA_W-1:0]   m_uop_pred_target,
    output wire [         `LFE_LANES*`LFE_EXC_W-1:0]  m_uop_exc,
    output wire [                      `LFE_LANES-1:0] m_uop_exc_upper,
    output wire [          `LFE_LANES*`LFE_FU_W-1:0]  m_uop_fu,
    output wire [        `LFE_LANES*`LFE_REGN_W-1:0]  m_uop_rd,
    output wire [        `LFE_LANES*`LFE_REGN_W-1:0]  m_uop_rs1,
    output wire [        `LFE_LANES*`LFE_REGN_W-1:0]  m_uop_rs2,
    output wire [        `LFE_LANES*`LFE_REGN_W-1:0]  m_uop_rs3,
    output wire [                    `LFE_LANES*4-1:0] m_uop_reg_valid,
    output wire [                    `LFE_LANES*4-1:0] m_uop_reg_fp,
    output wire [         `LFE_LANES*`LFE_IMM_W-1:0]  m_uop_imm,
    output wire [        `LFE_LANES*`LFE_XFER_W-1:0]  m_uop_xfer,

    // registers
    input  wire                                      s_reg_valid,
    output wire                                      s_reg_ready,
    input  wire                                      s_reg_write,
    input  wire [                 `LFE_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [                      `LFE_XLEN-1:0] s_reg_wdata,
    output wire                                      m_reg_rvalid,
    output wire [                      `LFE_XLEN-1:0] m_reg_rdata
);

  // INTERNAL NETS
  wire                                  be_flush;

  wire                                  ftq_wr_valid;
  wire                                  ftq_wr_ready;
  wire [                `LFE_BLK_W-1:0] ftq_wr_blk;
  wire                                  ftq_wr2_valid;
  wire                                  ftq_wr2_ready;
  wire [                `LFE_BLK_W-1:0] ftq_wr2_blk;
  wire [                 `LFE_VA_W-1:0] ftq_wr2_fall;

  wire                                  fetch_valid;
  wire                                  fetch_ready;
  wire [            `LFE_FTQ_IDX_W-1:0] fetch_idx;
  wire [                `LFE_BLK_W-1:0] fetch_blk;
  wire                                  fetch2_valid;
  wire                                  fetch2_ready;
  wire [            `LFE_FTQ_IDX_W-1:0] fetch2_idx;
  wire [                `LFE_BLK_W-1:0] fetch2_blk;

  wire                                  pf_valid;
  wire [            `LFE_FTQ_IDX_W-1:0] pf_idx;
  wire [                `LFE_BLK_W-1:0] pf_blk;
  wire                                  pf_ready;
  wire                                  pf_tlb_valid;
  wire [                 `LFE_VA_W-1:0] pf_tlb_va;
  wire                                  pf_tlb_hit;
  wire [                 `LFE_PA_W-1:0] pf_tlb_pa;
  wire                                  ic_access_event;
  wire                                  pf_issue_event;
  wire                                  pf_useful_event;
  wire                                  itlb_lk_miss_event;

  wire                                  rep_valid;
  wire                                  rep_none;
  wire [                 `LFE_VA_W-1:0] rep_target;
  wire                                  rep_train;
  wire [                `LFE_BLK_W-1:0] rep_blk;
  wire [           `LFE_GHIST_PTR_W-1:0] rep_hist_ptr;
  wire                                  rep_snap_valid;
  wire [           `LFE_BLK_HCNT_W-1:0] rep_hist_cnt;
  wire [          `LFE_BLK_HBITS_W-1:0] rep_hist_bits;
  wire [                           1:0] rep_ras_op;
  wire [                 `LFE_VA_W-1:0] rep_ras_addr;
  wire                                  rep_tc_suppress;
  wire [                 `LFE_VA_W-1:0] ftq_wr_fall;
  wire [                 `LFE_VA_W-1:0] trn_fall;
  wire                                  override_event;

  wire                                  trn_valid;
  wire [                `LFE_BLK_W-1:0] trn_blk;
  wire                                  trn2_valid;
  wire [                `LFE_BLK_W-1:0] trn2_blk;
  wire [                 `LFE_VA_W-1:0] trn2_fall;

  wire                                  dec_rdr_valid;
  wire [            `LFE_FTQ_IDX_W-1:0] dec_rdr_idx;
  wire [               `LFE_SLOT_W-1:0] dec_rdr_slot;
  wire                                  dec_rdr_at;
  wire [                 `LFE_VA_W-1:0] dec_rdr_pc;
  wire [                 `LFE_VA_W-1:0] dec_rdr_target;
  wire [               `LFE_HOFF_W-1:0] dec_rdr_end_hoff;
  wire                                  dec_rdr_taken;
  wire [               `LFE_XFER_W-1:0] dec_rdr_kind;

  wire                                  tlb_lk_valid;
  wire [                 `LFE_VA_W-1:0] tlb_lk_va;
  wire                                  tlb_lk_hit;
  wire                                  tlb_lk_fault;
  wire [                `LFE_EXC_W-1:0] tlb_lk_exc;
  wire [                 `LFE_PA_W-1:0] tlb_lk_pa;
  wire [               `LFE_PRIV_W-1:0] ctx_priv;

  wire                                  ic_req_valid;
  wire                                  ic_req_ready;
  wire [     `LFE_PA_W-1:`LFE_WIN_OFF_W] ic_req_pa;
  wire                                  ic_resp_valid;
  wire                                  ic_resp_hit;
  wire                                  ic_resp_err;
  wire                                  ic_resp_fwd;
  wire [           `LFE_IC_HALF_W-1:0] ic_resp_data;
  wire [            `LFE_IC_SET_W-1:0] ic_resp_set;
  wire [            `LFE_IC_WAY_W-1:0] ic_resp_way;
  wire                                  ic_resp_cancel;
  wire                                  kill_valid;
  wire [            `LFE_IC_SET_W-1:0] kill_set;
  wire [            `LFE_IC_WAY_W-1:0] kill_way;

  wire                                  fb_valid;
  wire                                  fb_pop;
  wire [            `LFE_FTQ_IDX_W-1:0] fb_ftq_idx;
  wire [                 `LFE_VA_W-1:0] fb_start_pc;
  wire [               `LFE_HOFF_W-1:0] fb_end_hoff;
  wire                                  fb_taken;
  wire [               `LFE_XFER_W-1:0] fb_kind;
  wire [                 `LFE_VA_W-1:0] fb_next_pc;
  wire [                 `LFE_VA_W-1:0] fb_win_va;
  wire                                  fb_cont;
  wire                                  fb_last;
  wire [                `LFE_EXC_W-1:0] fb_exc;
  wire [           `LFE_IC_HALF_W-1:0] fb_data;
  wire                                  fb_src_valid;
  wire [            `LFE_IC_SET_W-1:0] fb_src_set;
  wire [            `LFE_IC_WAY_W-1:0] fb_src_way;
  wire                                  fb_unfit;

  wire [               `LFE_LANES-1:0] pd_valid;
  wire [    `LFE_LANES*`LFE_PDI_W-1:0] pd_lane;
  wire                                  pd_src_valid;
  wire [            `LFE_IC_SET_W-1:0] pd_src_set;
  wire [            `LFE_IC_WAY_W-1:0] pd_src_way;
  wire                                  pd_unfit;

  wire [               `LFE_LANES-1:0] uop_valid;
  wire [    `LFE_LANES*`LFE_UOP_W-1:0] uop_lane;
  wire [           `LFE_UOPQ_CNT_W-1:0] uopq_free;
  wire [    `LFE_LANES*`LFE_UOP_W-1:0] m_uop_lane;

  wire [            `LFE_CTX_W-1:0] ctx;
  wire                                  fence_clear;
  wire                                  tc_clear;

  // trace delivery
  wire                                  bpu_wr_take;
  wire                                  tc_rd_valid;
  wire [          `LFE_TC_SET_W-1:0] tc_rd_set;
  wire [          `LFE_TC_WAY_W-1:0] tc_rd_way;
  wire [         `LFE_TC_NAME_W-1:0] tc_rd_name;
  wire                                  tc_rd_mark;
  wire                                  tc_rd_ok;
  wire [`LFE_TC_UOPS*`LFE_TCU_W-1:0] tc_rd_uops;
  wire                                  tc_rdb_valid;
  wire [          `LFE_TC_SET_W-1:0] tc_rdb_set;
  wire [          `LFE_TC_WAY_W-1:0] tc_rdb_way;
  wire [         `LFE_TC_NAME_W-1:0] tc_rdb_name;
  wire                                  tc_rdb_mark;
  wire                                  tc_rdb_ok;
  wire [`LFE_TC_UOPS*`LFE_TCU_W-1:0] tc_rdb_uops;
  wire [          `LFE_TC_LINES-1:0] tc_chg_vec;
  wire                                  trc_rdr_valid;
  wire [            `LFE_FTQ_IDX_W-1:0] trc_rdr_idx;
  wire [             `LFE_UOPQ_IN-1:0] trace_pd_valid;
  wire [  `LFE_UOPQ_IN*`LFE_PDI_W-1:0] trace_pd_lane;
  wire [             `LFE_UOPQ_IN-1:0] trace_uop_valid;
  wire [  `LFE_UOPQ_IN*`LFE_UOP_W-1:0] trace_uop_lane;
  wire                                  trace2_valid;
  wire [            `LFE_FTQ_IDX_W-1:0] trace2_idx;
  wire                                  fl_gap;
  wire [            `LFE_FTQ_IDX_W-1:0] rep_idx;
  wire [               `LFE_SLOT_W-1:0] rep_slot;
  wire                                  rep_at;

  // trace lookup (P0 and P1) and trace fill
  wire                                  tc_lk_valid;
  wire                                  tc_lk_prio;
  wire [                 `LFE_VA_W-1:0] tc_lk_pc;
  wire                                  tc_lk_ready;
  wire                                  tc_adv;
  wire [           `LFE_TAGE_SLOTS-1:0] tc_pred;
  wire                                  tc_hit;
  wire                                  tc_partial;
  wire [             `LFE_TC_WAY_W-1:0] tc_way;
  wire [             `LFE_TC_SET_W-1:0] tc_set;
  wire [             `LFE_TC_LEN_W-1:0] tc_len;
  wire [            `LFE_TC_PATH_W-1:0] tc_path;
  wire [    `LFE_XRECS*`LFE_XREC_W-1:0] tc_xrec;
  wire [      `LFE_XRECS*`LFE_VA_W-1:0] tc_xret;
  wire [               `LFE_XFER_W-1:0] tc_exit_kind;
  wire                                  tc_exit_taken;
  wire [                 `LFE_VA_W-1:0] tc_exit_next;
  wire [                 `LFE_VA_W-1:0] tc_exit_fall;
  wire [                           3:0] tc_exit_end;
  wire                                  tc_lkb_valid;
  wire [                 `LFE_VA_W-1:0] tc_lkb_pc;
  wire                                  tc_advb;
  wire [           `LFE_TAGE_SLOTS-1:0] tc_p1b_pred;
  wire                                  tc_p1b_hit;
  wire                                  tc_p1b_partial;
  wire [             `LFE_TC_WAY_W-1:0] tc_p1b_way;
  wire [             `LFE_TC_SET_W-1:0] tc_p1b_set;
  wire [             `LFE_TC_LEN_W-1:0] tc_p1b_len;
  wire [            `LFE_TC_PATH_W-1:0] tc_p1b_path;
  wire [    `LFE_XRECS*`LFE_XREC_W-1:0] tc_p1b_xrec;
  wire [      `LFE_XRECS*`LFE_VA_W-1:0] tc_p1b_xret;
  wire [               `LFE_XFER_W-1:0] tc_p1b_exit_kind;
  wire                                  tc_p1b_exit_taken;
  wire [                 `LFE_VA_W-1:0] tc_p1b_exit_next;
  wire [                 `LFE_VA_W-1:0] tc_p1b_exit_fall;
  wire [                           3:0] tc_p1b_exit_end;
  wire                                  tc_wr_valid;
  wire                                  tc_wr_ready;
  wire [                `LFE_TFL_W-1:0] tc_wr_line;
  wire                                  tc_wr_abort;
  wire                                  tc_sel_hold;
  wire                                  tc_fill_event;
  wire                                  tc_kill_event;
  wire                                  tc_drop_event;

  wire                                  tc_disable;
  wire                                  pair_disable_bit;
  wire                                  pair_disable;
  wire                                  block_event;
  wire                                  block2_event;
  wire                                  tc_hit2_event;
  wire                                  tc_partial2_event;
  wire                                  pair_event;
  wire                                  p1b_override_event;
  wire                                  lk_conflict_event;
  wire                                  rd_conflict_event;
  wire [                           3:0] uop_count;
  wire                                  ic_miss_event;
  wire                                  itlb_miss_event;
  wire                                  tc_hit_event;
  wire                                  tc_partial_event;

  assign be_flush = s_redirect_valid;

  // Only trace blocks pair, so the chicken bit turns pairs off too.
  assign pair_disable = pair_disable_bit | tc_disable;

  assign fence_clear = (s_fencei_valid & s_fencei_ready) | (s_sfence_valid & s_sfence_ready);

  // PREDICTION
  lfe_npc u_npc (
      .clk            (clk),
      .rst_n          (rst_n),
      .pair_disable   (pair_disable),
      .rep_valid      (rep_valid),
      .rep_none       (rep_none),
      .rep_snap_valid (rep_snap_valid),
      .rep_target     (rep_target),
      .rep_train      (rep_train),
      .rep_blk        (rep_blk),
      .rep_hist_ptr   (rep_hist_ptr),
      .rep_hist_cnt   (rep_hist_cnt),
      .rep_hist_bits  (rep_hist_bits),
      .rep_ras_op     (rep_ras_op),
      .rep_ras_addr   (rep_ras_addr),
      .rep_tc_suppress(rep_tc_suppress),
      .ftq_wr_valid   (ftq_wr_valid),
      .ftq_wr_ready   (ftq_wr_ready),
      .ftq_wr_blk     (ftq_wr_blk),
      .ftq_wr_fall    (ftq_wr_fall),
      .ftq_wr2_valid  (ftq_wr2_valid),
      .ftq_wr2_ready  (ftq_wr2_ready),
      .ftq_wr2_blk    (ftq_wr2_blk),
      .ftq_wr2_fall   (ftq_wr2_fall),
      .trn_valid      (trn_valid),
      .trn_blk        (trn_blk),
      .trn_fall       (trn_fall),
      .trn2_valid     (trn2_valid),
      .trn2_blk       (trn2_blk),
      .trn2_fall      (trn2_fall),
      .tc_lk_valid    (tc_lk_valid),
      .tc_lk_prio     (tc_lk_prio),
      .tc_lk_pc       (tc_lk_pc),
      .tc_lk_ready    (tc_lk_ready),
      .tc_adv         (tc_adv),
      .tc_pred        (tc_pred),
      .tc_hit         (tc_hit),
      .tc_partial     (tc_partial),
      .tc_way         (tc_way),
      .tc_set         (tc_set),
      .tc_len         (tc_len),
      .tc_path        (tc_path),
      .tc_xrec        (tc_xrec),
      .tc_xret        (tc_xret),
      .tc_exit_kind   (tc_exit_kind),
      .tc_exit_taken  (tc_exit_taken),
      .tc_exit_next   (tc_exit_next),
      .tc_exit_fall   (tc_exit_fall),
      .tc_exit_end    (tc_exit_end),
      .tc_lkb_valid   (tc_lkb_valid),
      .tc_lkb_pc      (tc_lkb_pc),
      .tc_advb        (tc_advb),
      .tc_p1b_pred    (tc_p1b_pred),
      .tc_p1b_hit     (tc_p1b_hit),
      .tc_p1b_partial (tc_p1b_partial),
      .tc_p1b_way     (tc_p1b_way),
      .tc_p1b_set     (tc_p1b_set),
      .tc_p1b_len     (tc_p1b_len),
      .tc_p1b_path    (tc_p1b_path),
      .tc_p1b_xrec    (tc_p1b_xrec),
      .tc_p1b_xret    (tc_p1b_xret),
      .tc_p1b_exit_kind (tc_p1b_exit_kind),
      .tc_p1b_exit_taken(tc_p1b_exit_taken),
      .tc_p1b_exit_next (tc_p1b_exit_next),
      .tc_p1b_exit_fall (tc_p1b_exit_fall),
      .tc_p1b_exit_end  (tc_p1b_exit_end),
      .override_event (override_event),
      .pair_event     (pair_event),
      .p1b_override_event(p1b_override_event),
      .lk_conflict_event(lk_conflict_event)
  );

  lfe_ftq u_ftq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_redirect_valid    (s_redirect_valid),
      .s_redirect_kind     (s_redirect_kind),
      .s_redirect_ftq_valid(s_redirect_ftq_valid),
      .s_redirect_ftq_idx  (s_redirect_ftq_idx),
      .s_redirect_slot     (s_redirect_slot),
      .s_redirect_pc       (s_redirect_pc),
      .s_redirect_rvc      (s_redirect_rvc),
      .s_redirect_xfer     (s_redirect_xfer),
      .s_redirect_taken    (s_redirect_taken),
      .s_redirect_target   (s_redirect_target),
      .s_commit_valid      (s_commit_valid),
      .s_commit_ftq_idx    (s_commit_ftq_idx),
      .s_commit_second     (s_commit_second),
      .bpu_wr_valid        (ftq_wr_valid),
      .bpu_wr_ready        (ftq_wr_ready),
      .bpu_wr_blk          (ftq_wr_blk),
      .bpu_wr_fall         (ftq_wr_fall),
      .bpu_wr_take         (bpu_wr_take),
      .bpu_wr2_valid       (ftq_wr2_valid),
      .bpu_wr2_ready       (ftq_wr2_ready),
      .bpu_wr2_blk         (ftq_wr2_blk),
      .bpu_wr2_fall        (ftq_wr2_fall),
      .fetch_valid         (fetch_valid),
      .fetch_ready         (fetch_ready),
      .fetch_idx           (fetch_idx),
      .fetch_blk           (fetch_blk),
      .fetch2_valid        (fetch2_valid),
      .fetch2_ready        (fetch2_ready),
      .fetch2_idx          (fetch2_idx),
      .fetch2_blk          (fetch2_blk),
      .pf_valid            (pf_valid),
      .pf_ready            (pf_ready),
      .pf_idx              (pf_idx),
      .pf_blk              (pf_blk),
      .dec_rdr_valid       (dec_rdr_valid),
      .dec_rdr_idx         (dec_rdr_idx),
      .dec_rdr_slot        (dec_rdr_slot),
      .dec_rdr_at          (dec_rdr_at),
      .dec_rdr_pc          (dec_rdr_pc),
      .dec_rdr_target      (dec_rdr_target),
      .dec_rdr_end_hoff    (dec_rdr_end_hoff),
      .dec_rdr_taken       (dec_rdr_taken),
      .dec_rdr_kind        (dec_rdr_kind),
      .trc_rdr_valid       (trc_rdr_valid),
      .trc_rdr_idx         (trc_rdr_idx),
      .tc_chg_vec          (tc_chg_vec),
      .rep_idx             (rep_idx),
      .rep_slot            (rep_slot),
      .rep_at              (rep_at),
      .rep_valid           (rep_valid),
      .rep_none            (rep_none),
      .rep_snap_valid      (rep_snap_valid),
      .rep_target          (rep_target),
      .rep_train           (rep_train),
      .rep_blk             (rep_blk),
      .rep_hist_ptr        (rep_hist_ptr),
      .rep_hist_cnt        (rep_hist_cnt),
      .rep_hist_bits       (rep_hist_bits),
      .rep_ras_op          (rep_ras_op),
      .rep_ras_addr        (rep_ras_addr),
      .rep_tc_suppress     (rep_tc_suppress),
      .trn_valid           (trn_valid),
      .trn_blk             (trn_blk),
      .trn_fall            (trn_fall),
      .trn2_valid          (trn2_valid),
      .trn2_blk            (trn2_blk),
      .trn2_fall           (trn2_fall)
  );

  // FETCH
  lfe_fseq u_fseq (
      .clk          (clk),
      .rst_n        (rst_n),
      .be_flush     (be_flush),
      .rep_valid    (rep_valid),
      .fetch_valid  (fetch_valid),
      .fetch_ready  (fetch_ready),
      .fetch_idx    (fetch_idx),
      .fetch_blk    (fetch_blk),
      .fetch2_valid (fetch2_valid),
      .fetch2_ready (fetch2_ready),
      .fetch2_idx   (fetch2_idx),
      .fetch2_blk   (fetch2_blk),
      .pair_disable (pair_disable),
      .bpu_wr_valid (ftq_wr_valid),
      .bpu_wr_ready (ftq_wr_ready),
      .bpu_wr_blk   (ftq_wr_blk),
      .bpu_wr_take  (bpu_wr_take),
      .tlb_lk_valid (tlb_lk_valid),
      .tlb_lk_va    (tlb_lk_va),
      .tlb_lk_hit   (tlb_lk_hit),
      .tlb_lk_fault (tlb_lk_fault),
      .tlb_lk_exc   (tlb_lk_exc),
      .tlb_lk_pa    (tlb_lk_pa),
      .ic_req_valid (ic_req_valid),
      .ic_req_ready (ic_req_ready),
      .ic_req_pa    (ic_req_pa),
      .ic_resp_valid(ic_resp_valid),
      .ic_resp_hit  (ic_resp_hit),
      .ic_resp_err  (ic_resp_err),
      .ic_resp_fwd  (ic_resp_fwd),
      .ic_resp_data (ic_resp_data),
      .ic_resp_set  (ic_resp_set),
      .ic_resp_way  (ic_resp_way),
      .ic_resp_cancel(ic_resp_cancel),
      .kill_valid   (kill_valid),
      .kill_set     (kill_set),
      .kill_way     (kill_way),
      .fence_clear  (fence_clear),
      .tc_disable   (tc_disable),
      .tc_clear     (tc_clear),
      .f3_valid     (pd_valid[0]),
      .uopq_free    (uopq_free),
      .tc_rd_valid  (tc_rd_valid),
      .tc_rd_set    (tc_rd_set),
      .tc_rd_way    (tc_rd_way),
      .tc_rd_name   (tc_rd_name),
      .tc_rd_mark   (tc_rd_mark),
      .tc_rd_ok     (tc_rd_ok),
      .tc_rd_uops   (tc_rd_uops),
      .tc_rdb_valid (tc_rdb_valid),
      .tc_rdb_set   (tc_rdb_set),
      .tc_rdb_way   (tc_rdb_way),
      .tc_rdb_name  (tc_rdb_name),
      .tc_rdb_mark  (tc_rdb_mark),
      .tc_rdb_ok    (tc_rdb_ok),
      .tc_rdb_uops  (tc_rdb_uops),
      .trace_pd_valid(trace_pd_valid),
      .trace_pd_lane(trace_pd_lane),
      .trace2_valid (trace2_valid),
      .trace2_idx   (trace2_idx),
      .trc_rdr_valid(trc_rdr_valid),
      .trc_rdr_idx  (trc_rdr_idx),
      .fl_gap       (fl_gap),
      .fb_valid     (fb_valid),
      .fb_pop       (fb_pop),
      .fb_ftq_idx   (fb_ftq_idx),
      .fb_start_pc  (fb_start_pc),
      .fb_end_hoff  (fb_end_hoff),
      .fb_taken     (fb_taken),
      .fb_kind      (fb_kind),
      .fb_next_pc   (fb_next_pc),
      .fb_win_va    (fb_win_va),
      .fb_cont      (fb_cont),
      .fb_last      (fb_last),
      .fb_exc       (fb_exc),
      .fb_data      (fb_data),
      .fb_src_valid (fb_src_valid),
      .fb_src_set   (fb_src_set),
      .fb_src_way   (fb_src_way),
      .fb_unfit     (fb_unfit),
      .block_event  (block_event),
      .block2_event (block2_event),
      .tc_hit_event (tc_hit_event),
      .tc_hit2_event(tc_hit2_event),
      .tc_partial_event(tc_partial_event),
      .tc_partial2_event(tc_partial2_event)
  );

  lfe_itlb u_itlb (
      .clk                (clk),
      .rst_n              (rst_n),
      .lk_valid           (tlb_lk_valid),
      .lk_va              (tlb_lk_va),
      .lk_hit             (tlb_lk_hit),
      .lk_fault           (tlb_lk_fault),
      .lk_exc             (tlb_lk_exc),
      .lk_pa              (tlb_lk_pa),
      .lk_miss_event      (itlb_lk_miss_event),
      .pf_lk_valid        (pf_tlb_valid),
      .pf_lk_va           (pf_tlb_va),
      .pf_lk_hit          (pf_tlb_hit),
      .pf_lk_pa           (pf_tlb_pa),
      .s_redirect_valid   (s_redirect_valid),
      .s_ctx_priv         (s_ctx_priv),
      .s_ctx_satp         (s_ctx_satp),
      .ctx_priv           (ctx_priv),
      .ctx                (ctx),
      .s_sfence_valid     (s_sfence_valid),
      .s_sfence_ready     (s_sfence_ready),
      .s_sfence_addr_valid(s_sfence_addr_valid),
      .s_sfence_addr      (s_sfence_addr),
      .s_sfence_asid_valid(s_sfence_asid_valid),
      .s_sfence_asid      (s_sfence_asid),
      .m_ptw_req_valid    (m_ptw_req_valid),
      .m_ptw_req_ready    (m_ptw_req_ready),
      .m_ptw_req_vpn      (m_ptw_req_vpn),
      .m_ptw_req_mode     (m_ptw_req_mode),
      .m_ptw_req_root_ppn (m_ptw_req_root_ppn),
      .m_ptw_req_asid     (m_ptw_req_asid),
      .s_ptw_resp_valid   (s_ptw_resp_valid),
      .s_ptw_resp_pte     (s_ptw_resp_pte),
      .s_ptw_resp_level   (s_ptw_resp_level),
      .s_ptw_resp_status  (s_ptw_resp_status),
      .miss_event         (itlb_miss_event)
  );

  lfe_icache u_icache (
      .clk           (clk),
      .rst_n         (rst_n),
      .be_flush      (be_flush),
      .rep_valid     (rep_valid),
      .trace_hold    (tc_sel_hold),
      .req_valid     (ic_req_valid),
      .req_ready     (ic_req_ready),
      .req_pa        (ic_req_pa),
      .resp_valid    (ic_resp_valid),
      .resp_hit      (ic_resp_hit),
      .resp_err      (ic_resp_err),
      .resp_fwd      (ic_resp_fwd),
      .resp_data     (ic_resp_data),
      .resp_set      (ic_resp_set),
      .resp_way      (ic_resp_way),
      .resp_cancel   (ic_resp_cancel),
      .kill_valid    (kill_valid),
      .kill_set      (kill_set),
      .kill_way      (kill_way),
      .priv          (ctx_priv),
      .pf_valid      (pf_valid),
      .pf_ready      (pf_ready),
      .pf_idx        (pf_idx),
      .pf_blk        (pf_blk),
      .fetch_take    (fetch_valid & fetch_ready),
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
      // The allocation pulse is watched only by the I-cache unit testbench.
      /* verilator lint_off PINCONNECTEMPTY */
      .miss_event    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .access_event  (ic_access_event),
      .pf_issue_event(pf_issue_event),
      .demand_issue_event(ic_miss_event),
      .pf_useful_event(pf_useful_event)
  );

  // TRACE CACHE AND FILL
  lfe_tcache u_tcache (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx          (ctx),
      .tc_disable   (tc_disable),
      .fence_clear  (fence_clear),
      .lk_valid     (tc_lk_valid),
      .lk_prio      (tc_lk_prio),
      .adv          (tc_adv),
      .lk_pc        (tc_lk_pc),
      .lk_ready     (tc_lk_ready),
      .p1_pred      (tc_pred),
      .p1_hit       (tc_hit),
      .p1_partial   (tc_partial),
      .p1_way       (tc_way),
      .p1_set       (tc_set),
      .p1_len       (tc_len),
      .p1_path      (tc_path),
      .p1_xrec      (tc_xrec),
      .p1_xret      (tc_xret),
      .p1_exit_kind (tc_exit_kind),
      .p1_exit_taken(tc_exit_taken),
      .p1_exit_next (tc_exit_next),
      .p1_exit_fall (tc_exit_fall),
      .p1_exit_end  (tc_exit_end),
      .lkb_valid    (tc_lkb_valid),
      .advb         (tc_advb),
      .lkb_pc       (tc_lkb_pc),
      .p1b_pred     (tc_p1b_pred),
      .p1b_hit      (tc_p1b_hit),
      .p1b_partial  (tc_p1b_partial),
      .p1b_way      (tc_p1b_way),
      .p1b_set      (tc_p1b_set),
      .p1b_len      (tc_p1b_len),
      .p1b_path     (tc_p1b_path),
      .p1b_xrec     (tc_p1b_xrec),
      .p1b_xret     (tc_p1b_xret),
      .p1b_exit_kind(tc_p1b_exit_kind),
      .p1b_exit_taken(tc_p1b_exit_taken),
      .p1b_exit_next(tc_p1b_exit_next),
      .p1b_exit_fall(tc_p1b_exit_fall),
      .p1b_exit_end (tc_p1b_exit_end),
      .rd_valid     (tc_rd_valid),
      .rd_set       (tc_rd_set),
      .rd_way       (tc_rd_way),
      .rd_name      (tc_rd_name),
      .rd_mark      (tc_rd_mark),
      .rd_ok        (tc_rd_ok),
      .rd_uops      (tc_rd_uops),
      .rdb_valid    (tc_rdb_valid),
      .rdb_set      (tc_rdb_set),
      .rdb_way      (tc_rdb_way),
      .rdb_name     (tc_rdb_name),
      .rdb_mark     (tc_rdb_mark),
      .rdb_ok       (tc_rdb_ok),
      .rdb_uops     (tc_rdb_uops),
      .wr_valid     (tc_wr_valid),
      .wr_ready     (tc_wr_ready),
      .wr_line      (tc_wr_line),
      .kill_valid   (kill_valid),
      .kill_set     (kill_set),
      .kill_way     (kill_way),
      .chg_vec      (tc_chg_vec),
      .wr_abort     (tc_wr_abort),
      .sel_hold     (tc_sel_hold),
      .fill_event   (tc_fill_event),
      .kill_event   (tc_kill_event),
      .rd_conflict_event(rd_conflict_event)
  );

  // The fill unit sees every decoded group that F3 writes into the queue, and the FTQ index of
  // every trace block written there.
  lfe_tfill u_tfill (
      .clk         (clk),
      .rst_n       (rst_n),
      .tc_disable  (tc_disable),
      .fence_clear (fence_clear),
      .ctx         (ctx),
      .fl_valid    (uop_valid),
      .fl_uop      (uop_lane),
      .fl_src_valid(pd_src_valid),
      .fl_src_set  (pd_src_set),
      .fl_src_way  (pd_src_way),
      .fl_unfit    (pd_unfit),
      .fl_gap      (fl_gap),
      .tr_valid    (trace_uop_valid[0]),
      .tr_idx      (trace_uop_lane[`LFE_PDI_FTQ_LSB+:`LFE_FTQ_IDX_W]),
      .tr2_valid   (trace2_valid),
      .tr2_idx     (trace2_idx),
      .rep_valid   (rep_valid),
      .rep_none    (rep_none),
      .rep_idx     (rep_idx),
      .rep_slot    (rep_slot),
      .rep_at      (rep_at),
      .be_flush    (be_flush),
      .kill_valid  (kill_valid),
      .kill_set    (kill_set),
      .kill_way    (kill_way),
      .wr_valid    (tc_wr_valid),
      .wr_ready    (tc_wr_ready),
      .wr_line     (tc_wr_line),
      .wr_abort    (tc_wr_abort),
      .drop_event  (tc_drop_event)
  );

  // PREDECODE AND DECODE
  lfe_predecode u_predecode (
      .clk             (clk),
      .rst_n           (rst_n),
      .be_flush        (be_flush),
      .rep_valid       (rep_valid),
      .fb_valid        (fb_valid),
      .fb_pop          (fb_pop),
      .fb_ftq_idx      (fb_ftq_idx),
      .fb_start_pc     (fb_start_pc),
      .fb_end_hoff     (fb_end_hoff),
      .fb_taken        (fb_taken),
      .fb_kind         (fb_kind),
      .fb_next_pc      (fb_next_pc),
      .fb_win_va       (fb_win_va),
      .fb_cont         (fb_cont),
      .fb_last         (fb_last),
      .fb_exc          (fb_exc),
      .fb_data         (fb_data),
      .fb_src_valid    (fb_src_valid),
      .fb_src_set      (fb_src_set),
      .fb_src_way      (fb_src_way),
      .fb_unfit        (fb_unfit),
      .kill_valid      (kill_valid),
      .kill_set        (kill_set),
      .kill_way        (kill_way),
      .tc_clear        (tc_clear),
      .uopq_free       (uopq_free),
      .pd_valid        (pd_valid),
      .pd_lane         (pd_lane),
      .pd_src_valid    (pd_src_valid),
      .pd_src_set      (pd_src_set),
      .pd_src_way      (pd_src_way),
      .pd_unfit        (pd_unfit),
      .dec_rdr_valid   (dec_rdr_valid),
      .dec_rdr_idx     (dec_rdr_idx),
      .dec_rdr_slot    (dec_rdr_slot),
      .dec_rdr_at      (dec_rdr_at),
      .dec_rdr_pc      (dec_rdr_pc),
      .dec_rdr_target  (dec_rdr_target),
      .dec_rdr_end_hoff(dec_rdr_end_hoff),
      .dec_rdr_taken   (dec_rdr_taken),
      .dec_rdr_kind    (dec_rdr_kind)
  );

  lfe_decode u_decode (
      .pd_valid (pd_valid),
      .pd_lane  (pd_lane),
      .uop_valid(uop_valid),
      .uop_lane (uop_lane)
  );

  // The trace group of two blocks is decoded in two halves.
  lfe_decode u_trace_decode (
      .pd_valid (trace_pd_valid[`LFE_LANES-1:0]),
      .pd_lane  (trace_pd_lane[`LFE_LANES*`LFE_PDI_W-1:0]),
      .uop_valid(trace_uop_valid[`LFE_LANES-1:0]),
      .uop_lane (trace_uop_lane[`LFE_LANES*`LFE_UOP_W-1:0])
  );

  lfe_decode u_trace2_decode (
      .pd_valid (trace_pd_valid[`LFE_UOPQ_IN-1:`LFE_LANES]),
      .pd_lane  (trace_pd_lane[`LFE_UOPQ_IN*`LFE_PDI_W-1:`LFE_LANES*`LFE_PDI_W]),
      .uop_valid(trace_uop_valid[`LFE_UOPQ_IN-1:`LFE_LANES]),
      .uop_lane (trace_uop_lane[`LFE_UOPQ_IN*`LFE_UOP_W-1:`LFE_LANES*`LFE_UOP_W])
  );

  // MICRO-OP QUEUE
  lfe_uopq u_uopq (
      .clk        (clk),
      .rst_n      (rst_n),
      .be_flush   (be_flush),
      .in_valid   (uop_valid),
      .in_uop     (uop_lane),
      .free_count (uopq_free),
      .trace_valid(trace_uop_valid),
      .trace_uop  (trace_uop_lane),
      .m_uop_valid(m_uop_valid),
      .m_uop_ready(m_uop_ready),
      .m_uop_lane (m_uop_lane),
      .uop_count  (uop_count)
  );

  // REGISTERS
  lfe_regs u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .hart_id           (hart_id),
      .s_reg_valid       (s_reg_valid),
      .s_reg_ready       (s_reg_ready),
      .s_reg_write       (s_reg_write),
      .s_reg_addr        (s_reg_addr),
      .s_reg_wdata       (s_reg_wdata),
      .m_reg_rvalid      (m_reg_rvalid),
      .m_reg_rdata       (m_reg_rdata),
      .tc_disable        (tc_disable),
      .pair_disable      (pair_disable_bit),
      .uop_count         (uop_count),
      .block_event       (block_event),
      .block2_event      (block2_event),
      .redirect_event    (s_redirect_valid),
      .dredirect_event   (dec_rdr_valid),
      .ic_miss_event     (ic_miss_event),
      .itlb_miss_event   (itlb_miss_event),
      .tc_hit_event      (tc_hit_event),
      .tc_hit2_event     (tc_hit2_event),
      .override_event    (override_event),
      .ic_access_event   (ic_access_event),
      .pf_issue_event    (pf_issue_event),
      .pf_useful_event   (pf_useful_event),
      .itlb_lk_miss_event(itlb_lk_miss_event),
      .tc_partial_event  (tc_partial_event),
      .tc_partial2_event (tc_partial2_event),
      .tc_fill_event     (tc_fill_event),
      .tc_drop_event     (tc_drop_event),
      .tc_kill_event     (tc_kill_event),
      .uopq_empty_event  (~m_uop_valid[0]),
      .rename_stall_event(m_uop_valid[0] & ~m_uop_ready),
      .pair_event        (pair_event),
      .p1b_override_event(p1b_override_event),
      .lk_conflict_event (lk_conflict_event),
      .rd_conflict_event (rd_conflict_event)
  );

  // OUTPUT LANES
  genvar lane;
  generate
    for (lane = 0; lane < `LFE_LANES; lane = lane + 1) begin : g_lane
      wire [`LFE_UOP_W-1:0] uop = m_uop_lane[lane*`LFE_UOP_W+:`LFE_UOP_W];
      assign m_uop_pc[lane*`LFE_VA_W+:`LFE_VA_W] = uop[`LFE_PDI_PC_LSB+:`LFE_VA_W];
      assign m_uop_ftq_idx[lane*`LFE_FTQ_IDX_W+:`LFE_FTQ_IDX_W] = uop[`LFE_PDI_FTQ_LSB+:`LFE_FTQ_IDX_W];
      assign m_uop_slot[lane*`LFE_SLOT_W+:`LFE_SLOT_W] = uop[`LFE_PDI_SLOT_LSB+:`LFE_SLOT_W];
      assign m_uop_instr[lane*`LFE_INSTR_W+:`LFE_INSTR_W] = uop[`LFE_PDI_INSTR_LSB+:`LFE_INSTR_W];
      assign m_uop_rvc[lane] = uop[`LFE_PDI_RVC_BIT];
      assign m_uop_pred_taken[lane] = uop[`LFE_PDI_PTAKEN_BIT];
      assign m_uop_pred_target[lane*`LFE_VA_W+:`LFE_VA_W] = uop[`LFE_PDI_PTARGET_LSB+:`LFE_VA_W];
      assign m_uop_exc[lane*`LFE_EXC_W+:`LFE_EXC_W] = uop[`LFE_PDI_EXC_LSB+:`LFE_EXC_W];
      assign m_uop_exc_upper[lane] = uop[`LFE_PDI_EXCUP_BIT];
      assign m_uop_fu[lane*`LFE_FU_W+:`LFE_FU_W] = uop[`LFE_UOP_FU_LSB+:`LFE_FU_W];
      assign m_uop_rd[lane*`LFE_REGN_W+:`LFE_REGN_W] = uop[`LFE_UOP_RD_LSB+:`LFE_REGN_W];
      assign m_uop_rs1[lane*`LFE_REGN_W+:`LFE_REGN_W] = uop[`LFE_UOP_RS1_LSB+:`LFE_REGN_W];
      assign m_uop_rs2[lane*`LFE_REGN_W+:`LFE_REGN_W] = uop[`LFE_UOP_RS2_LSB+:`LFE_REGN_W];
      assign m_uop_rs3[lane*`LFE_REGN_W+:`LFE_REGN_W] = uop[`LFE_UOP_RS3_LSB+:`LFE_REGN_W];
      assign m_uop_reg_valid[lane*4+:4] = uop[`LFE_UOP_RVALID_LSB+:4];
      assign m_uop_reg_fp[lane*4+:4] = uop[`LFE_UOP_RFP_LSB+:4];
      assign m_uop_imm[lane*`LFE_IMM_W+:`LFE_IMM_W] = uop[`LFE_UOP_IMM_LSB+:`LFE_IMM_W];
      assign m_uop_xfer[lane*`LFE_XFER_W+:`LFE_XFER_W] = uop[`LFE_UOP_XFER_LSB+:`LFE_XFER_W];
    end
  endgenerate

endmodule
