// Observation points for the testbench: speculative history and return stack after a redirect.
`include "lfe_defs.vh"

module lfe_obs (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        s_redirect_valid,
    input wire                        s_redirect_ftq_valid,
    input wire [  `LFE_GHIST_LEN-1:0] ghist_ring,
    input wire [`LFE_GHIST_PTR_W-1:0] ghist_ptr,
    input wire [       `LFE_VA_W-1:0] ras_top,
    input wire [`LFE_RAS_DEPTH_W-1:0] ras_depth,
    input wire                        trace_wr,
    input wire                        decode_wr
);

  logic                        named_q1;
  logic                        named_q2;
  logic [`LFE_GHIST_OBS_W-1:0] hist_newest;
  logic                        hist_check;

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

endmodule
