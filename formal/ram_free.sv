// Proof stand-in for the RAM wrapper, with free read data.
module lfe_ram_1rw #(
    parameter            DEPTH  = 64,
    parameter            WIDTH  = 32,
    parameter [8*24-1:0] MACRO  = "",
    parameter            ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  wire [WIDTH-1:0] read_value;

  // The stand-in has no parameters, because the reader keeps one width for every instance.
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_bit
      free_value u_read_value (.value(read_value[bit_index]));
    end
  endgenerate

  // A read returns any value and holds it until the next read, as the wrapper does.
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (ce && !we) rdata_reg <= read_value;
  end

  assign rdata = rdata_reg;

endmodule
