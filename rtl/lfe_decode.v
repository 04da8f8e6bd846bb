// F3 decode: eight lanes decoded in parallel from the predecode register.
`include "lfe_defs.vh"

module lfe_decode (
    input  wire [           `LFE_LANES-1:0] pd_valid,
    input  wire [`LFE_LANES*`LFE_PDI_W-1:0] pd_lane,
    output wire [           `LFE_LANES-1:0] uop_valid,
    output wire [`LFE_LANES*`LFE_UOP_W-1:0] uop_lane
);

  assign uop_valid = pd_valid;

  genvar lane;
  generate
    for (lane = 0; lane < `LFE_LANES; lane = lane + 1) begin : gen_lane
      lfe_decode_lane u_lane (
          .pdi(pd_lane[lane*`LFE_PDI_W+:`LFE_PDI_W]),
          .uop(uop_lane[lane*`LFE_UOP_W+:`LFE_UOP_W])
      );
    end
  endgenerate

endmodule
