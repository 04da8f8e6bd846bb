// Prefetch pointer stage: takes FTQ window blocks ahead of fetch and holds one line to probe.
`include "lfe_defs.vh"

module lfe_pfetch (
    input wire clk,
    input wire rst_n,
    input wire be_flush,
    input wire rep_valid,

    // FTQ prefetch port
    input  wire                      pf_valid,
    output wire                      pf_ready,
    input  wire [`LFE_FTQ_IDX_W-1:0] pf_idx,
    // Only the block start and the trace bit are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `LFE_BLK_W-1:0] pf_blk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      fetch_take,
    input  wire [`LFE_FTQ_IDX_W-1:0] fetch_idx,

    // ITLB prefetch port
    output wire                 tlb_valid,
    output wire [`LFE_VA_W-1:0] tlb_va,
    input  wire                 tlb_hit,
    // The window offset of the PA is not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`LFE_PA_W-1:0] tlb_pa,
    /* verilator lint_on UNUSEDSIGNAL */

    // second tag copy
    output wire                     probe_valid,
    input  wire                     probe_grant,
    output wire [`LFE_IC_SET_W-1:0] probe_set,

    // candidate line, with tags read in the previous cycle
    output wire                                  cand_valid,
    output wire [`LFE_PA_W-1:`LFE_IC_LINE_OFF_W] cand_line,
    output wire                                  cand_half,
    input  wire                                  cand_done
);

  localparam IDX_W = `LFE_FTQ_IDX_W;
  localparam VA_W = `LFE_VA_W;
  localparam PA_W = `LFE_PA_W;
  localparam WIN_LSB = `LFE_WIN_OFF_W;
  localparam LINE_LSB = `LFE_IC_LINE_OFF_W;
  localparam SET_W = `LFE_IC_SET_W;

  // CANDIDATE REGISTER
  reg                   held_reg;
  reg                   fresh_reg;  // tags of the line were read in the previous cycle
  reg  [     IDX_W-1:0] idx_reg;
  reg  [PA_W-1:WIN_LSB] pa_reg;

  wire                  flush = be_flush | rep_valid;
  wire                  passed = held_reg & fetch_take & (fetch_idx == idx_reg);

  assign cand_valid = rst_n & held_reg & fresh_reg & ~flush & ~passed;
  assign cand_line  = pa_reg[PA_W-1:LINE_LSB];
  assign cand_half  = pa_reg[WIN_LSB];

  wire retire = cand_valid & cand_done;
  wire keep = held_reg & ~retire & ~passed & ~flush;

  // TAKE REGISTER
  // The entry is registered when it is taken and looked up in the ITLB from the next cycle on,
  // so that the FTQ read mux and the ITLB compare fall in different cycles. The register
  // moves on with pf_ready, and a fetch take of its entry in any cycle before that passes it.
  reg                   take_valid_reg;
  reg                   take_trace_reg;
  reg                   take_passed_reg;
  reg  [     IDX_W-1:0] take_idx_reg;
  reg  [VA_W-1:WIN_LSB] take_win_reg;

  wire                  take_passed = take_passed_reg | (fetch_take & (fetch_idx == take_idx_reg));

  assign pf_ready = rst_n & ~keep & ~flush;

  always @(posedge clk) begin
    if (!rst_n) begin
      take_valid_reg  <= 1'b0;
      take_trace_reg  <= 1'b0;
      take_passed_reg <= 1'b0;
    end else if (pf_ready) begin
      take_valid_reg  <= pf_valid;
      take_trace_reg  <= pf_blk[`LFE_BLK_TRACE_BIT];
      take_passed_reg <= fetch_take & (fetch_idx == pf_idx);
    end else begin
      take_valid_reg  <= take_valid_reg & ~flush;
      take_passed_reg <= take_passed;
    end
  end

  // The index and start are read only behind take_valid_reg, so they are not reset.
  always @(posedge clk) begin
    if (pf_ready) begin
      take_idx_reg <= pf_idx;
      take_win_reg <= pf_blk[`LFE_BLK_START_LSB+WIN_LSB+:VA_W-WIN_LSB];
    end
  end

  // LOOKUP
  // A trace block, a block without a translation, and a passed block are dropped when the
  // take register moves on.
  assign tlb_valid = take_valid_reg & ~take_trace_reg;
  assign tlb_va    = {take_win_reg, {WIN_LSB{1'b0}}};

  wire load = pf_ready & tlb_valid & tlb_hit & ~take_passed;

  // PROBE REQUEST
  // A held line is probed again in every cycle it waits, because a line installed in the
  // meantime would otherwise be fetched a second time.
  assign probe_valid = load | keep;
  assign probe_set   = load ? tlb_pa[LINE_LSB+:SET_W] : pa_reg[LINE_LSB+:SET_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg  <= 1'b0;
      fresh_reg <= 1'b0;
      idx_reg   <= {IDX_W{1'b0}};
      pa_reg    <= {(PA_W - WIN_LSB) {1'b0}};
    end else begin
      held_reg  <= load | keep;
      fresh_reg <= (load | keep) & probe_grant;
      if (load) begin
        idx_reg <= take_idx_reg;
        pa_reg  <= tlb_pa[PA_W-1:WIN_LSB];
      end
    end
  end

endmodule
