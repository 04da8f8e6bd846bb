`include "lfe_defs.vh"

module lfe_tb_ptw (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        s_ptw_req_valid,
    output logic                        s_ptw_req_ready,
    input  logic [      `LFE_VPN_W-1:0] s_ptw_req_vpn,
    input  logic [`LFE_SATP_MODE_W-1:0] s_ptw_req_mode,
    input  logic [      `LFE_PPN_W-1:0] s_ptw_req_root_ppn,
    input  logic [     `LFE_ASID_W-1:0] s_ptw_req_asid,
    output logic                        m_ptw_resp_valid,
    output logic [       `LFE_XLEN-1:0] m_ptw_resp_pte,
    output logic [      `LFE_LVL_W-1:0] m_ptw_resp_level,
    output logic [   `LFE_PTW_ST_W-1:0] m_ptw_resp_status
);
  import lfe_tb_pkg::*;

  localparam int PageShift = 12;
  localparam int VpnBits = 9;
  localparam int PteBytes = 8;
  localparam int PteReservedLsb = 54;  // bits 63:54 (N, PBMT and reserved)

  lfe_tb_mem mem;
  lfe_tb_random stream;

  // KNOBS
  int unsigned min_latency = 2;  // request handshake to response, in cycles
  int unsigned max_latency = 20;
  int unsigned ready_pct = 70;

  // STATISTICS
  int unsigned walks;
  int unsigned page_faults;
  int unsigned access_faults;

  // STATE
  logic busy = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned respond_cycle = 0;
  logic [`LFE_VPN_W-1:0] vpn_reg;
  logic [`LFE_SATP_MODE_W-1:0] mode_reg;
  logic [`LFE_PPN_W-1:0] root_reg;
  logic ready_reg;
  logic resp_valid_reg;

  assign s_ptw_req_ready  = ready_reg && rst_n;
  assign m_ptw_resp_valid = resp_valid_reg && rst_n;

  function automatic void report(string name = "ptw");
    $display("%s: %0d walks, %0d page faults, %0d access faults", name, walks, page_faults,
             access_faults);
  endfunction

  // WALK
  // Follows the privileged specification's translation process, with Spike's reading of the
  // reserved fields: bits 63:54 set in any PTE, or D, A or U set in a non-leaf PTE, are a page
  // fault. Permission and A checks are left to the requester.
  function automatic void walk(
      input logic [`LFE_VPN_W-1:0] vpn, input logic [`LFE_SATP_MODE_W-1:0] mode,
      input logic [`LFE_PPN_W-1:0] root_ppn, output logic [63:0] pte,
      output logic [`LFE_LVL_W-1:0] level, output logic [`LFE_PTW_ST_W-1:0] status);
    int levels = (mode == `LFE_SATP_SV48) ? 4 : 3;
    logic [63:0] table_base = 64'(root_ppn) << PageShift;
    logic [63:0] pte_addr;
    logic [`LFE_PPN_W-1:0] ppn;

    if (mem == null) $fatal(1, "lfe_tb_ptw: mem handle not set");
    pte = '0;
    for (int i = levels - 1; i >= 0; i--) begin
      level    = `LFE_LVL_W'(i);
      pte_addr = table_base + 64'(vpn[VpnBits*i+:VpnBits]) * PteBytes;
      if (pte_addr[63:`LFE_PA_W] != '0 || !mem.contains(pte_addr)) begin
        status = `LFE_PTW_ACCESS_FAULT;
        return;
      end

      pte    = mem.read64(pte_addr);
      ppn    = pte[`LFE_PTE_PPN_LSB+:`LFE_PPN_W];
      status = `LFE_PTW_PAGE_FAULT;
      if (pte[63:PteReservedLsb] != '0) return;
      if (!pte[`LFE_PTE_V] || (!pte[`LFE_PTE_R] && pte[`LFE_PTE_W])) return;

      if (pte[`LFE_PTE_R] || pte[`LFE_PTE_X]) begin
        if (i > 0 && (ppn & ((`LFE_PPN_W'(1) << (VpnBits * i)) - 1)) != '0) return;
        status = `LFE_PTW_OK;
        return;
      end

      if (pte[`LFE_PTE_D] || pte[`LFE_PTE_A] || pte[`LFE_PTE_U]) return;
      table_base = 64'(ppn) << PageShift;
    end
    level  = `LFE_LVL_4K;
    status = `LFE_PTW_PAGE_FAULT;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return stream.range(high, low);
  endfunction

  // MAIN LOOP
  always @(posedge clk) begin
    logic [63:0] pte;
    logic [`LFE_LVL_W-1:0] level;
    logic [`LFE_PTW_ST_W-1:0] status;

    if (!rst_n) begin
      busy = 1'b0;
      ready_reg         <= 1'b0;
      resp_valid_reg    <= 1'b0;
      m_ptw_resp_pte    <= '0;
      m_ptw_resp_level  <= '0;
      m_ptw_resp_status <= '0;
    end else begin
      resp_valid_reg <= 1'b0;
      ready_reg      <= 1'b0;

      if (s_ptw_req_valid && s_ptw_req_ready) begin
        busy          = 1'b1;
        vpn_reg       = s_ptw_req_vpn;
        mode_reg      = s_ptw_req_mode;
        root_reg      = s_ptw_req_root_ppn;
        respond_cycle = cycle + 64'(pick(min_latency < 1 ? 1 : min_latency, max_latency)) - 1;
      end

      if (busy && cycle >= respond_cycle) begin
        walk(vpn_reg, mode_reg, root_reg, pte, level, status);
        busy = 1'b0;
        resp_valid_reg    <= 1'b1;
        m_ptw_resp_pte    <= pte;
        m_ptw_resp_level  <= level;
        m_ptw_resp_status <= status;
        walks++;
        if (status == `LFE_PTW_PAGE_FAULT) page_faults++;
        if (status == `LFE_PTW_ACCESS_FAULT) access_faults++;
      end else if (!busy) begin
        ready_reg <= stream.range(99) < ready_pct;
      end
    end
    cycle++;
  end

  // REQUESTER CHECKS
  property req_held;
    @(posedge clk) disable iff (!rst_n)
    s_ptw_req_valid && !s_ptw_req_ready |=> s_ptw_req_valid && $stable(
        {s_ptw_req_vpn, s_ptw_req_mode, s_ptw_req_root_ppn, s_ptw_req_asid}
    );
  endproperty

  property req_mode;
    @(posedge clk) disable iff (!rst_n)
    s_ptw_req_valid |-> s_ptw_req_mode inside {`LFE_SATP_SV39, `LFE_SATP_SV48};
  endproperty

  // Checked from the second edge of reset, because a synchronous reset clears it at the first.
  property quiet_in_reset;
    @(posedge clk) !rst_n && $past(
        !rst_n
    ) |-> !s_ptw_req_valid;
  endproperty

  a_req_held :
  assert property (req_held)
  else $error("lfe_tb_ptw: walk request changed or dropped before ready");
  a_req_mode :
  assert property (req_mode)
  else $error("lfe_tb_ptw: walk request in mode %0d", s_ptw_req_mode);
  a_quiet_in_reset :
  assert property (quiet_in_reset)
  else $error("lfe_tb_ptw: walk request valid in reset");

endmodule
