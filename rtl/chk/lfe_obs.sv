// Observation points for the testbench: speculative history, return stack and the events of the cycle accounting.
`include "lfe_defs.vh"

module lfe_obs (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             s_redirect_valid,
    input wire                             s_redirect_ftq_valid,
    input wire [       `LFE_GHIST_LEN-1:0] ghist_ring,
    input wire [     `LFE_GHIST_PTR_W-1:0] ghist_ptr,
    input wire [            `LFE_VA_W-1:0] ras_top,
    input wire [     `LFE_RAS_DEPTH_W-1:0] ras_depth,
    input wire                             trace_read,
    input wire                             trace_wr,
    input wire                             trace_wr2,
    input wire [     `LFE_FTQ_IDX_W-1:0]   trace_ftq_idx2,
    input wire                             decode_wr,
    input wire [`LFE_LANES*`LFE_UOP_W-1:0] trace_group,
    input wire [`LFE_LANES*`LFE_UOP_W-1:0] decode_group,

    // ACCOUNTING EVENTS
    input wire [`LFE_UOPQ_IN-1:0] trace_lanes,
    input wire [  `LFE_LANES-1:0] decode_lanes,
    input wire                  block_taken,
    input wire                  block_taken2,
    input wire                  trace_hit,
    input wire                  trace_partial,
    input wire                  trace_hit2,
    input wire                  trace_partial2,
    input wire                  pair,
    input wire                  p1b_override,
    input wire                  lk_conflict,
    input wire                  train_yield,
    input wire                  rd_conflict,
    input wire                  override,
    input wire                  decode_redirect,
    input wire                  name_restart,
    input wire                  tag_lookup,
    input wire                  tag_ready,
    input wire                  fetch_miss,
    input wire                  itlb_wait,
    input wire                  ftq_unfetched,
    input wire                  ftq_full,
    input wire                  train,
    input wire                  train2,
    input wire                  btb_train_drop,
    input wire                  btb_train_drop2,
    input wire                  tage_train_drop,
    input wire                  tage_train_drop2
);

  logic                        named_q1;
  logic                        named_q2;
  logic [`LFE_GHIST_OBS_W-1:0] hist_newest;
  logic                        hist_check;
  logic [                 4:0] trace_uops;
  logic [                 3:0] decode_uops;
  logic                        tag_refused;
  logic [  `LFE_FTQ_IDX_W-1:0] trace_ftq_idx;
  logic [  `LFE_FTQ_IDX_W-1:0] decode_ftq_idx;

  // NEWEST BITS BELOW THE POINTER
  always_comb begin
    for (int bit_index = 0; bit_index < `LFE_GHIST_OBS_W; bit_index++) begin
      hist_newest[bit_index] =
          ghist_ring[(ghist_ptr - `LFE_GHIST_PTR_W'(bit_index + 1)) % `LFE_GHIST_LEN];
    end
  end

  // SECOND CYCLE AFTER A NAMED REDIRECT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      named_q1 <= 1'b0;
      named_q2 <= 1'b0;
    end else begin
      named_q1 <= s_redirect_valid && s_redirect_ftq_valid;
      named_q2 <= named_q1;
    end
  end

  assign hist_check = named_q2;

  // QUEUE WRITES AND REFUSED TAG LOOKUPS
  // The trace tag lookup is valid only in a cycle in which it goes, so a refused lookup shows
  // as the port not ready with no lookup.
  assign trace_uops = trace_wr ? 5'($countones(trace_lanes)) : 5'd0;
  assign decode_uops = decode_wr && !s_redirect_valid ? 4'($countones(decode_lanes)) : 4'd0;
  assign tag_refused = !tag_lookup && !tag_ready;

  // FTQ ENTRY OF EACH QUEUE WRITE
  assign trace_ftq_idx = trace_group[`LFE_PDI_FTQ_LSB+:`LFE_FTQ_IDX_W];
  assign decode_ftq_idx = decode_group[`LFE_PDI_FTQ_LSB+:`LFE_FTQ_IDX_W];

endmodule
