// Simulation model of the 512-word by 8-bit single-port SRAM macro.
module fakeram_512x8 (
    input  wire       clk,
    input  wire       ce_in,
    input  wire       we_in,
    input  wire [8:0] addr_in,
    input  wire [7:0] wd_in,
    output reg  [7:0] rd_out
);

  reg [7:0] mem[0:511];
  reg [31:0] fill;
  integer i;

  // The content starts random, as in silicon, because the predictor arrays that use this
  // shape are read before they are written and four-state runs must not see unknowns there.
  // Synthesis reads this model only for its ports and refuses a start value.
`ifndef SYNTHESIS
  initial begin
    for (i = 0; i < 512; i = i + 4) begin
      fill     = $random;
      mem[i]   = fill[7:0];
      mem[i+1] = fill[15:8];
      mem[i+2] = fill[23:16];
      mem[i+3] = fill[31:24];
    end
  end
`endif

  // Read data after a write is undefined in the macro, so the model drives X there.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= {8{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
