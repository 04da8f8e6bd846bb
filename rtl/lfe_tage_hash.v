// Bank, row indices and tags of a block start for the TAGE tables.
`include "lfe_defs.vh"

module lfe_tage_hash #(
    parameter integer ROW_W      = 9,
    parameter integer BASE_ROW_W = 10,
    parameter integer TAG_W      = 7
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // only start bits [27:1] enter the hashes
    input  wire [             `LFE_VA_W-1:0] pc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [           `LFE_FOLD_W-1:0] fold,
    output wire                              bank,
    output reg  [            BASE_ROW_W-1:0] base_row,
    output reg  [`LFE_TAGE_TABLES*ROW_W-1:0] row,
    output reg  [`LFE_TAGE_TABLES*TAG_W-1:0] tag
);

  localparam integer TABLES = `LFE_TAGE_TABLES;
  localparam integer TABLE_W = `LFE_FOLD_TABLE_W;
  localparam integer IDX_W = `LFE_FOLD_IDX_W;
  localparam integer TAGA_W = `LFE_FOLD_TAGA_W;
  localparam integer TAGB_W = `LFE_FOLD_TAGB_W;
  localparam integer TAGA_LSB = IDX_W;
  localparam integer TAGB_LSB = IDX_W + TAGA_W;

  // START ADDRESS BITS
  // Bit 5 selects the bank, so it is left out of both hashes.
  localparam integer OFF_W = 4;
  localparam integer ROW_PC_W = OFF_W + 17;
  localparam integer TAG_PC_W = OFF_W + 22;

  wire [ROW_PC_W-1:0] row_pc = {pc[22:6], pc[4:1]};
  wire [TAG_PC_W-1:0] tag_pc = {pc[27:6], pc[4:1]};

  assign bank = pc[5];

  // XOR FOLDS
  // Bit i of every input lands on bit (i mod width) of the result.
  reg [ROW_W-1:0] row_pc_fold;
  reg [BASE_ROW_W-1:0] base_pc_fold;
  reg [TAG_W-1:0] tag_pc_fold;
  reg [ROW_W-1:0] idx_fold;
  reg [TAG_W-1:0] taga_fold;
  reg [TAG_W-1:0] tagb_fold;
  integer t;
  integer i;

  always @* begin
    row_pc_fold  = {ROW_W{1'b0}};
    base_pc_fold = {BASE_ROW_W{1'b0}};
    tag_pc_fold  = {TAG_W{1'b0}};
    for (i = 0; i < ROW_PC_W; i = i + 1) begin
      row_pc_fold[i%ROW_W] = row_pc_fold[i%ROW_W] ^ row_pc[i];
      base_pc_fold[i%BASE_ROW_W] = base_pc_fold[i%BASE_ROW_W] ^ row_pc[i];
    end
    for (i = 0; i < TAG_PC_W; i = i + 1) tag_pc_fold[i%TAG_W] = tag_pc_fold[i%TAG_W] ^ tag_pc[i];
    base_row = base_pc_fold;

    for (t = 0; t < TABLES; t = t + 1) begin
      idx_fold  = {ROW_W{1'b0}};
      taga_fold = {TAG_W{1'b0}};
      tagb_fold = {TAG_W{1'b0}};
      for (i = 0; i < IDX_W; i = i + 1) idx_fold[i%ROW_W] = idx_fold[i%ROW_W] ^ fold[t*TABLE_W+i];
      for (i = 0; i < TAGA_W; i = i + 1)
      taga_fold[i%TAG_W] = taga_fold[i%TAG_W] ^ fold[t*TABLE_W+TAGA_LSB+i];
      // fold B enters one place higher, so that A and B do not cancel
      for (i = 0; i < TAGB_W; i = i + 1)
      tagb_fold[(i+1)%TAG_W] = tagb_fold[(i+1)%TAG_W] ^ fold[t*TABLE_W+TAGB_LSB+i];
      row[t*ROW_W+:ROW_W] = row_pc_fold ^ idx_fold;
      tag[t*TAG_W+:TAG_W] = tag_pc_fold ^ taga_fold ^ tagb_fold;
    end
  end

endmodule
