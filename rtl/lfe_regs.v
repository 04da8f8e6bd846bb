// Control register, hart ID and performance counters behind the register port.
`include "lfe_defs.vh"

module lfe_regs #(
    parameter UOP_COUNT_W = 4  // 0 to LFE_LANES
) (
    input wire clk,
    input wire rst_n,

    input wire [`LFE_HART_ID_W-1:0] hart_id,

    // REGISTER PORT
    input  wire                       s_reg_valid,
    output wire                       s_reg_ready,
    input  wire                       s_reg_write,
    input  wire [`LFE_REG_ADDR_W-1:0] s_reg_addr,
    // CTRL has one writable bit.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `LFE_XLEN-1:0] s_reg_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       m_reg_rvalid,
    output wire [      `LFE_XLEN-1:0] m_reg_rdata,

    output wire tc_disable,

    // EVENTS
    input wire [UOP_COUNT_W-1:0] uop_count,
    input wire                   block_event,
    input wire                   redirect_event,
    input wire                   dredirect_event,
    input wire                   ic_miss_event,
    input wire                   itlb_miss_event,
    input wire                   tc_hit_event,
    input wire                   override_event,
    input wire                   ic_access_event,
    input wire                   pf_issue_event,
    input wire                   pf_useful_event,
    input wire                   itlb_lk_miss_event,
    input wire                   tc_partial_event,
    input wire                   tc_fill_event,
    input wire                   tc_drop_event,
    input wire                   tc_kill_event,
    input wire                   uopq_empty_event,
    input wire                   rename_stall_event
);

  localparam DATA_W = `LFE_XLEN;
  localparam COUNT_W = 64;

  // A request is taken in every cycle outside reset because the response needs no arbitration.
  assign s_reg_ready = rst_n;

  wire reg_accept = s_reg_valid && s_reg_ready;
  wire reg_write = reg_accept && s_reg_write;
  wire reg_read = reg_accept && !s_reg_write;

  // CONTROL
  reg  tc_disable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tc_disable_reg <= 1'b0;
    end else if (reg_write && (s_reg_addr == `LFE_REG_CTRL)) begin
      tc_disable_reg <= s_reg_wdata[`LFE_CTRL_TC_DISABLE];
    end
  end

  assign tc_disable = tc_disable_reg;

  // COUNTERS
  reg [COUNT_W-1:0] cycles_reg;
  reg [COUNT_W-1:0] uops_reg;
  reg [COUNT_W-1:0] blocks_reg;
  reg [COUNT_W-1:0] redirects_reg;
  reg [COUNT_W-1:0] dredirects_reg;
  reg [COUNT_W-1:0] ic_misses_reg;
  reg [COUNT_W-1:0] itlb_misses_reg;
  reg [COUNT_W-1:0] tc_hits_reg;
  reg [COUNT_W-1:0] overrides_reg;
  reg [COUNT_W-1:0] ic_accesses_reg;
  reg [COUNT_W-1:0] pf_issued_reg;
  reg [COUNT_W-1:0] pf_useful_reg;
  reg [COUNT_W-1:0] itlb_lk_misses_reg;
  reg [COUNT_W-1:0] tc_partial_reg;
  reg [COUNT_W-1:0] tc_fills_reg;
  reg [COUNT_W-1:0] tc_drops_reg;
  reg [COUNT_W-1:0] tc_kills_reg;
  reg [COUNT_W-1:0] uopq_empty_reg;
  reg [COUNT_W-1:0] rename_stalls_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycles_reg <= {COUNT_W{1'b0}};
      uops_reg <= {COUNT_W{1'b0}};
      blocks_reg <= {COUNT_W{1'b0}};
      redirects_reg <= {COUNT_W{1'b0}};
      dredirects_reg <= {COUNT_W{1'b0}};
      ic_misses_reg <= {COUNT_W{1'b0}};
      itlb_misses_reg <= {COUNT_W{1'b0}};
      tc_hits_reg <= {COUNT_W{1'b0}};
      overrides_reg <= {COUNT_W{1'b0}};
      ic_accesses_reg <= {COUNT_W{1'b0}};
      pf_issued_reg <= {COUNT_W{1'b0}};
      pf_useful_reg <= {COUNT_W{1'b0}};
      itlb_lk_misses_reg <= {COUNT_W{1'b0}};
      tc_partial_reg <= {COUNT_W{1'b0}};
      tc_fills_reg <= {COUNT_W{1'b0}};
      tc_drops_reg <= {COUNT_W{1'b0}};
      tc_kills_reg <= {COUNT_W{1'b0}};
      uopq_empty_reg <= {COUNT_W{1'b0}};
      rename_stalls_reg <= {COUNT_W{1'b0}};
    end else begin
      cycles_reg <= cycles_reg + 1'b1;
      uops_reg <= uops_reg + {{(COUNT_W - UOP_COUNT_W) {1'b0}}, uop_count};
      blocks_reg <= blocks_reg + {{(COUNT_W - 1) {1'b0}}, block_event};
      redirects_reg <= redirects_reg + {{(COUNT_W - 1) {1'b0}}, redirect_event};
      dredirects_reg <= dredirects_reg + {{(COUNT_W - 1) {1'b0}}, dredirect_event};
      ic_misses_reg <= ic_misses_reg + {{(COUNT_W - 1) {1'b0}}, ic_miss_event};
      itlb_misses_reg <= itlb_misses_reg + {{(COUNT_W - 1) {1'b0}}, itlb_miss_event};
      tc_hits_reg <= tc_hits_reg + {{(COUNT_W - 1) {1'b0}}, tc_hit_event};
      overrides_reg <= overrides_reg + {{(COUNT_W - 1) {1'b0}}, override_event};
      ic_accesses_reg <= ic_accesses_reg + {{(COUNT_W - 1) {1'b0}}, ic_access_event};
      pf_issued_reg <= pf_issued_reg + {{(COUNT_W - 1) {1'b0}}, pf_issue_event};
      pf_useful_reg <= pf_useful_reg + {{(COUNT_W - 1) {1'b0}}, pf_useful_event};
      itlb_lk_misses_reg <= itlb_lk_misses_reg + {{(COUNT_W - 1) {1'b0}}, itlb_lk_miss_event};
      tc_partial_reg <= tc_partial_reg + {{(COUNT_W - 1) {1'b0}}, tc_partial_event};
      tc_fills_reg <= tc_fills_reg + {{(COUNT_W - 1) {1'b0}}, tc_fill_event};
      tc_drops_reg <= tc_drops_reg + {{(COUNT_W - 1) {1'b0}}, tc_drop_event};
      tc_kills_reg <= tc_kills_reg + {{(COUNT_W - 1) {1'b0}}, tc_kill_event};
      uopq_empty_reg <= uopq_empty_reg + {{(COUNT_W - 1) {1'b0}}, uopq_empty_event};
      rename_stalls_reg <= rename_stalls_reg + {{(COUNT_W - 1) {1'b0}}, rename_stall_event};
    end
  end

  // READ DATA
  reg [DATA_W-1:0] read_mux;
  always @(*) begin
    case (s_reg_addr)
      `LFE_REG_CTRL:           read_mux = {{(DATA_W - 1) {1'b0}}, tc_disable_reg};
      `LFE_REG_HART_ID:        read_mux = {{(DATA_W - `LFE_HART_ID_W) {1'b0}}, hart_id};
      `LFE_REG_CYCLES:         read_mux = cycles_reg;
      `LFE_REG_UOPS:           read_mux = uops_reg;
      `LFE_REG_BLOCKS:         read_mux = blocks_reg;
      `LFE_REG_REDIRECTS:      read_mux = redirects_reg;
      `LFE_REG_DREDIRECTS:     read_mux = dredirects_reg;
      `LFE_REG_IC_MISSES:      read_mux = ic_misses_reg;
      `LFE_REG_ITLB_MISSES:    read_mux = itlb_misses_reg;
      `LFE_REG_TC_HITS:        read_mux = tc_hits_reg;
      `LFE_REG_P1_OVERRIDES:   read_mux = overrides_reg;
      `LFE_REG_IC_ACCESSES:    read_mux = ic_accesses_reg;
      `LFE_REG_PF_ISSUED:      read_mux = pf_issued_reg;
      `LFE_REG_PF_USEFUL:      read_mux = pf_useful_reg;
      `LFE_REG_ITLB_LK_MISSES: read_mux = itlb_lk_misses_reg;
      `LFE_REG_TC_PARTIAL:     read_mux = tc_partial_reg;
      `LFE_REG_TC_FILLS:       read_mux = tc_fills_reg;
      `LFE_REG_TC_DROPS:       read_mux = tc_drops_reg;
      `LFE_REG_TC_KILLS:       read_mux = tc_kills_reg;
      `LFE_REG_UOPQ_EMPTY:     read_mux = uopq_empty_reg;
      `LFE_REG_RENAME_STALLS:  read_mux = rename_stalls_reg;
      default:                 read_mux = {DATA_W{1'b0}};
    endcase
  end

  reg rvalid_reg;
  reg [DATA_W-1:0] rdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid_reg <= 1'b0;
      rdata_reg  <= {DATA_W{1'b0}};
    end else begin
      rvalid_reg <= reg_accept;
      rdata_reg  <= reg_read ? read_mux : {DATA_W{1'b0}};
    end
  end

  assign m_reg_rvalid = rst_n && rvalid_reg;
  assign m_reg_rdata  = rdata_reg;

endmodule
