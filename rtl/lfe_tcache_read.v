// Fetch read port on one copy of the trace data array.
`include "lfe_defs.vh"
`include "lfe_tcache_desc.vh"

module lfe_tcache_read (
    input wire clk,
    input wire rst_n,

    // read from fetch, result in the next cycle
    input  wire                               rd_valid,
    input  wire [          `LFE_TC_SET_W-1:0] rd_set,
    input  wire [          `LFE_TC_WAY_W-1:0] rd_way,
    input  wire [         `LFE_TC_NAME_W-1:0] rd_name,
    input  wire                               rd_mark,
    output wire                               rd_ok,
    output wire [`LFE_TC_UOPS*`LFE_TCU_W-1:0] rd_uops,

    // fill write, never in a read cycle
    input wire                      data_we,
    input wire [`LFE_TC_LINE_W-1:0] data_line,
    input wire [     `LFE_TCW_W-1:0] data_wdata,

    // line state
    input wire [ `LFE_TC_LINES-1:0] line_valid,
    input wire [ `LFE_TC_LINES-1:0] chg_early,
    input wire                      tag_we,
    input wire [`LFE_TC_LINE_W-1:0] tag_line
);

  // WIDTHS
  localparam integer LINE_W = `LFE_TC_LINE_W;
  localparam integer LINES = `LFE_TC_LINES;
  localparam integer DATA_W = `LFE_TCW_W;
  localparam integer NAME_W = `LFE_TC_NAME_W;
  localparam integer UOPS_W = `LFE_TC_UOPS * `LFE_TCU_W;

  localparam [LINE_W-1:0] LINE_NONE = {LINE_W{1'b0}};

  wire [LINE_W-1:0] rd_line = {rd_set, rd_way};

  // DATA COPY
  /* verilator lint_off UNUSEDSIGNAL */
  // the data word is padded above the name copy
  wire [DATA_W-1:0] data_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  lfe_ram_1rw #(
      .DEPTH(LINES),
      .WIDTH(DATA_W),
      .MACRO("fakeram7_256x256")
  ) u_data (
      .clk  (clk),
      .ce   (rd_valid || data_we),
      .we   (data_we),
      .addr (rd_valid ? rd_line : data_line),
      .wdata(data_wdata),
      .rdata(data_rdata)
  );

  // READ CHECK
  // The valid bit is read in the cycle the data arrives, so a kill or clear in the read cycle
  // already fails it. A line held stale in P1 fails it through the change vector.
  reg              pending_reg;
  reg              stop_reg;
  reg [LINE_W-1:0] line_reg;
  reg [NAME_W-1:0] name_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
      stop_reg    <= 1'b0;
      line_reg    <= LINE_NONE;
    end else begin
      pending_reg <= rd_valid;
      if (rd_valid) begin
        stop_reg <= rd_mark || chg_early[rd_line] || (tag_we && (tag_line == rd_line));
        line_reg <= rd_line;
      end
    end
  end

  // The name is compared only while a read is pending, so it is not reset.
  always @(posedge clk) begin
    if (rd_valid) begin
      name_reg <= rd_name;
    end
  end

  assign rd_ok = pending_reg && line_valid[line_reg] && !stop_reg &&
      (data_rdata[`LFE_TCW_NAME_LSB+:NAME_W] == name_reg);
  assign rd_uops = data_rdata[`LFE_TCW_UOP_LSB+:UOPS_W];

endmodule
