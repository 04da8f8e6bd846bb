`include "lfe_defs.vh"

// The pair observation points exist wherever the other points do.
`ifdef LFE_TB_PAIRS
`ifndef LFE_TB_NO_OBS
`define LFE_TB_PAIR_OBS
`endif
`endif

module lfe_tb_top;
  import lfe_tb_pkg::*;
  import lfe_tb_ref_pkg::*;

  // CLOCK, CYCLE COUNT AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [63:0] cycle = '0;
  int reset_left = 4;
  int reset_length = 2;  // cycles of a mid-traffic reset
  logic rst_release;
  logic reset_start;  // a mid-traffic reset starts at this edge

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n <= reset_left <= 1 && !reset_start;
    if (reset_start) reset_left <= reset_length;
    else if (reset_left > 0) reset_left <= reset_left - 1;
  end

  assign rst_release = !rst_n && reset_left == 1;

  // DUT SIGNALS
  logic [`LFE_HART_ID_W-1:0] hart_id;

  logic s_redirect_valid;
  logic [`LFE_RDR_KIND_W-1:0] s_redirect_kind;
  logic s_redirect_ftq_valid;
  logic [`LFE_FTQ_IDX_W-1:0] s_redirect_ftq_idx;
  logic [`LFE_SLOT_W-1:0] s_redirect_slot;
  logic [`LFE_VA_W-1:0] s_redirect_pc;
  logic s_redirect_rvc;
  logic [`LFE_XFER_W-1:0] s_redirect_xfer;
  logic s_redirect_taken;
  logic [`LFE_VA_W-1:0] s_redirect_target;
  logic s_commit_valid;
  logic [`LFE_FTQ_IDX_W-1:0] s_commit_ftq_idx;
  logic s_commit_second;
  logic [`LFE_PRIV_W-1:0] s_ctx_priv;
  logic [`LFE_XLEN-1:0] s_ctx_satp;
  logic s_fencei_valid;
  logic s_fencei_ready;
  logic s_sfence_valid;
  logic s_sfence_ready;
  logic s_sfence_addr_valid;
  logic [`LFE_VA_W-1:0] s_sfence_addr;
  logic s_sfence_asid_valid;
  logic [`LFE_ASID_W-1:0] s_sfence_asid;

  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [`LFE_AXI_ID_W-1:0] m_axi_arid;
  logic [`LFE_PA_W-1:0] m_axi_araddr;
  logic [`LFE_AXI_LEN_W-1:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [`LFE_AXI_ID_W-1:0] m_axi_rid;
  logic [`LFE_AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;

  logic s_inval_valid;
  logic s_inval_ready;
  logic [`LFE_PA_W-1:0] s_inval_addr;
  logic l2_inval_valid;
  logic l2_inval_ready;
  logic [`LFE_PA_W-1:0] l2_inval_addr;
  logic first_inval_valid;
  logic [`LFE_PA_W-1:0] first_inval_addr;

  logic m_ptw_req_valid;
  logic m_ptw_req_ready;
  logic [`LFE_VPN_W-1:0] m_ptw_req_vpn;
  logic [`LFE_SATP_MODE_W-1:0] m_ptw_req_mode;
  logic [`LFE_PPN_W-1:0] m_ptw_req_root_ppn;
  logic [`LFE_ASID_W-1:0] m_ptw_req_asid;
  logic s_ptw_resp_valid;
  logic [`LFE_XLEN-1:0] s_ptw_resp_pte;
  logic [`LFE_LVL_W-1:0] s_ptw_resp_level;
  logic [`LFE_PTW_ST_W-1:0] s_ptw_resp_status;

  logic [`LFE_LANES-1:0] m_uop_valid;
  logic m_uop_ready;
  logic [`LFE_LANES*`LFE_VA_W-1:0] m_uop_pc;
  logic [`LFE_LANES*`LFE_FTQ_IDX_W-1:0] m_uop_ftq_idx;
  logic [`LFE_LANES*`LFE_SLOT_W-1:0] m_uop_slot;
  logic [`LFE_LANES*`LFE_INSTR_W-1:0] m_uop_instr;
  logic [`LFE_LANES-1:0] m_uop_rvc;
  logic [`LFE_LANES-1:0] m_uop_pred_taken;
  logic [`LFE_LANES*`LFE_VA_W-1:0] m_uop_pred_target;
  logic [`LFE_LANES*`LFE_EXC_W-1:0] m_uop_exc;
  logic [`LFE_LANES-1:0] m_uop_exc_upper;
  logic [`LFE_LANES*`LFE_FU_W-1:0] m_uop_fu;
  logic [`LFE_LANES*`LFE_REGN_W-1:0] m_uop_rd;
  logic [`LFE_LANES*`LFE_REGN_W-1:0] m_uop_rs1;
  logic [`LFE_LANES*`LFE_REGN_W-1:0] m_uop_rs2;
  logic [`LFE_LANES*`LFE_REGN_W-1:0] m_uop_rs3;
  logic [`LFE_LANES*4-1:0] m_uop_reg_valid;
  logic [`LFE_LANES*4-1:0] m_uop_reg_fp;
  logic [`LFE_LANES*`LFE_IMM_W-1:0] m_uop_imm;
  logic [`LFE_LANES*`LFE_XFER_W-1:0] m_uop_xfer;

  logic s_reg_valid;
  logic s_reg_ready;
  logic s_reg_write;
  logic [`LFE_REG_ADDR_W-1:0] s_reg_addr;
  logic [`LFE_XLEN-1:0] s_reg_wdata;
  logic m_reg_rvalid;
  logic [`LFE_XLEN-1:0] m_reg_rdata;

  logic hold;
  logic finished;

  lfe_tb_mem mem;
  lfe_tb_golden gold;
  lfe_tb_board board;
  string name;
  string text;
  string stream_file;
  string image_file;
  bit tc_disable = 0;
  // Pairs are on unless a run sets PAIR_DISABLE. A build without the pair checks keeps them
  // off, one block per cycle.
`ifdef LFE_TB_PAIRS
  bit pair_disable = 0;
`else
  bit pair_disable = 1;
`endif
  bit first_cycle_access = 1;
  bit measure_run = 0;
  bit require_ras_checks = 0;
  int value;
  int force_error_first = 0;
  bit first_reg = 0;
  logic fill_in_flight;
  logic walk_in_flight;
  logic [2:0] reads_in_flight;
  int tc_toggle_per_mille = 0;
  bit tc_toggled = 0;
  int pair_toggle_per_mille = 0;
  bit pair_toggled = 0;
  int unsigned seed;
  lfe_tb_random toggle_stream;
  lfe_tb_random pair_toggle_stream;
  bit expect_stale_walk = 0;
  string required_covers[$];

  // DEVICE UNDER TEST
  lfe_top dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .hart_id             (hart_id),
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
      .s_ctx_priv          (s_ctx_priv),
      .s_ctx_satp          (s_ctx_satp),
      .s_fencei_valid      (s_fencei_valid),
      .s_fencei_ready      (s_fencei_ready),
      .s_sfence_valid      (s_sfence_valid),
      .s_sfence_ready      (s_sfence_ready),
      .s_sfence_addr_valid (s_sfence_addr_valid),
      .s_sfence_addr       (s_sfence_addr),
      .s_sfence_asid_valid (s_sfence_asid_valid),
      .s_sfence_asid       (s_sfence_asid),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (m_axi_arsize),
      .m_axi_arburst       (m_axi_arburst),
      .m_axi_arcache       (m_axi_arcache),
      .m_axi_arprot        (m_axi_arprot),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .s_inval_valid       (s_inval_valid),
      .s_inval_ready       (s_inval_ready),
      .s_inval_addr        (s_inval_addr),
      .m_ptw_req_valid     (m_ptw_req_valid),
      .m_ptw_req_ready     (m_ptw_req_ready),
      .m_ptw_req_vpn       (m_ptw_req_vpn),
      .m_ptw_req_mode      (m_ptw_req_mode),
      .m_ptw_req_root_ppn  (m_ptw_req_root_ppn),
      .m_ptw_req_asid      (m_ptw_req_asid),
      .s_ptw_resp_valid    (s_ptw_resp_valid),
      .s_ptw_resp_pte      (s_ptw_resp_pte),
      .s_ptw_resp_level    (s_ptw_resp_level),
      .s_ptw_resp_status   (s_ptw_resp_status),
      .m_uop_valid         (m_uop_valid),
      .m_uop_ready         (m_uop_ready),
      .m_uop_pc            (m_uop_pc),
      .m_uop_ftq_idx       (m_uop_ftq_idx),
      .m_uop_slot          (m_uop_slot),
      .m_uop_instr         (m_uop_instr),
      .m_uop_rvc           (m_uop_rvc),
      .m_uop_pred_taken    (m_uop_pred_taken),
      .m_uop_pred_target   (m_uop_pred_target),
      .m_uop_exc           (m_uop_exc),
      .m_uop_exc_upper     (m_uop_exc_upper),
      .m_uop_fu            (m_uop_fu),
      .m_uop_rd            (m_uop_rd),
      .m_uop_rs1           (m_uop_rs1),
      .m_uop_rs2           (m_uop_rs2),
      .m_uop_rs3           (m_uop_rs3),
      .m_uop_reg_valid     (m_uop_reg_valid),
      .m_uop_reg_fp        (m_uop_reg_fp),
      .m_uop_imm           (m_uop_imm),
      .m_uop_xfer          (m_uop_xfer),
      .s_reg_valid         (s_reg_valid),
      .s_reg_ready         (s_reg_ready),
      .s_reg_write         (s_reg_write),
      .s_reg_addr          (s_reg_addr),
      .s_reg_wdata         (s_reg_wdata),
      .m_reg_rvalid        (m_reg_rvalid),
      .m_reg_rdata         (m_reg_rdata)
  );

  // MODELS
  lfe_tb_l2 l2 (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_arvalid(m_axi_arvalid),
      .s_axi_arready(m_axi_arready),
      .s_axi_arid   (m_axi_arid),
      .s_axi_araddr (m_axi_araddr),
      .s_axi_arlen  (m_axi_arlen),
      .s_axi_arsize (m_axi_arsize),
      .s_axi_arburst(m_axi_arburst),
      .s_axi_arcache(m_axi_arcache),
      .s_axi_arprot (m_axi_arprot),
      .s_axi_rvalid (m_axi_rvalid),
      .s_axi_rready (m_axi_rready),
      .s_axi_rid    (m_axi_rid),
      .s_axi_rdata  (m_axi_rdata),
      .s_axi_rresp  (m_axi_rresp),
      .s_axi_rlast  (m_axi_rlast),
      .m_inval_valid(l2_inval_valid),
      .m_inval_ready(l2_inval_ready),
      .m_inval_addr (l2_inval_addr)
  );

  // The first-cycle access on the invalidate port is put in front of the L2 model, which
  // cannot drive it before its own first edge out of reset.
  assign s_inval_valid  = l2_inval_valid || first_inval_valid;
  assign s_inval_addr   = first_inval_valid ? first_inval_addr : l2_inval_addr;
  assign l2_inval_ready = s_inval_ready && !first_inval_valid;

  lfe_tb_ptw ptw (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_ptw_req_valid   (m_ptw_req_valid),
      .s_ptw_req_ready   (m_ptw_req_ready),
      .s_ptw_req_vpn     (m_ptw_req_vpn),
      .s_ptw_req_mode    (m_ptw_req_mode),
      .s_ptw_req_root_ppn(m_ptw_req_root_ppn),
      .s_ptw_req_asid    (m_ptw_req_asid),
      .m_ptw_resp_valid  (s_ptw_resp_valid),
      .m_ptw_resp_pte    (s_ptw_resp_pte),
      .m_ptw_resp_level  (s_ptw_resp_level),
      .m_ptw_resp_status (s_ptw_resp_status)
  );

  lfe_tb_backend backend (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rst_release         (rst_release),
      .cycle               (cycle),
      .hold                (hold),
      .s_uop_valid         (m_uop_valid),
      .s_uop_ready         (m_uop_ready),
      .s_uop_pc            (m_uop_pc),
      .s_uop_ftq_idx       (m_uop_ftq_idx),
      .s_uop_slot          (m_uop_slot),
      .s_uop_instr         (m_uop_instr),
      .s_uop_rvc           (m_uop_rvc),
      .s_uop_pred_taken    (m_uop_pred_taken),
      .s_uop_pred_target   (m_uop_pred_target),
      .s_uop_exc           (m_uop_exc),
      .s_uop_exc_upper     (m_uop_exc_upper),
      .s_uop_fu            (m_uop_fu),
      .s_uop_rd            (m_uop_rd),
      .s_uop_rs1           (m_uop_rs1),
      .s_uop_rs2           (m_uop_rs2),
      .s_uop_rs3           (m_uop_rs3),
      .s_uop_reg_valid     (m_uop_reg_valid),
      .s_uop_reg_fp        (m_uop_reg_fp),
      .s_uop_imm           (m_uop_imm),
      .s_uop_xfer          (m_uop_xfer),
      .m_redirect_valid    (s_redirect_valid),
      .m_redirect_kind     (s_redirect_kind),
      .m_redirect_ftq_valid(s_redirect_ftq_valid),
      .m_redirect_ftq_idx  (s_redirect_ftq_idx),
      .m_redirect_slot     (s_redirect_slot),
      .m_redirect_pc       (s_redirect_pc),
      .m_redirect_rvc      (s_redirect_rvc),
      .m_redirect_xfer     (s_redirect_xfer),
      .m_redirect_taken    (s_redirect_taken),
      .m_redirect_target   (s_redirect_target),
      .m_commit_valid      (s_commit_valid),
      .m_commit_ftq_idx    (s_commit_ftq_idx),
      .m_commit_second     (s_commit_second),
      .m_ctx_priv          (s_ctx_priv),
      .m_ctx_satp          (s_ctx_satp),
      .m_fencei_valid      (s_fencei_valid),
      .m_fencei_ready      (s_fencei_ready),
      .m_sfence_valid      (s_sfence_valid),
      .m_sfence_ready      (s_sfence_ready),
      .m_sfence_addr_valid (s_sfence_addr_valid),
      .m_sfence_addr       (s_sfence_addr),
      .m_sfence_asid_valid (s_sfence_asid_valid),
      .m_sfence_asid       (s_sfence_asid),
      .fill_in_flight      (fill_in_flight),
      .walk_in_flight      (walk_in_flight),
      .reads_in_flight     (reads_in_flight),
      .finished            (finished)
  );

  localparam int UopBits = `LFE_LANES * (2 * `LFE_VA_W + `LFE_FTQ_IDX_W + `LFE_SLOT_W +
      `LFE_INSTR_W + 3 + `LFE_EXC_W + `LFE_FU_W + 4 * `LFE_REGN_W + 8 + `LFE_IMM_W + `LFE_XFER_W);

  lfe_tb_check #(
      .UopBits(UopBits)
  ) check (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .axi_arvalid(m_axi_arvalid),
      .axi_arready(m_axi_arready),
      .axi_arid(m_axi_arid),
      .axi_araddr(m_axi_araddr),
      .axi_rvalid(m_axi_rvalid),
      .axi_rready(m_axi_rready),
      .axi_rid(m_axi_rid),
      .axi_rresp(m_axi_rresp),
      .axi_rlast(m_axi_rlast),
      .inval_valid(s_inval_valid),
      .inval_ready(s_inval_ready),
      .inval_addr(s_inval_addr),
      .fencei_valid(s_fencei_valid),
      .fencei_ready(s_fencei_ready),
      .sfence_valid(s_sfence_valid),
      .sfence_ready(s_sfence_ready),
      .sfence_addr_valid(s_sfence_addr_valid),
      .sfence_addr(s_sfence_addr),
      .sfence_asid_valid(s_sfence_asid_valid),
      .sfence_asid(s_sfence_asid),
      .ptw_req_valid(m_ptw_req_valid),
      .ptw_req_ready(m_ptw_req_ready),
      .ptw_req_vpn(m_ptw_req_vpn),
      .ptw_req_mode(m_ptw_req_mode),
      .ptw_req_asid(m_ptw_req_asid),
      .ptw_resp_valid(s_ptw_resp_valid),
      .redirect_valid(s_redirect_valid),
      .redirect_ftq_valid(s_redirect_ftq_valid),
      .redirect_target(s_redirect_target),
      .redirect_priv(s_ctx_priv),
      .redirect_satp(s_ctx_satp),
      .uop_valid(m_uop_valid),
      .uop_ready(m_uop_ready),
      .uop_pc0(m_uop_pc[`LFE_VA_W-1:0]),
      .uop_xfer(m_uop_xfer),
      .uop_group({
        m_uop_pc,
        m_uop_ftq_idx,
        m_uop_slot,
        m_uop_instr,
        m_uop_rvc,
        m_uop_pred_taken,
        m_uop_pred_target,
        m_uop_exc,
        m_uop_exc_upper,
        m_uop_fu,
        m_uop_rd,
        m_uop_rs1,
        m_uop_rs2,
        m_uop_rs3,
        m_uop_reg_valid,
        m_uop_reg_fp,
        m_uop_imm,
        m_uop_xfer
      }),
`ifdef LFE_TB_NO_OBS
      .hist_newest('0),
      .hist_check(1'b0),
      .trace_wr(1'b0),
      .decode_wr(1'b0),
`else
      .hist_newest(dut.u_obs.hist_newest),
      .hist_check(dut.u_obs.hist_check),
      .trace_wr(dut.u_obs.trace_wr),
      .decode_wr(dut.u_obs.decode_wr),
`endif
`ifdef LFE_TB_RAS_OBS
      .ras_top(dut.u_obs.ras_top),
      .ras_depth(dut.u_obs.ras_depth),
`endif
      .fill_in_flight(fill_in_flight),
      .walk_in_flight(walk_in_flight),
      .reads_in_flight(reads_in_flight)
  );

  lfe_tb_watchdog watchdog (
      .clk     (clk),
      .rst_n   (rst_n),
      .cycle   (cycle),
      .transfer(m_uop_valid[0] && m_uop_ready)
  );

  lfe_tb_measure measure (
      .clk               (clk),
      .rst_n             (rst_n),
      .uop_valid         (m_uop_valid),
      .uop_ready         (m_uop_ready),
      .uop_pc            (m_uop_pc),
      .uop_slot          (m_uop_slot),
      .redirect_valid    (s_redirect_valid),
      .redirect_ftq_valid(s_redirect_ftq_valid),
      .redirect_kind     (s_redirect_kind),
      .redirect_xfer     (s_redirect_xfer),
      .tc_disable        (tc_disable),
      .off_path          (backend.pending),
      .next_record       (backend.g_next),
`ifdef LFE_TB_PAIR_OBS
      .block_taken2      (dut.u_obs.block_taken2),
      .trace_hit2        (dut.u_obs.trace_hit2),
      .trace_partial2    (dut.u_obs.trace_partial2),
      .pair              (dut.u_obs.pair),
      .p1b_override      (dut.u_obs.p1b_override),
      .lk_conflict       (dut.u_obs.lk_conflict),
      .train_yield       (dut.u_obs.train_yield),
      .rd_conflict       (dut.u_obs.rd_conflict),
      // lfe_obs does not have train2 yet, so the second update of a cycle is not counted
      .train2            (1'b0),
`else
      .block_taken2      (1'b0),
      .trace_hit2        (1'b0),
      .trace_partial2    (1'b0),
      .pair              (1'b0),
      .p1b_override      (1'b0),
      .lk_conflict       (1'b0),
      .train_yield       (1'b0),
      .rd_conflict       (1'b0),
      .train2            (1'b0),
`endif
`ifdef LFE_TB_NO_OBS
      .trace_uops        ('0),
      .decode_uops       ('0),
      .block_taken       (1'b0),
      .trace_hit         (1'b0),
      .trace_partial     (1'b0),
      .override          (1'b0),
      .decode_redirect   (1'b0),
      .name_restart      (1'b0),
      .tag_refused       (1'b0),
      .fetch_miss        (1'b0),
      .itlb_wait         (1'b0),
      .ftq_unfetched     (1'b1),
      .ftq_full          (1'b0),
      .train             (1'b0),
      .btb_train_drop    (1'b0),
      .tage_train_drop   (1'b0)
`else
      .trace_uops        (5'(dut.u_obs.trace_uops)),
      .decode_uops       (dut.u_obs.decode_uops),
      .block_taken       (dut.u_obs.block_taken),
      .trace_hit         (dut.u_obs.trace_hit),
      .trace_partial     (dut.u_obs.trace_partial),
      .override          (dut.u_obs.override),
      .decode_redirect   (dut.u_obs.decode_redirect),
      .name_restart      (dut.u_obs.name_restart),
      .tag_refused       (dut.u_obs.tag_refused),
      .fetch_miss        (dut.u_obs.fetch_miss),
      .itlb_wait         (dut.u_obs.itlb_wait),
      .ftq_unfetched     (dut.u_obs.ftq_unfetched),
      .ftq_full          (dut.u_obs.ftq_full),
      .train             (dut.u_obs.train),
      .btb_train_drop    (dut.u_obs.btb_train_drop),
      .tage_train_drop   (dut.u_obs.tage_train_drop)
`endif
  );

  lfe_tb_cover cover_points (
      .clk              (clk),
      .rst_n            (rst_n),
      .cycle            (cycle),
      .uop_valid        (m_uop_valid),
      .uop_ready        (m_uop_ready),
      .uop_pc           (m_uop_pc),
      .uop_rvc          (m_uop_rvc),
      .uop_exc          (m_uop_exc),
      .uop_exc_upper    (m_uop_exc_upper),
      .fencei_valid     (s_fencei_valid),
      .fencei_ready     (s_fencei_ready),
      .sfence_valid     (s_sfence_valid),
      .sfence_ready     (s_sfence_ready),
      .sfence_addr_valid(s_sfence_addr_valid),
      .sfence_asid_valid(s_sfence_asid_valid),
      .ptw_req_valid    (m_ptw_req_valid),
      .ptw_resp_valid   (s_ptw_resp_valid),
      .ptw_resp_level   (s_ptw_resp_level),
      .ptw_resp_status  (s_ptw_resp_status),
      .fill_in_flight   (fill_in_flight),
      .walk_in_flight   (walk_in_flight),
`ifdef LFE_TB_NO_OBS
      .block_taken      (1'b0),
      .name_restart     (1'b0)
`else
      .block_taken      (dut.u_obs.block_taken),
      .name_restart     (dut.u_obs.name_restart)
`endif
  );

  // SOURCE OF EACH FTQ ENTRY, AND THE STATE OF THE COVERS OF A REDIRECT
  longint last_trace_hit_edge = -100;
`ifndef LFE_TB_NO_OBS
  always @(posedge clk) begin
    if (rst_n && board != null) begin
      if (dut.u_obs.trace_wr) begin
        board.entry_trace[dut.u_obs.trace_ftq_idx]   = 1;
        board.entry_partial[dut.u_obs.trace_ftq_idx] = dut.u_obs.trace_partial;
        board.entry_pair[dut.u_obs.trace_ftq_idx]    = 0;
      end
`ifdef LFE_TB_PAIR_OBS
      if (dut.u_obs.trace_wr2) begin
        board.entry_trace[dut.u_obs.trace_ftq_idx2]   = 1;
        board.entry_partial[dut.u_obs.trace_ftq_idx2] = dut.u_obs.trace_partial2;
        board.entry_pair[dut.u_obs.trace_ftq_idx]     = 1;
        board.entry_pair[dut.u_obs.trace_ftq_idx2]    = 2;
        board.reach("two_trace_blocks");
      end
      if (dut.u_obs.pair) board.reach("pair_issued");
      if (dut.u_obs.p1b_override) board.reach("p1b_override");
`endif
      if (dut.u_obs.decode_wr) begin
        board.entry_trace[dut.u_obs.decode_ftq_idx]   = 0;
        board.entry_partial[dut.u_obs.decode_ftq_idx] = 0;
        board.entry_pair[dut.u_obs.decode_ftq_idx]    = 0;
      end
      if (dut.u_obs.trace_hit) last_trace_hit_edge = longint'(cycle);
      if (dut.u_obs.ftq_full) board.ftq_full_seen = 1;
    end
  end
`endif

  // OBSERVATION DUMP
  // +obs_from and +obs_to print the observation points of every cycle in that window.
  longint unsigned obs_from = 0;
  longint unsigned obs_to = 0;
`ifdef LFE_TB_PAIR_OBS
  always @(posedge clk) begin
    if (rst_n && cycle >= obs_from && cycle < obs_to) begin
      $display(
          "@%0d obs pair %0d p1b_override %0d override %0d decode_redirect %0d name_restart %0d trace_hit %0d/%0d trace_wr %0d:%0d/%0d:%0d decode_wr %0d:%0d taken %0d/%0d redirect %0d:%0d commit %0d/%0d ftq_full %0d",
          cycle, dut.u_obs.pair, dut.u_obs.p1b_override, dut.u_obs.override,
          dut.u_obs.decode_redirect, dut.u_obs.name_restart, dut.u_obs.trace_hit,
          dut.u_obs.trace_hit2, dut.u_obs.trace_wr, dut.u_obs.trace_ftq_idx, dut.u_obs.trace_wr2,
          dut.u_obs.trace_ftq_idx2, dut.u_obs.decode_wr, dut.u_obs.decode_ftq_idx,
          dut.u_obs.block_taken, dut.u_obs.block_taken2, s_redirect_valid, s_redirect_ftq_idx,
          s_commit_valid, s_commit_second, dut.u_obs.ftq_full);
    end
  end
`endif

  lfe_tb_counters counters (
      .clk           (clk),
      .rst_n         (rst_n),
      .uop_valid     (m_uop_valid),
      .uop_ready     (m_uop_ready),
      .uop_slot      (m_uop_slot),
      .redirect_valid(s_redirect_valid),
      .commit_valid  (s_commit_valid),
      .commit_second (s_commit_second),
`ifdef LFE_TB_PAIR_OBS
      .block_taken   (dut.u_obs.block_taken),
      .block_taken2  (dut.u_obs.block_taken2),
      .trace_hit     (dut.u_obs.trace_hit),
      .trace_hit2    (dut.u_obs.trace_hit2),
      .trace_partial (dut.u_obs.trace_partial),
      .trace_partial2(dut.u_obs.trace_partial2),
      .pair          (dut.u_obs.pair),
      .p1b_override  (dut.u_obs.p1b_override),
      .lk_conflict   (dut.u_obs.lk_conflict),
      .train_yield   (dut.u_obs.train_yield),
      .rd_conflict   (dut.u_obs.rd_conflict),
`else
      .block_taken   (1'b0),
      .block_taken2  (1'b0),
      .trace_hit     (1'b0),
      .trace_hit2    (1'b0),
      .trace_partial (1'b0),
      .trace_partial2(1'b0),
      .pair          (1'b0),
      .p1b_override  (1'b0),
      .lk_conflict   (1'b0),
      .train_yield   (1'b0),
      .rd_conflict   (1'b0),
`endif
      .axi_arvalid   (m_axi_arvalid),
      .axi_arready   (m_axi_arready),
      .ptw_req_valid (m_ptw_req_valid),
      .ptw_req_ready (m_ptw_req_ready),
      .reg_valid     (s_reg_valid),
      .reg_ready     (s_reg_ready)
  );

  // REGISTER PORT
  typedef enum int {
    EXPECT_NONE,
    EXPECT_VALUE,
    EXPECT_UOPS,
    EXPECT_REDIRECTS,
    EXPECT_READS,
    EXPECT_WALKS,
    EXPECT_CYCLES,
    EXPECT_COUNTER  // checked by the counter model
  } expect_t;

  typedef struct {
    bit                       write;
    bit [`LFE_REG_ADDR_W-1:0] addr;
    bit [63:0]                wdata;
    expect_t                  kind;
    bit [63:0]                value;
    string                    what;
  } reg_req_t;

  reg_req_t reg_queue[$];
  reg_req_t reg_current;
  reg_req_t reg_answer;
  bit reg_busy = 0;
  bit reg_wait = 0;
  longint unsigned release_edge = 0;

  function automatic void reg_push(bit write, bit [7:0] addr, bit [63:0] wdata, expect_t kind,
                                   bit [63:0] value, string what);
    reg_queue.push_back('{write: write, addr: addr, wdata: wdata, kind: kind, value: value,
                        what: what});
  endfunction

  function automatic bit [63:0] ctrl_value();
    return (64'(tc_disable) << `LFE_CTRL_TC_DISABLE) |
        (64'(pair_disable) << `LFE_CTRL_PAIR_DISABLE);
  endfunction

  function automatic void reg_check(reg_req_t r, bit [63:0] data);
    bit [63:0] want;
    counters.answer(r.addr, data);
    case (r.kind)
      EXPECT_NONE, EXPECT_COUNTER: return;
      EXPECT_VALUE: want = r.value;
      EXPECT_UOPS: want = check.lanes_transferred;
      EXPECT_REDIRECTS: want = check.redirects;
      EXPECT_READS: want = check.reads;
      EXPECT_WALKS: want = check.walks;
      default: begin
        want = cycle - release_edge;
        if (data + 2 >= want && data <= want + 2) return;
      end
    endcase
    if (data != want)
      board.fail($sformatf("register %s reads %0d, expected %0d", r.what, data, want));
  endfunction

  task automatic reg_drive(reg_req_t r);
    reg_current = r;
    reg_busy    = 1;
    s_reg_valid <= 1'b1;
    s_reg_write <= r.write;
    s_reg_addr  <= r.addr;
    s_reg_wdata <= r.wdata;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_busy = 0;
      reg_wait = 0;
      s_reg_valid <= 1'b0;
      s_reg_write <= 1'b0;
      s_reg_addr  <= '0;
      s_reg_wdata <= '0;
      if (rst_release) begin
        release_edge = cycle + 1;
        // CTRL is written in every run, right behind the first read unless TC_DISABLE must hold
        // from the first cycle, so that no run depends on the reset value of PAIR_DISABLE.
        if (tc_disable) begin
          reg_drive('{write: 1, addr: `LFE_REG_CTRL, wdata: ctrl_value(), kind: EXPECT_VALUE,
                    value: 0, what: "CTRL write"});
        end else begin
          reg_drive('{write: 0, addr: `LFE_REG_HART_ID, wdata: 0, kind: EXPECT_VALUE,
                    value: 64'(hart_id), what: "HART_ID"});
          reg_push(1, `LFE_REG_CTRL, ctrl_value(), EXPECT_VALUE, 0, "CTRL write");
        end
        first_reg = 1;
      end
    end else begin
      if (reg_wait) begin
        reg_wait = 0;
        if (!m_reg_rvalid) board.fail($sformatf("register %s: no response", reg_answer.what));
        else reg_check(reg_answer, m_reg_rdata);
      end
      if (first_reg) begin
        first_reg = 0;
        if (!s_reg_ready) board.fail("register port not ready in the first cycle after reset");
      end
      if (s_reg_valid && s_reg_ready) begin
        if (reg_current.write && reg_current.addr == `LFE_REG_CTRL &&
            reg_current.wdata[`LFE_CTRL_TC_DISABLE]) begin
          if (longint'(cycle) - last_trace_hit_edge <= 16) board.reach("tc_disable_hot");
        end
        reg_answer = reg_current;
        reg_wait   = 1;
        reg_busy   = 0;
        s_reg_valid <= 1'b0;
      end

      // TC_DISABLE toggles
      // Random CTRL writes in mid-run. The register changes at once and the read at the end
      // expects the last value written. They are queued here, in the process that drains the
      // queue, so that a toggle is driven in the same cycle in every build.
      if (!hold && !finished && tc_toggle_per_mille != 0 && reg_queue.size() == 0 &&
          toggle_stream.range(999) < tc_toggle_per_mille) begin
        tc_disable = !tc_disable;
        tc_toggled = 1;
        board.reach(tc_disable ? "tc_disable_set" : "tc_disable_cleared");
        reg_push(1, `LFE_REG_CTRL, ctrl_value(), EXPECT_VALUE, 0, "CTRL toggle");
      end

      // PAIR_DISABLE toggles
      // The same, from a stream of their own, so that a run keeps its TC_DISABLE toggles.
      if (!hold && !finished && pair_toggle_per_mille != 0 && reg_queue.size() == 0 &&
          pair_toggle_stream.range(999) < pair_toggle_per_mille) begin
        pair_disable = !pair_disable;
        pair_toggled = 1;
        board.reach(pair_disable ? "pair_disable_set" : "pair_disable_cleared");
        reg_push(1, `LFE_REG_CTRL, ctrl_value(), EXPECT_VALUE, 0, "CTRL pair toggle");
      end

      if (!reg_busy && reg_queue.size() != 0) reg_drive(reg_queue.pop_front());
    end
  end

  // TRACE CLEARS AT THE REGISTER PORT
  // Only a write that turns TC_DISABLE on clears the trace cache. A write of 1 over 1 finds no
  // line to clear, so it earns the redirect bound no allowance.
  bit ctrl_tc_written = 0;
  always @(posedge clk) begin
    if (!rst_n || board == null) ctrl_tc_written = 0;
    else if (s_reg_valid && s_reg_ready && s_reg_write && s_reg_addr == `LFE_REG_CTRL) begin
      if (s_reg_wdata[`LFE_CTRL_TC_DISABLE] && !ctrl_tc_written) begin
        board.trace_clear_edge = longint'(cycle);
      end
      ctrl_tc_written = s_reg_wdata[`LFE_CTRL_TC_DISABLE];
    end
  end

  // TC_DISABLE PULSES AFTER BRANCH REDIRECTS
  // After a Branch redirect to the start of a trace block, TC_DISABLE is set and cleared again
  // by writes accepted tc_pulse_set and tc_pulse_clear edges after the redirect, so that the
  // selected line is cleared before it is read. With tc_pulse_beats the L2 model holds the
  // beats of every fill in flight until that edge, so that their installs meet the restart.
  // With tc_pulse_row_min the last beats of the fills in flight come in a row instead, from an
  // edge drawn between tc_pulse_row_min and tc_pulse_row_max after the redirect.
  int tc_pulse_set = 0;
  int tc_pulse_clear = 6;
  int tc_pulse_beats = 0;
  int tc_pulse_row_min = 0;
  int tc_pulse_row_max = 0;
  int tc_pulse_pct = 100;
  bit pulse_active = 0;
  longint unsigned pulse_edge = 0;
  lfe_tb_random pulse_stream;

  initial begin
    int knob;
    if ($value$plusargs("tc_pulse_set=%d", knob)) tc_pulse_set = knob;
    if ($value$plusargs("tc_pulse_clear=%d", knob)) tc_pulse_clear = knob;
    if ($value$plusargs("tc_pulse_beats=%d", knob)) tc_pulse_beats = knob;
    if ($value$plusargs("tc_pulse_row_min=%d", knob)) tc_pulse_row_min = knob;
    if ($value$plusargs("tc_pulse_row_max=%d", knob)) tc_pulse_row_max = knob;
    if (tc_pulse_row_max < tc_pulse_row_min) tc_pulse_row_max = tc_pulse_row_min;
    if ($value$plusargs("tc_pulse_pct=%d", knob)) tc_pulse_pct = knob;
  end

  always @(posedge clk) begin
    if (!rst_n || board == null) begin
      pulse_active = 0;
    end else begin
      // drawn from the run's seed, which the test sequence has set by the first edge
      if (pulse_stream == null) pulse_stream = new(seed, 6);
      if (pulse_active && s_reg_valid && s_reg_ready && s_reg_write &&
          s_reg_addr == `LFE_REG_CTRL && !s_reg_wdata[`LFE_CTRL_TC_DISABLE]) begin
        board.tc_pulse_clear_edge = longint'(cycle);
        pulse_active = 0;
      end
      if (tc_pulse_set >= 2 && !pulse_active && !hold && !finished && s_redirect_valid &&
          s_redirect_ftq_valid && s_redirect_kind == `LFE_RDR_BRANCH &&
          backend.trace_starts.exists(s_redirect_target) && reg_queue.size() == 0 &&
          !reg_busy && pulse_stream.range(99) < tc_pulse_pct) begin
        pulse_active = 1;
        pulse_edge = cycle;
        board.tc_pulse_redirect = longint'(cycle);
        board.reach("tc_pulse");
      end
      // +trace lists the ports for 24 edges after each pulse's redirect
      if (backend.trace && pulse_edge != 0 && cycle - pulse_edge <= 24) begin
        $display("@%0d pulse +%0d ar %0d%0d %h r %0d id %0d last %0d ctrl %0d %h ready %0d%0d uop %0d%0d %h",
                 cycle, cycle - pulse_edge, m_axi_arvalid, m_axi_arready, m_axi_araddr,
                 m_axi_rvalid, m_axi_rid, m_axi_rlast, s_reg_valid && s_reg_ready, s_reg_wdata,
                 s_fencei_ready, s_inval_ready, m_uop_valid[0], m_uop_ready,
                 m_uop_pc[`LFE_VA_W-1:0]);
      end
    end
  end

  // A write queued at the falling edge before edge n is driven at n and accepted at n + 1.
  always @(negedge clk) begin
    int row_start;
    if (pulse_active) begin
      if (cycle - pulse_edge == 64'(tc_pulse_set - 1)) begin
        tc_toggled = 1;
        backend.trace_starts.delete();
        reg_push(1, `LFE_REG_CTRL, ctrl_value() | (64'(1) << `LFE_CTRL_TC_DISABLE), EXPECT_VALUE, 0,
                 "CTRL pulse set");
      end
      if (cycle - pulse_edge == 64'(tc_pulse_clear - 1)) begin
        reg_push(1, `LFE_REG_CTRL, ctrl_value(), EXPECT_VALUE, 0, "CTRL pulse clear");
      end
      if (cycle - pulse_edge == 1 && tc_pulse_beats != 0) begin
        l2.hold_beats(pulse_edge + 64'(tc_pulse_beats - 1));
      end
      if (cycle - pulse_edge == 1 && tc_pulse_row_min >= 2) begin
        row_start = pulse_stream.range(tc_pulse_row_max, tc_pulse_row_min);
        l2.land_in_row(pulse_edge + 64'(row_start - 1));
      end
    end
  end

  // FENCE.I REDIRECTS WITH EVERY FILL BUFFER TAKEN
  // When the After redirect of a fence.i finds four reads in flight, the L2 model drives the
  // first last beat among them fence_beat_at edges after the redirect and holds the others
  // behind it, so that one buffer is freed while the first block waits for it.
  int fence_beat_at = 0;
  longint unsigned fence_redirect_edge = 0;

  initial begin
    int knob;
    if ($value$plusargs("fence_beat_at=%d", knob)) fence_beat_at = knob;
  end

  always @(posedge clk) begin
    if (rst_n && board != null && s_redirect_valid && s_redirect_kind == `LFE_RDR_AFTER &&
        board.fencei_edge >= 0 && longint'(cycle) - board.fencei_edge <= 2) begin
      fence_redirect_edge = cycle;
    end
  end

  always @(negedge clk) begin
    if (fence_beat_at >= 2 && fence_redirect_edge != 0 && cycle - fence_redirect_edge == 1 &&
        reads_in_flight >= 3'(`LFE_IC_FILL_BUFS)) begin
      l2.land_first(fence_redirect_edge + 64'(fence_beat_at - 1));
      board.reach("fence_beat_placed");
    end
  end

  // LAST BEATS AFTER BACK-END REDIRECTS
  // At every redirect the L2 model drives the last beats of the reads in flight so that they
  // come at distinct edges from redirect_beat_min to redirect_beat_max edges after it. Their
  // installs then fall due while the first block of the new path is looked up and read.
  int redirect_beat_min = 0;
  int redirect_beat_max = 0;
  longint unsigned beat_redirect_edge = 0;

  initial begin
    int knob;
    if ($value$plusargs("redirect_beat_min=%d", knob)) redirect_beat_min = knob;
    if ($value$plusargs("redirect_beat_max=%d", knob)) redirect_beat_max = knob;
    if (redirect_beat_max < redirect_beat_min) redirect_beat_max = redirect_beat_min;
  end

  always @(posedge clk) begin
    if (rst_n && board != null && s_redirect_valid) beat_redirect_edge = cycle;
  end

  always @(negedge clk) begin
    if (redirect_beat_min >= 2 && beat_redirect_edge != 0 && cycle - beat_redirect_edge == 1 &&
        l2.in_flight() != 0) begin
      l2.land_between(beat_redirect_edge + 64'(redirect_beat_min - 1),
                      beat_redirect_edge + 64'(redirect_beat_max - 1));
      board.reach("redirect_beats_placed");
    end
  end

  // FIRST-CYCLE INVALIDATION
  always @(posedge clk) begin
    if (!rst_n) begin
      first_inval_valid <= rst_release && first_cycle_access;
      first_inval_addr  <= `LFE_PA_W'(64'h8000_0000);
    end else begin
      if (first_inval_valid && !s_inval_ready) begin
        board.fail("invalidate port not ready in the first cycle after reset");
      end
      first_inval_valid <= 1'b0;
    end
  end

  // L2 INVALIDATIONS FOR STORES INTO FETCHED LINES, AND PATCHES BY ANOTHER CORE
  // The back end queues them at the rising edge and the L2 model reads its queue there too,
  // so they are handed over at the falling edge. At the rising edge the hand-over would
  // depend on which of the two processes the simulator runs first.
  always @(negedge clk) begin
    store_t patch;
    while (backend.inval_requests.size() != 0)
    l2.invalidate(backend.inval_requests.pop_front() [`LFE_PA_W-1:0]);
    while (backend.patch_requests.size() != 0) begin
      patch = backend.patch_requests.pop_front();
      l2.patch(patch.addr[`LFE_PA_W-1:0], patch.data, patch.bytes);
    end
    if (board != null) board.patches_done = int'(l2.patches_done);
  end

  // port events that make a fill in flight stale, for the L2 model's duplicate-read check
  always @(posedge clk) begin
    if (rst_n && s_fencei_valid && s_fencei_ready) l2.fencei_accepted();
    if (rst_n && s_inval_valid && s_inval_ready) l2.line_invalidated(s_inval_addr);
  end

  // MID-TRAFFIC RESET
  // A run makes +reset_count resets, the first at +reset_at and each next one at least
  // +reset_every cycles later, and each holds rst_n low for +reset_length cycles. A reset waits
  // for a fill and a walk in flight with +reset_busy. With +reset_trace it waits up to half of
  // +reset_every for trace reads in two cycles running, which make a read in the reset cycle
  // likely.
  longint unsigned reset_at = 0;
  longint unsigned reset_every = 2000;
  longint unsigned reset_next = 0;
  int reset_count = 1;
  int resets = 0;
  bit reset_busy = 0;
  bit reset_trace = 0;
  bit reset_noise = 0;
  bit reset_done = 0;
  logic reset_due;
  logic reset_wait_met;
  logic trace_read_last = 1'b0;  // a trace read in the cycle before the last one

`ifndef LFE_TB_NO_OBS
  always @(posedge clk) trace_read_last <= dut.u_obs.trace_read;
`endif

  // The reset starts at the edge that samples the awaited state, so that rst_n is low in the
  // very next cycle.
  always_comb begin
    reset_due = rst_n && reset_at != 0 && !reset_done && cycle >= reset_next;
    reset_wait_met = !reset_busy || (fill_in_flight && walk_in_flight);
`ifndef LFE_TB_NO_OBS
    if (reset_trace && cycle < reset_next + reset_every / 2)
      reset_wait_met &= dut.u_obs.trace_read && trace_read_last;
`endif
    reset_start = reset_due && reset_wait_met;
  end

  always @(posedge clk) begin
    if (reset_start) begin
      $display("%s: reset at cycle %0d (fill %0d, walk %0d)", board.name, cycle, fill_in_flight,
               walk_in_flight);
      resets <= resets + 1;
      reset_done <= resets + 1 >= reset_count;
      reset_next <= cycle + reset_every;
    end else if (reset_due && cycle > reset_next + 20000) begin
      board.fail("no cycle with a fill and a walk outstanding for the reset");
      reset_done <= 1;
    end
  end

  // RANDOM INPUTS IN RESET
  // With +reset_noise every input that carries a transfer or its payload is driven at random
  // while rst_n is low, after the edge's own sampling. The values are released at the edge that
  // ends the reset, where the models drive their first values again.
  lfe_tb_random noise_stream;
  logic [1023:0] noise;
  bit noise_forced = 0;

  always @(negedge clk) begin
    if (!rst_n && reset_noise && resets != 0) begin
      if (noise_stream == null) noise_stream = new(seed, 6);
      for (int word = 0; word < 32; word++) noise[word*32+:32] = noise_stream.next();
      force s_redirect_valid = noise[0];
      force s_redirect_kind = noise[8+:`LFE_RDR_KIND_W];
      force s_redirect_ftq_valid = noise[1];
      force s_redirect_ftq_idx = noise[16+:`LFE_FTQ_IDX_W];
      force s_redirect_slot = noise[24+:`LFE_SLOT_W];
      force s_redirect_pc = noise[64+:`LFE_VA_W];
      force s_redirect_rvc = noise[2];
      force s_redirect_xfer = noise[32+:`LFE_XFER_W];
      force s_redirect_taken = noise[3];
      force s_redirect_target = noise[128+:`LFE_VA_W];
      force s_commit_valid = noise[4];
      force s_commit_ftq_idx = noise[40+:`LFE_FTQ_IDX_W];
      force s_commit_second = noise[5];
      force s_ctx_priv = noise[48+:`LFE_PRIV_W];
      force s_ctx_satp = noise[192+:`LFE_XLEN];
      force s_fencei_valid = noise[6];
      force s_sfence_valid = noise[7];
      force s_sfence_addr_valid = noise[50];
      force s_sfence_addr = noise[256+:`LFE_VA_W];
      force s_sfence_asid_valid = noise[51];
      force s_sfence_asid = noise[320+:`LFE_ASID_W];
      force m_axi_arready = noise[52];
      force m_axi_rvalid = noise[53];
      force m_axi_rid = noise[56+:`LFE_AXI_ID_W];
      force m_axi_rdata = noise[512+:`LFE_AXI_DATA_W];
      force m_axi_rresp = noise[60+:2];
      force m_axi_rlast = noise[62];
      force s_inval_valid = noise[63];
      force s_inval_addr = noise[384+:`LFE_PA_W];
      force m_ptw_req_ready = noise[336];
      force s_ptw_resp_valid = noise[337];
      force s_ptw_resp_pte = noise[448+:`LFE_XLEN];
      force s_ptw_resp_level = noise[338+:`LFE_LVL_W];
      force s_ptw_resp_status = noise[342+:`LFE_PTW_ST_W];
      force m_uop_ready = noise[346];
      force s_reg_valid = noise[347];
      force s_reg_write = noise[348];
      force s_reg_addr = noise[352+:`LFE_REG_ADDR_W];
      force s_reg_wdata = noise[768+:`LFE_XLEN];
      noise_forced = 1;
    end
  end

  always @(posedge clk) begin
    if (noise_forced && rst_release) begin
      release s_redirect_valid;
      release s_redirect_kind;
      release s_redirect_ftq_valid;
      release s_redirect_ftq_idx;
      release s_redirect_slot;
      release s_redirect_pc;
      release s_redirect_rvc;
      release s_redirect_xfer;
      release s_redirect_taken;
      release s_redirect_target;
      release s_commit_valid;
      release s_commit_ftq_idx;
      release s_commit_second;
      release s_ctx_priv;
      release s_ctx_satp;
      release s_fencei_valid;
      release s_sfence_valid;
      release s_sfence_addr_valid;
      release s_sfence_addr;
      release s_sfence_asid_valid;
      release s_sfence_asid;
      release m_axi_arready;
      release m_axi_rvalid;
      release m_axi_rid;
      release m_axi_rdata;
      release m_axi_rresp;
      release m_axi_rlast;
      release s_inval_valid;
      release s_inval_addr;
      release m_ptw_req_ready;
      release s_ptw_resp_valid;
      release s_ptw_resp_pte;
      release s_ptw_resp_level;
      release s_ptw_resp_status;
      release m_uop_ready;
      release s_reg_valid;
      release s_reg_write;
      release s_reg_addr;
      release s_reg_wdata;
      noise_forced = 0;
    end
  end

  // ONE-CYCLE RESET OVER A TRACE READ
  int reset_edges = 0;  // edges of the present reset so far

  always @(posedge clk) begin
    if (rst_n) begin
      reset_edges = 0;
    end else begin
      reset_edges++;
`ifndef LFE_TB_NO_OBS
      if (board != null && rst_release && reset_edges == 1 && dut.u_obs.trace_read)
        board.reach("short_reset_trace_read");
`endif
    end
  end

  // TEST SEQUENCE

  initial begin
    hold = 1'b0;
    hart_id = 16'h0005;
    if (!$value$plusargs("name=%s", name)) name = "test";
    if (!$value$plusargs("stream=%s", stream_file)) $fatal(1, "no +stream= file");
    if (!$value$plusargs("image=%s", image_file)) $fatal(1, "no +image= file");

    // random streams
    seed = $urandom;
    backend.stream = new(seed, 1);
    l2.stream = new(seed, 2);
    ptw.stream = new(seed, 3);
    toggle_stream = new(seed, 4);
    pair_toggle_stream = new(seed, 5);

    mem = new();
    mem.load_image(image_file);
    gold = new();
    gold.load(stream_file);
    board = new(gold, mem);
    board.name = name;
    l2.mem = mem;
    ptw.mem = mem;
    backend.board = board;
    check.board = board;
    counters.board = board;
    watchdog.board = board;
    measure.board = board;
    cover_points.board = board;

    // knobs
    if ($value$plusargs("ready_pct=%d", value)) backend.ready_pct = value;
    if ($value$plusargs("resolve_min=%d", value)) backend.resolve_min = value;
    if ($value$plusargs("resolve_max=%d", value)) backend.resolve_max = value;
    if ($value$plusargs("commit_min=%d", value)) backend.commit_min = value;
    if ($value$plusargs("commit_max=%d", value)) backend.commit_max = value;
    if ($value$plusargs("interrupt_per_mille=%d", value)) backend.interrupt_per_mille = value;
    if ($test$plusargs("interrupt_first_slot")) backend.interrupt_first_slot = 1;
    if ($value$plusargs("fence_per_mille=%d", value)) backend.fence_per_mille = value;
    if ($test$plusargs("fencei_on_fill")) backend.fencei_on_fill = 1;
    if ($test$plusargs("sfence_on_walk")) backend.sfence_on_walk = 1;
    if ($test$plusargs("sfence_on_fill")) backend.sfence_on_fill = 1;
    if ($value$plusargs("fence_kind=%d", value)) backend.fence_kind = value;
    if ($value$plusargs("redirect_meet_pct=%d", value)) backend.redirect_meet_pct = value;
    if ($value$plusargs("cold_redirect_pct=%d", value)) backend.cold_redirect_pct = value;
    if ($test$plusargs("after_at_site")) backend.after_at_site = 1;
    if ($test$plusargs("remote_patch")) backend.remote_patch = 1;
    if ($value$plusargs("stall_every=%d", value)) backend.stall_every = value;
    if ($value$plusargs("stall_length=%d", value)) backend.stall_length = value;
    if ($value$plusargs("redirect_ready_pct=%d", value)) backend.redirect_ready_pct = value;
    if ($value$plusargs("tc_toggle_per_mille=%d", value)) tc_toggle_per_mille = value;
    if ($test$plusargs("expect_stale_walk")) expect_stale_walk = 1;
    if ($test$plusargs("no_dup_read_check")) l2.dup_read_check = 0;
    if ($value$plusargs("require_cover=%s", text)) begin
      foreach (text[i]) if (text[i] == ",") text[i] = " ";
      while (text.len() != 0) begin
        value = 0;
        while (value < text.len() && text[value] != " ") value++;
        required_covers.push_back(text.substr(0, value - 1));
        text = value < text.len() ? text.substr(value + 1, text.len() - 1) : "";
      end
    end
    if ($value$plusargs("l2_min=%d", value)) l2.min_latency = value;
    if ($value$plusargs("l2_max=%d", value)) l2.max_latency = value;
    if ($value$plusargs("ar_ready_pct=%d", value)) l2.ar_ready_pct = value;
    if ($value$plusargs("beat_gap_pct=%d", value)) l2.beat_gap_pct = value;
    if ($value$plusargs("interleave=%d", value)) l2.interleave = value != 0;
    if ($value$plusargs("l2_error_pct=%d", value)) l2.error_pct = value;
    if ($value$plusargs("inval_per_mille=%d", value)) l2.inval_per_mille = value;
    if ($value$plusargs("inval_inflight_pct=%d", value)) l2.inval_inflight_pct = value;
    if ($value$plusargs("ptw_min=%d", value)) ptw.min_latency = value;
    if ($value$plusargs("ptw_max=%d", value)) ptw.max_latency = value;
    if ($value$plusargs("ptw_ready_pct=%d", value)) ptw.ready_pct = value;
    if ($value$plusargs("force_error_first=%d", value)) force_error_first = value;
    if ($value$plusargs("reset_at=%d", value)) reset_at = longint'(value);
    reset_next = reset_at;
    if ($value$plusargs("reset_length=%d", value)) reset_length = value;
    if ($value$plusargs("reset_count=%d", value)) reset_count = value;
    if ($value$plusargs("reset_every=%d", value)) reset_every = longint'(value);
    if ($test$plusargs("reset_busy")) reset_busy = 1;
    if ($test$plusargs("reset_trace")) reset_trace = 1;
    if ($test$plusargs("reset_noise")) reset_noise = 1;
`ifdef LFE_TB_NO_OBS
    if (reset_trace) board.fail("+reset_trace needs the observation points");
`endif
    if (reset_length < 1) board.fail("+reset_length is below one cycle");
    if ($value$plusargs("idle_limit=%d", value)) watchdog.idle_limit = longint'(value);
    if ($value$plusargs("budget=%d", value)) watchdog.budget = longint'(value);
    if ($test$plusargs("tc_disable")) tc_disable = 1;
    if ($test$plusargs("pair_enable")) pair_disable = 0;
    if ($test$plusargs("pair_disable")) pair_disable = 1;
    if ($value$plusargs("pair_toggle_per_mille=%d", value)) pair_toggle_per_mille = value;
    if ($test$plusargs("pair_redirect")) backend.pair_redirect = 1;
    if ($test$plusargs("trace")) backend.trace = 1;
    if ($value$plusargs("obs_from=%d", value)) obs_from = longint'(value);
    if ($value$plusargs("obs_to=%d", value)) obs_to = longint'(value);
    if ($test$plusargs("no_direction_check")) backend.direction_check = 0;
    if ($test$plusargs("no_first_cycle_access")) first_cycle_access = 0;
    if ($test$plusargs("measure")) measure_run = 1;
    // Under the measurement conditions every entry that is due commits, up to two per cycle.
    if (measure_run) backend.commit_two_pct = 100;
    if ($value$plusargs("commit_two_pct=%d", value)) backend.commit_two_pct = value;
    if ($test$plusargs("require_ras_checks")) require_ras_checks = 1;
    backend.first_cycle_access = first_cycle_access;
`ifdef LFE_TB_NO_OBS
    check.check_history = 0;
`endif
`ifdef LFE_TB_COUNTERS
    counters.enabled = 1;
`endif
`ifdef LFE_TB_PAIRS
    backend.commit_pairs = 1;
`ifdef LFE_TB_PAIR_OBS
    counters.pairs = 1;
    measure.pairs_built = 1;
`endif
`else
    if (!pair_disable || pair_toggle_per_mille != 0 || backend.pair_redirect)
      board.fail("the pair checks are not built in (DV_PAIR_CHECK)");
`endif

    // directed AXI error on the first demand fills of the program
    for (int i = 0; i < force_error_first; i++) begin
      l2.force_error(`LFE_PA_W'(gold.records[0].pc + 64'(i * `LFE_IC_LINE_BYTES)));
    end

    $display("%s: %0d golden instructions, seed %0d", name, gold.size(), seed);

    wait (finished === 1'b1);

    // Rename is held after the program ends, so the stall count of a measurement is read
    // before the hold.
    if (measure_run) begin
      reg_push(0, `LFE_REG_RENAME_STALLS, 0, EXPECT_VALUE, 0, "RENAME_STALLS at the program end");
      wait (reg_queue.size() == 0 && !reg_busy && !reg_wait);
    end
    hold = 1'b1;
    repeat (400) @(posedge clk);

    // COUNTERS
    wait (reg_queue.size() == 0 && !reg_busy && !reg_wait);
`ifdef LFE_TB_COUNTERS
    // The exact counts need ports that have gone quiet, so that no fill or walk is half done.
    for (
        int i = 0;
        i < 2000 && (m_axi_arvalid || fill_in_flight || m_ptw_req_valid || walk_in_flight);
        i++
    ) begin
      @(posedge clk);
    end
    if (m_axi_arvalid || fill_in_flight || m_ptw_req_valid || walk_in_flight)
      board.fail("the fill and walk ports never went quiet for the counter check");
    for (int i = 0; i < counters.count(); i++) begin
      reg_push(0, `LFE_REG_CYCLES + 8'(8 * i), 0, EXPECT_COUNTER, 0, "counter");
    end
    wait (reg_queue.size() == 0 && !reg_busy && !reg_wait);
    counters.relate(tc_disable && !tc_toggled, pair_disable && !pair_toggled);
`endif
    reg_push(0, `LFE_REG_HART_ID, 0, EXPECT_VALUE, 64'(hart_id), "HART_ID");
    reg_push(0, `LFE_REG_CTRL, 0, EXPECT_VALUE, ctrl_value(), "CTRL");
`ifndef LFE_TB_COUNTERS
    reg_push(0, `LFE_REG_UOPS, 0, EXPECT_UOPS, 0, "UOPS");
    reg_push(0, `LFE_REG_REDIRECTS, 0, EXPECT_REDIRECTS, 0, "REDIRECTS");
    reg_push(0, `LFE_REG_IC_MISSES, 0, EXPECT_READS, 0, "IC_MISSES");
    reg_push(0, `LFE_REG_ITLB_MISSES, 0, EXPECT_WALKS, 0, "ITLB_MISSES");
    reg_push(0, `LFE_REG_CYCLES, 0, EXPECT_CYCLES, 0, "CYCLES");
    if (!tc_toggled) reg_push(0, `LFE_REG_TC_HITS, 0, EXPECT_VALUE, 0, "TC_HITS");
`endif
    reg_push(1, `LFE_REG_HART_ID, 64'hffff, EXPECT_VALUE, 0, "HART_ID write");
    reg_push(0, `LFE_REG_HART_ID, 0, EXPECT_VALUE, 64'(hart_id), "HART_ID after a write");
    reg_push(0, 8'h30, 0, EXPECT_VALUE, 0, "undefined offset");
    reg_push(1, `LFE_REG_CTRL, 64'hffff_fff0 | ctrl_value(), EXPECT_VALUE, 0, "CTRL write");
    reg_push(0, `LFE_REG_CTRL, 0, EXPECT_VALUE, ctrl_value(), "CTRL after a write");
    wait (reg_queue.size() == 0 && !reg_busy && !reg_wait);
    repeat (2) @(posedge clk);

    // RESULT
    if (board.uops_checked == 0) board.fail("no micro-op was checked");
    if (backend.fencei_on_fill && board.fencei_during_fill == 0)
      board.fail("no fence.i met a fill");
    if (backend.sfence_on_walk && board.sfence_during_walk == 0)
      board.fail("no ASID sfence.vma met a walk");
    if (force_error_first != 0 && board.replays == 0) board.fail("no access fault was replayed");
    if (l2.inval_inflight_pct != 0 && l2.invals_inflight == 0)
      board.fail("no invalidation met a fill");
    if (reset_at != 0 && !reset_done) board.fail("the mid-traffic reset never happened");
    if (expect_stale_walk && board.reached("stale_walk") == 0)
      board.fail("no sfence.vma by address met a walk that it covers");
    if (expect_stale_walk && board.reached("stale_walk_reissued") == 0)
      board.fail("no walk made stale by an sfence.vma was issued again");
    if (tc_toggle_per_mille != 0 && board.reached("tc_disable_set") == 0)
      board.fail("TC_DISABLE was never set in mid-run");
    if (pair_toggle_per_mille != 0 && board.reached("pair_disable_set") == 0)
      board.fail("PAIR_DISABLE was never set in mid-run");
`ifndef LFE_TB_NO_OBS
    board.reach("fence_with_queued_line", int'(lfe_obs_pkg::fence_queued_lines));
    board.reach("redirect_over_line_end_scan", int'(lfe_obs_pkg::flush_meets_scan));
`endif
    foreach (required_covers[i]) begin
      if (board.reached(required_covers[i]) == 0)
        board.fail($sformatf("cover %s was never reached", required_covers[i]));
    end
    if (require_ras_checks) begin
`ifdef LFE_TB_RAS_OBS
      if (board.ras_checked == 0) board.fail("no return-stack check ran");
`else
      board.fail("the return-stack check is not built in");
`endif
    end
    measure.check_overrides(name);
    if (board.bound_checked == 0) board.fail("no redirect bound was checked");
    if (check.check_history && board.redirect_count[`LFE_RDR_BRANCH] + board.redirect_count[`LFE_RDR_AFTER] +
        board.redirect_count[`LFE_RDR_AT] != 0 && board.hist_checked == 0) begin
      board.fail("no history check ran");
    end
    l2.report();
    ptw.report();
    $display(
        "%s: %0d micro-ops checked, %0d committed, redirects branch %0d after %0d at %0d, %0d replays",
        name, board.uops_checked, board.uops_committed, board.redirect_count[`LFE_RDR_BRANCH],
        board.redirect_count[`LFE_RDR_AFTER], board.redirect_count[`LFE_RDR_AT], board.replays);
    $display(
        "%s: %0d bound checks (%0d on trace hits), %0d history checks, %0d fresh-line checks, %0d fresh-translation checks",
        name, board.bound_checked, board.trace_bound_checked, board.hist_checked, board.fresh_checked,
        board.tlb_checked);
    $display("%s: %0d fence.i during a fill, %0d ASID sfence.vma during a walk", name,
             board.fencei_during_fill, board.sfence_during_walk);
    $display("%s: %0d AR reads, %0d of their lines later delivered on the correct path", name,
             l2.reads, board.reached("ar_read_later_delivered"));
`ifdef LFE_TB_RAS_OBS
    $display("%s: %0d return-stack checks", name, board.ras_checked);
`endif
    foreach (board.covers[what]) $display("%s: COVER %s %0d", name, what, board.covers[what]);
`ifdef LFE_TB_COUNTERS
    counters.report(name);
`endif
    if (measure_run) measure.report(tc_disable, pair_disable);
    if (board.errors != 0) $fatal(1, "TEST FAILED %s: %0d errors", name, board.errors);
    $display("TEST PASSED %s", name);
    $finish;
  end

endmodule
