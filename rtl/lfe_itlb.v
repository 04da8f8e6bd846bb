// Instruction TLB: 48 fully associative entries in flops, with the page-walker port.
`include "lfe_defs.vh"

module lfe_itlb (
    input wire clk,
    input wire rst_n,

    // CONTEXT
    input  wire                   s_redirect_valid,
    input  wire [`LFE_PRIV_W-1:0] s_ctx_priv,
    input  wire [  `LFE_XLEN-1:0] s_ctx_satp,
    output wire [`LFE_PRIV_W-1:0] ctx_priv,
    output wire [ `LFE_CTX_W-1:0] ctx,

    // LOOKUP
    input  wire                  lk_valid,
    input  wire [ `LFE_VA_W-1:0] lk_va,
    output reg                   lk_hit,
    output reg  [ `LFE_PA_W-1:0] lk_pa,
    output reg                   lk_fault,
    output reg  [`LFE_EXC_W-1:0] lk_exc,
    output wire                  lk_miss_event, // fetch lookup without translation or fault

    // PREFETCH LOOKUP
    input  wire                 pf_lk_valid,
    input  wire [`LFE_VA_W-1:0] pf_lk_va,
    output wire                 pf_lk_hit,
    output wire [`LFE_PA_W-1:0] pf_lk_pa,

    // SFENCE.VMA
    input  wire                   s_sfence_valid,
    output wire                   s_sfence_ready,
    input  wire                   s_sfence_addr_valid,
    // Only the VPN bits of the address are compared with the entries.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `LFE_VA_W-1:0] s_sfence_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   s_sfence_asid_valid,
    input  wire [`LFE_ASID_W-1:0] s_sfence_asid,

    // PAGE WALKER
    output wire                        m_ptw_req_valid,
    input  wire                        m_ptw_req_ready,
    output wire [      `LFE_VPN_W-1:0] m_ptw_req_vpn,
    output wire [`LFE_SATP_MODE_W-1:0] m_ptw_req_mode,
    output wire [      `LFE_PPN_W-1:0] m_ptw_req_root_ppn,
    output wire [     `LFE_ASID_W-1:0] m_ptw_req_asid,
    input  wire                        s_ptw_resp_valid,
    // The walker has already checked V, R, W and the reserved bits, and D does not matter for fetch.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `LFE_XLEN-1:0] s_ptw_resp_pte,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [      `LFE_LVL_W-1:0] s_ptw_resp_level,
    input  wire [   `LFE_PTW_ST_W-1:0] s_ptw_resp_status,

    output wire miss_event
);

  localparam ENTRIES = `LFE_ITLB_ENTRIES;
  localparam VPN_W = `LFE_VPN_W;
  localparam PPN_W = `LFE_PPN_W;
  localparam ASID_W = `LFE_ASID_W;
  localparam LVL_W = `LFE_LVL_W;
  localparam MODE_W = `LFE_SATP_MODE_W;
  localparam PA_W = `LFE_PA_W;
  localparam VA_W = `LFE_VA_W;
  localparam PAGE_OFF_W = 12;
  localparam VPN_PART_W = 9;  // one page-table level
  localparam LEVELS = 4;
  localparam PPN_IN_PA_W = PA_W - PAGE_OFF_W;  // PPN bits that fit a 48-bit PA
  localparam SV39_TOP = 38;  // highest VA bit translated in Sv39
  localparam SV48_TOP = 47;

  // walk states
  localparam WALK_W = 2;
  localparam WALK_IDLE = 2'd0;
  localparam WALK_REQUEST = 2'd1;  // request valid, waiting for ready
  localparam WALK_WAIT = 2'd2;  // accepted, waiting for the response

  // CONTEXT REGISTER
  reg [`LFE_PRIV_W-1:0] ctx_priv_reg;
  reg [MODE_W-1:0] ctx_mode_reg;
  reg [ASID_W-1:0] ctx_asid_reg;
  reg [PPN_W-1:0] ctx_root_reg;

  wire [MODE_W-1:0] redirect_mode = s_ctx_satp[`LFE_SATP_MODE_LSB+:MODE_W];
  wire mode_flush = s_redirect_valid && (redirect_mode != ctx_mode_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_priv_reg <= `LFE_PRIV_M;
      ctx_mode_reg <= `LFE_SATP_BARE;
      ctx_asid_reg <= {ASID_W{1'b0}};
      ctx_root_reg <= {PPN_W{1'b0}};
    end else if (s_redirect_valid) begin
      ctx_priv_reg <= s_ctx_priv;
      ctx_mode_reg <= redirect_mode;
      ctx_asid_reg <= s_ctx_satp[`LFE_SATP_ASID_LSB+:ASID_W];
      ctx_root_reg <= s_ctx_satp[`LFE_SATP_PPN_LSB+:PPN_W];
    end
  end

  assign ctx_priv = ctx_priv_reg;
  assign ctx = {ctx_mode_reg, ctx_priv_reg, ctx_asid_reg};

  wire ctx_sv39 = (ctx_mode_reg == `LFE_SATP_SV39);
  wire ctx_sv48 = (ctx_mode_reg == `LFE_SATP_SV48);
  wire translate = (ctx_priv_reg != `LFE_PRIV_M) && (ctx_sv39 || ctx_sv48);
  wire ctx_user = (ctx_priv_reg == `LFE_PRIV_U);

  // ENTRIES
  reg [ENTRIES-1:0] entry_valid_reg;
  reg [VPN_W-1:0] entry_vpn_reg[0:ENTRIES-1];
  reg [LVL_W-1:0] entry_level_reg[0:ENTRIES-1];
  reg [PPN_W-1:0] entry_ppn_reg[0:ENTRIES-1];
  reg [ASID_W-1:0] entry_asid_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] entry_global_reg;
  reg [ENTRIES-1:0] entry_user_reg;
  reg [ENTRIES-1:0] entry_exec_reg;
  reg [ENTRIES-1:0] entry_accessed_reg;
  reg [ENTRIES-1:0] entry_sv48_reg;
  reg [ENTRIES-1:0] victim_rr_reg;  // one-hot round-robin pointer

  // An entry of a given level maps a VPN when every level above its leaf matches.
  function vpn_covers;
    input [VPN_W-1:0] entry_vpn;
    input [LVL_W-1:0] level;
    input [VPN_W-1:0] vpn;
    reg [LEVELS-1:0] part_eq;
    integer p;
    begin
      for (p = 0; p < LEVELS; p = p + 1) begin
        part_eq[p] = (entry_vpn[p*VPN_PART_W+:VPN_PART_W] == vpn[p*VPN_PART_W+:VPN_PART_W]);
      end
      vpn_covers = part_eq[3]
          && (part_eq[2] || (level == `LFE_LVL_512G))
          && (part_eq[1] || (level == `LFE_LVL_512G) || (level == `LFE_LVL_1G))
          && (part_eq[0] || (level != `LFE_LVL_4K));
    end
  endfunction

  // LOOKUP PORTS
  // Port 0 serves fetch and port 1 the prefetcher. Both compare every entry in the same cycle.
  localparam PORTS = 2;

  wire [PORTS*VA_W-1:0] port_va = {pf_lk_va, lk_va};
  wire [     PORTS-1:0] port_canonical;
  wire [     PORTS-1:0] port_bare_ok;
  wire [     PORTS-1:0] port_hit_any;
  wire [     PORTS-1:0] port_perm_ok;
  wire [     PORTS-1:0] port_pa_ok;
  wire [PORTS*PA_W-1:0] port_pa;

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      wire [ VA_W-1:0] va = port_va[port*VA_W+:VA_W];
      wire [VPN_W-1:0] vpn = va[PAGE_OFF_W+:VPN_W];

      assign port_canonical[port] = ctx_sv48 ?
          ((&va[VA_W-1:SV48_TOP]) || !(|va[VA_W-1:SV48_TOP])) :
          ((&va[VA_W-1:SV39_TOP]) || !(|va[VA_W-1:SV39_TOP]));
      assign port_bare_ok[port] = !(|va[VA_W-1:PA_W]);

      reg [ENTRIES-1:0] hit_vec;
      always @(*) begin : hit_compare
        integer i;
        for (i = 0; i < ENTRIES; i = i + 1) begin
          hit_vec[i] = entry_valid_reg[i]
              && (entry_sv48_reg[i] == ctx_sv48)
              && (entry_global_reg[i] || (entry_asid_reg[i] == ctx_asid_reg))
              && vpn_covers(entry_vpn_reg[i], entry_level_reg[i], vpn);
        end
      end

      // Page tables changed without sfence.vma can leave two entries that map one address, so
      // the lowest one is taken to keep the PA from mixing two PPNs.
      wire [ENTRIES-1:0] hit_first = hit_vec & (~hit_vec + 1'b1);

      reg [PPN_W-1:0] sel_ppn;
      reg [LVL_W-1:0] sel_level;
      reg sel_user;
      reg sel_exec;
      reg sel_accessed;
      always @(*) begin : hit_select
        integer i;
        sel_ppn = {PPN_W{1'b0}};
        sel_level = {LVL_W{1'b0}};
        sel_user = 1'b0;
        sel_exec = 1'b0;
        sel_accessed = 1'b0;
        for (i = 0; i < ENTRIES; i = i + 1) begin
          sel_ppn = sel_ppn | ({PPN_W{hit_first[i]}} & entry_ppn_reg[i]);
          sel_level = sel_level | ({LVL_W{hit_first[i]}} & entry_level_reg[i]);
          sel_user = sel_user | (hit_first[i] & entry_user_reg[i]);
          sel_exec = sel_exec | (hit_first[i] & entry_exec_reg[i]);
          sel_accessed = sel_accessed | (hit_first[i] & entry_accessed_reg[i]);
        end
      end

      // superpages take the low VPN parts from the VA
      assign port_pa[port*PA_W+:PA_W] = {
        sel_ppn[3*VPN_PART_W+:VPN_PART_W],
        (sel_level == `LFE_LVL_512G) ? va[PAGE_OFF_W+2*VPN_PART_W+:VPN_PART_W] :
            sel_ppn[2*VPN_PART_W+:VPN_PART_W],
        (sel_level[1]) ? va[PAGE_OFF_W+VPN_PART_W+:VPN_PART_W] : sel_ppn[VPN_PART_W+:VPN_PART_W],
        (sel_level != `LFE_LVL_4K) ? va[PAGE_OFF_W+:VPN_PART_W] : sel_ppn[0+:VPN_PART_W],
        va[PAGE_OFF_W-1:0]
      };
      assign port_hit_any[port] = |hit_vec;
      assign port_perm_ok[port] = sel_exec && sel_accessed && (sel_user == ctx_user);
      assign port_pa_ok[port] = !(|sel_ppn[PPN_W-1:PPN_IN_PA_W]);
    end
  endgenerate

  wire [VPN_W-1:0] lk_vpn = lk_va[PAGE_OFF_W+:VPN_W];
  wire lk_canonical = port_canonical[0];
  wire lk_bare_ok = port_bare_ok[0];
  wire hit_any = port_hit_any[0];
  wire [PA_W-1:0] hit_pa = port_pa[0+:PA_W];
  wire hit_perm_ok = port_perm_ok[0];
  wire hit_pa_ok = port_pa_ok[0];

  // PREFETCH LOOKUP
  // A prefetch takes only a translation that fetch would use as it is. Misses and faults are
  // reported as no hit, and the held walker fault is not consulted.
  wire pf_bare_ok = port_bare_ok[1];
  wire pf_translated = port_canonical[1] && port_hit_any[1] && port_perm_ok[1] && port_pa_ok[1];

  assign pf_lk_hit = pf_lk_valid && (translate ? pf_translated : pf_bare_ok);
  assign pf_lk_pa  = translate ? port_pa[PA_W+:PA_W] : pf_lk_va[PA_W-1:0];

  // held walker fault
  reg fault_valid_reg;
  reg [VPN_W-1:0] fault_vpn_reg;
  reg [ASID_W-1:0] fault_asid_reg;
  reg fault_sv48_reg;
  reg [`LFE_EXC_W-1:0] fault_exc_reg;

  wire fault_match = fault_valid_reg
      && (fault_vpn_reg == lk_vpn)
      && (fault_asid_reg == ctx_asid_reg)
      && (fault_sv48_reg == ctx_sv48);

  // outcome
  reg lk_miss;
  always @(*) begin
    lk_hit = 1'b0;
    lk_fault = 1'b0;
    lk_exc = `LFE_EXC_NONE;
    lk_pa = lk_va[PA_W-1:0];
    lk_miss = 1'b0;
    if (lk_valid) begin
      if (!translate) begin
        lk_hit   = lk_bare_ok;
        lk_fault = !lk_bare_ok;
        lk_exc   = lk_bare_ok ? `LFE_EXC_NONE : `LFE_EXC_ACCESS;
      end else if (!lk_canonical) begin
        lk_fault = 1'b1;
        lk_exc   = `LFE_EXC_PAGE;
      end else if (hit_any) begin
        lk_pa = hit_pa;
        if (!hit_perm_ok) begin
          lk_fault = 1'b1;
          lk_exc   = `LFE_EXC_PAGE;
        end else if (!hit_pa_ok) begin
          lk_fault = 1'b1;
          lk_exc   = `LFE_EXC_ACCESS;
        end else begin
          lk_hit = 1'b1;
        end
      end else if (fault_match) begin
        lk_fault = 1'b1;
        lk_exc   = fault_exc_reg;
      end else begin
        lk_miss = 1'b1;
      end
    end
  end

  assign lk_miss_event  = lk_miss;

  // SFENCE.VMA
  assign s_sfence_ready = rst_n;

  wire sfence_accept = s_sfence_valid && s_sfence_ready;
  wire [VPN_W-1:0] sfence_vpn = s_sfence_addr[PAGE_OFF_W+:VPN_W];

  reg [ENTRIES-1:0] sfence_flush;
  always @(*) begin : sfence_compare
    integer i;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      sfence_flush[i] = sfence_accept
          && (!s_sfence_asid_valid
              || (!entry_global_reg[i] && (entry_asid_reg[i] == s_sfence_asid)))
          && (!s_sfence_addr_valid
              || vpn_covers(entry_vpn_reg[i], entry_level_reg[i], sfence_vpn));
    end
  end

  // WALKER
  reg [WALK_W-1:0] walk_state_reg;
  reg walk_stale_reg;
  reg [VPN_W-1:0] walk_vpn_reg;
  reg [MODE_W-1:0] walk_mode_reg;
  reg [PPN_W-1:0] walk_root_reg;
  reg [ASID_W-1:0] walk_asid_reg;

  wire walk_sv48 = (walk_mode_reg == `LFE_SATP_SV48);

  // A lookup squashed by a redirect in the same cycle does not start a walk, and neither does one
  // that meets an sfence.vma, which then never has to check the walk it would start.
  wire walk_start = lk_miss && (walk_state_reg == WALK_IDLE) && !s_redirect_valid && !sfence_accept;
  wire walk_accept = m_ptw_req_valid && m_ptw_req_ready;
  wire resp_take = s_ptw_resp_valid && (walk_state_reg == WALK_WAIT);

  // The leaf level is unknown until the response, so the walk is compared at the largest page
  // its mode allows.
  wire walk_region_eq = walk_sv48 ?
      (walk_vpn_reg[3*VPN_PART_W+:VPN_PART_W] == sfence_vpn[3*VPN_PART_W+:VPN_PART_W]) :
      (walk_vpn_reg[2*VPN_PART_W+:2*VPN_PART_W] == sfence_vpn[2*VPN_PART_W+:2*VPN_PART_W]);
  wire sfence_covers_walk = sfence_accept
      && (walk_state_reg != WALK_IDLE)
      && (!s_sfence_asid_valid || (walk_asid_reg == s_sfence_asid))
      && (!s_sfence_addr_valid || walk_region_eq);
  wire walk_drop = walk_stale_reg || sfence_covers_walk || mode_flush;

  reg [WALK_W-1:0] walk_state_next;
  reg walk_stale_next;

  always @(*) begin
    walk_state_next = walk_state_reg;
    case (walk_state_reg)
      WALK_IDLE: if (walk_start) walk_state_next = WALK_REQUEST;
      WALK_REQUEST: if (walk_accept) walk_state_next = WALK_WAIT;
      WALK_WAIT: if (resp_take) walk_state_next = WALK_IDLE;
      default: walk_state_next = WALK_IDLE;
    endcase

    walk_stale_next = walk_stale_reg;
    if (walk_start || resp_take) begin
      walk_stale_next = 1'b0;
    end else if (sfence_covers_walk || (mode_flush && (walk_state_reg != WALK_IDLE))) begin
      walk_stale_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_state_reg <= WALK_IDLE;
      walk_stale_reg <= 1'b0;
    end else begin
      walk_state_reg <= walk_state_next;
      walk_stale_reg <= walk_stale_next;
    end
  end

  always @(posedge clk) begin
    if (walk_start) begin
      walk_vpn_reg  <= lk_vpn;
      walk_mode_reg <= ctx_mode_reg;
      walk_root_reg <= ctx_root_reg;
      walk_asid_reg <= ctx_asid_reg;
    end
  end

  assign m_ptw_req_valid = rst_n && (walk_state_reg == WALK_REQUEST);
  assign m_ptw_req_vpn = walk_vpn_reg;
  assign m_ptw_req_mode = walk_mode_reg;
  assign m_ptw_req_root_ppn = walk_root_reg;
  assign m_ptw_req_asid = walk_asid_reg;
  assign miss_event = walk_accept;

  // RESPONSE CHECK
  // a 512 GB leaf only exists in Sv48
  wire [PPN_W-1:0] resp_ppn = s_ptw_resp_pte[`LFE_PTE_PPN_LSB+:PPN_W];
  reg resp_aligned;
  always @(*) begin
    case (s_ptw_resp_level)
      `LFE_LVL_2M: resp_aligned = !(|resp_ppn[VPN_PART_W-1:0]);
      `LFE_LVL_1G: resp_aligned = !(|resp_ppn[2*VPN_PART_W-1:0]);
      `LFE_LVL_512G: resp_aligned = walk_sv48 && !(|resp_ppn[3*VPN_PART_W-1:0]);
      default: resp_aligned = 1'b1;
    endcase
  end

  wire resp_ok = (s_ptw_resp_status == `LFE_PTW_OK) && resp_aligned;
  wire install = resp_take && !walk_drop && resp_ok;
  wire fault_set = resp_take && !walk_drop && !resp_ok && !s_redirect_valid && !sfence_accept;
  wire [`LFE_EXC_W-1:0] resp_exc = (s_ptw_resp_status == `LFE_PTW_ACCESS_FAULT) ?
      `LFE_EXC_ACCESS : `LFE_EXC_PAGE;

  // REPLACEMENT
  wire [ENTRIES-1:0] free_vec = ~entry_valid_reg;
  wire [ENTRIES-1:0] free_first = free_vec & (~free_vec + 1'b1);
  wire free_any = |free_vec;
  wire [ENTRIES-1:0] victim = free_any ? free_first : victim_rr_reg;
  wire [ENTRIES-1:0] install_vec = {ENTRIES{install}} & victim;

  wire [ENTRIES-1:0] victim_rr_next = (install && !free_any) ?
      {victim_rr_reg[ENTRIES-2:0], victim_rr_reg[ENTRIES-1]} : victim_rr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      victim_rr_reg <= {{(ENTRIES - 1) {1'b0}}, 1'b1};
    end else begin
      victim_rr_reg <= victim_rr_next;
    end
  end

  // ENTRY UPDATE
  wire [ENTRIES-1:0] entry_valid_next =
      install_vec | (entry_valid_reg & ~sfence_flush & ~{ENTRIES{mode_flush}});

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= {ENTRIES{1'b0}};
    end else begin
      entry_valid_reg <= entry_valid_next;
    end
  end

  always @(posedge clk) begin : entry_write
    integer i;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (install_vec[i]) begin
        entry_vpn_reg[i] <= walk_vpn_reg;
        entry_level_reg[i] <= s_ptw_resp_level;
        entry_ppn_reg[i] <= resp_ppn;
        entry_asid_reg[i] <= walk_asid_reg;
        entry_global_reg[i] <= s_ptw_resp_pte[`LFE_PTE_G];
        entry_user_reg[i] <= s_ptw_resp_pte[`LFE_PTE_U];
        entry_exec_reg[i] <= s_ptw_resp_pte[`LFE_PTE_X];
        entry_accessed_reg[i] <= s_ptw_resp_pte[`LFE_PTE_A];
        entry_sv48_reg[i] <= walk_sv48;
      end
    end
  end

  // FAULT REGISTER
  // A fault that arrives with a redirect or an sfence.vma is not held, so the lookup walks again.
  wire fault_valid_next = fault_set || (fault_valid_reg && !s_redirect_valid && !sfence_accept);

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_valid_reg <= 1'b0;
    end else begin
      fault_valid_reg <= fault_valid_next;
    end
  end

  always @(posedge clk) begin
    if (fault_set) begin
      fault_vpn_reg  <= walk_vpn_reg;
      fault_asid_reg <= walk_asid_reg;
      fault_sv48_reg <= walk_sv48;
      fault_exc_reg  <= resp_exc;
    end
  end

endmodule
