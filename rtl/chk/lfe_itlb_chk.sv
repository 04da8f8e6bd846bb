// Assertions for the ITLB: walker and sfence.vma handshakes, lookup outcome, flushes.
`include "lfe_defs.vh"

module lfe_itlb_chk (
    input wire clk,
    input wire rst_n,

    input wire                        s_redirect_valid,
    // only the mode field is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [       `LFE_XLEN-1:0] s_ctx_satp,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                        lk_valid,
    input wire                        lk_hit,
    input wire                        lk_fault,
    input wire [      `LFE_EXC_W-1:0] lk_exc,
    input wire [       `LFE_VA_W-1:0] lk_va,
    input wire [       `LFE_PA_W-1:0] lk_pa,
    input wire                        lk_miss_event,
    input wire                        pf_lk_valid,
    input wire [       `LFE_VA_W-1:0] pf_lk_va,
    input wire                        pf_lk_hit,
    input wire [       `LFE_PA_W-1:0] pf_lk_pa,
    input wire                        s_sfence_valid,
    input wire                        s_sfence_ready,
    input wire                        s_sfence_addr_valid,
    input wire [       `LFE_VA_W-1:0] s_sfence_addr,
    input wire                        s_sfence_asid_valid,
    input wire [     `LFE_ASID_W-1:0] s_sfence_asid,
    input wire                        m_ptw_req_valid,
    input wire                        m_ptw_req_ready,
    input wire [      `LFE_VPN_W-1:0] m_ptw_req_vpn,
    input wire [`LFE_SATP_MODE_W-1:0] m_ptw_req_mode,
    input wire [      `LFE_PPN_W-1:0] m_ptw_req_root_ppn,
    input wire [     `LFE_ASID_W-1:0] m_ptw_req_asid,
    input wire                        s_ptw_resp_valid,
    input wire [   `LFE_PTW_ST_W-1:0] s_ptw_resp_status,
    input wire                        miss_event,

    // internal state
    input wire [`LFE_ITLB_ENTRIES-1:0] entry_valid_reg,
    input wire [`LFE_ITLB_ENTRIES-1:0] victim_rr_reg,
    input wire [ `LFE_SATP_MODE_W-1:0] ctx_mode_reg,
    input wire                         walk_stale_reg,
    input wire                         fault_valid_reg
);

  // CHECK ENABLE
  // The checks are off until rst_n has also been high at a falling edge. The edge that ends a
  // reset samples the reset cycle, and a simulator that reads rst_n after that edge finds it high.
  logic live_reg = 1'b0;
  logic live;

  always @(negedge clk) live_reg <= rst_n;

  assign live = rst_n && live_reg;

  logic walk_outstanding;  // accepted by the walker, no response yet

  wire  walk_accept = m_ptw_req_valid && m_ptw_req_ready;
  wire  walk_busy = walk_outstanding || m_ptw_req_valid;
  wire  sfence_accept = s_sfence_valid && s_sfence_ready;
  wire  sfence_all = sfence_accept && !s_sfence_addr_valid && !s_sfence_asid_valid;
  wire  lk_miss = lk_valid && !lk_hit && !lk_fault;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_outstanding <= 1'b0;
    end else if (walk_accept) begin
      walk_outstanding <= 1'b1;
    end else if (s_ptw_resp_valid) begin
      walk_outstanding <= 1'b0;
    end
  end

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_ptw_req_valid && !s_sfence_ready && !miss_event);

  // WALKER HANDSHAKE
  a_req_stable :
  assert property (@(posedge clk) disable iff (!live)
      m_ptw_req_valid && !m_ptw_req_ready |=> m_ptw_req_valid
      && $stable(
      m_ptw_req_vpn
  ) && $stable(
      m_ptw_req_mode
  ) && $stable(
      m_ptw_req_root_ppn
  ) && $stable(
      m_ptw_req_asid
  ));

  a_one_walk :
  assert property (@(posedge clk) disable iff (!live) walk_outstanding |-> !m_ptw_req_valid);

  a_resp_expected :
  assert property (@(posedge clk) disable iff (!live) s_ptw_resp_valid |-> walk_outstanding);

  a_resp_status :
  assert property (@(posedge clk) disable iff (!live)
      s_ptw_resp_valid |-> s_ptw_resp_status != 2'd3);

  a_miss_event :
  assert property (@(posedge clk) disable iff (!live) miss_event == walk_accept);

  a_req_mode :
  assert property (@(posedge clk) disable iff (!live)
      m_ptw_req_valid |-> m_ptw_req_mode == `LFE_SATP_SV39 || m_ptw_req_mode == `LFE_SATP_SV48);

  // SFENCE.VMA HANDSHAKE
  a_sfence_stable :
  assert property (@(posedge clk) disable iff (!live)
      s_sfence_valid && !s_sfence_ready |=> s_sfence_valid
      && $stable(
      s_sfence_addr_valid
  ) && $stable(
      s_sfence_addr
  ) && $stable(
      s_sfence_asid_valid
  ) && $stable(
      s_sfence_asid
  ));

  a_sfence_ready :
  assert property (@(posedge clk) rst_n |-> s_sfence_ready);

  a_sfence_all_flush :
  assert property (@(posedge clk) disable iff (!live)
      sfence_all |=> entry_valid_reg == '0 && !fault_valid_reg);

  a_sfence_all_stale :
  assert property (@(posedge clk) disable iff (!live)
      sfence_all && walk_busy && !s_ptw_resp_valid |=> walk_stale_reg);

  a_stale_busy :
  assert property (@(posedge clk) disable iff (!live) walk_stale_reg |-> walk_busy);

  // LOOKUP OUTCOME
  a_lk_one_hot :
  assert property (@(posedge clk) disable iff (!live) !(lk_hit && lk_fault));

  a_lk_idle :
  assert property (@(posedge clk) disable iff (!live) !lk_valid |-> !lk_hit && !lk_fault);

  a_lk_exc :
  assert property (@(posedge clk) disable iff (!live)
      lk_fault ? (lk_exc == `LFE_EXC_ACCESS || lk_exc == `LFE_EXC_PAGE) :
                 (lk_exc == `LFE_EXC_NONE));

  a_lk_miss_walks :
  assert property (@(posedge clk) disable iff (!live)
      lk_miss && !walk_busy && !s_redirect_valid && !sfence_accept |=> m_ptw_req_valid);

  a_lk_miss_event :
  assert property (@(posedge clk) disable iff (!live) lk_miss_event == lk_miss);

  // PREFETCH PORT
  // The prefetch port agrees with the fetch port on the same page, and never walks.
  a_pf_idle :
  assert property (@(posedge clk) disable iff (!live) !pf_lk_valid |-> !pf_lk_hit);

  a_pf_same_page :
  assert property (@(posedge clk) disable iff (!live)
      lk_valid && pf_lk_valid && (lk_va[`LFE_VA_W-1:12] == pf_lk_va[`LFE_VA_W-1:12]) |->
      (pf_lk_hit == lk_hit) &&
      (!pf_lk_hit || (pf_lk_pa[`LFE_PA_W-1:12] == lk_pa[`LFE_PA_W-1:12])));

  a_pf_offset :
  assert property (@(posedge clk) disable iff (!live)
      pf_lk_hit |-> pf_lk_pa[11:0] == pf_lk_va[11:0]);

  // CONTEXT AND REPLACEMENT
  a_mode_flush :
  assert property (@(posedge clk) disable iff (!live)
      s_redirect_valid && (s_ctx_satp[`LFE_SATP_MODE_LSB+:`LFE_SATP_MODE_W] != ctx_mode_reg)
      |=> entry_valid_reg == '0);

  a_redirect_clears_fault :
  assert property (@(posedge clk) disable iff (!live) s_redirect_valid |=> !fault_valid_reg);

  a_victim_one_hot :
  assert property (@(posedge clk) disable iff (!live) $onehot(victim_rr_reg));

endmodule
