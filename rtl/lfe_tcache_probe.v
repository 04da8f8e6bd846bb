// Trace lookup on one copy of the tag array, with its P1 selection and replacement touch.
`include "lfe_defs.vh"
`include "lfe_tcache_desc.vh"

module lfe_tcache_probe #(
    parameter RUN_CARRY = 1  // a full count starts a run of later misses
) (
    input wire clk,
    input wire rst_n,

    input wire [`LFE_CTX_W-1:0] ctx,
    input wire                  tc_disable,

    // lookup in cycle N, selection in P1
    input  wire                              lk_valid,
    input  wire                              lk_prio,
    input  wire                              adv,
    input  wire [             `LFE_VA_W-1:0] lk_pc,
    input  wire [       `LFE_TAGE_SLOTS-1:0] p1_pred,
    output wire                              p1_hit,
    output wire                              p1_partial,
    output wire [         `LFE_TC_WAY_W-1:0] p1_way,
    output wire [         `LFE_TC_SET_W-1:0] p1_set,
    output wire [         `LFE_TC_LEN_W-1:0] p1_len,
    output wire [        `LFE_TC_PATH_W-1:0] p1_path,
    output wire [`LFE_XRECS*`LFE_XREC_W-1:0] p1_xrec,
    output wire [ `LFE_XRECS*`LFE_VA_W-1:0] p1_xret,
    output wire [           `LFE_XFER_W-1:0] p1_exit_kind,
    output wire                              p1_exit_taken,
    output wire [             `LFE_VA_W-1:0] p1_exit_next,
    output wire [             `LFE_VA_W-1:0] p1_exit_fall,
    output wire [                       3:0] p1_exit_end,

    // tag write, taken by every copy
    input wire                     tag_we,
    input wire [`LFE_TC_SET_W-1:0] tag_set,
    input wire [`LFE_TC_WAY_W-1:0] tag_way,
    input wire [   `LFE_TCD_W-1:0] tag_wdata,

    // line state of the P0 set
    output wire [                           `LFE_TC_SET_W-1:0] p0_set,
    input  wire [                            `LFE_TC_WAYS-1:0] p0_valid,
    input  wire [                            `LFE_TC_WAYS-1:0] p0_skip,
    input  wire [`LFE_TC_WAYS*`LFE_TC_SRCS*`LFE_TC_SRC_W-1:0] p0_src,
    output wire                                                p0_fresh,
    output wire [                            `LFE_TC_WAYS-1:0] p0_dropped,

    // changes of this cycle
    input wire                     clear_now,
    input wire                     kill_valid,
    input wire [`LFE_IC_SET_W-1:0] kill_set,
    input wire [`LFE_IC_WAY_W-1:0] kill_way,

    // candidates changed while held in P1
    input  wire                     stale_live,
    output wire [`LFE_TC_LINES-1:0] stale_lines,

    // P1 result one cycle later, for the replacement and disagreement state
    output wire                     touch_valid,
    output wire                     touch_partial,
    output wire [`LFE_TC_SET_W-1:0] touch_set,
    output wire [`LFE_TC_WAY_W-1:0] touch_way,
    output wire                     touch_cand_0,
    output wire                     touch_cand_1,
    output wire [`LFE_TC_WAY_W-1:0] touch_way_0,
    output wire [`LFE_TC_WAY_W-1:0] touch_way_1
);

  // WIDTHS
  localparam integer SETS = `LFE_TC_SETS;
  localparam integer WAYS = `LFE_TC_WAYS;
  localparam integer LINES = `LFE_TC_LINES;
  localparam integer SET_W = `LFE_TC_SET_W;
  localparam integer WAY_W = `LFE_TC_WAY_W;
  localparam integer LINE_W = `LFE_TC_LINE_W;
  localparam integer ROW_W = `LFE_TCD_ROW_W;
  localparam integer DESC_W = `LFE_TCD_W;
  localparam integer WORD_W = `LFE_TCD_WORD_W;

  localparam [LINES-1:0] LINE_ONE = {{(LINES - 1) {1'b0}}, 1'b1};

  // TAG COPY
  wire [ SET_W-1:0] lk_set;
  wire [ ROW_W-1:0] tag_rdata;
  wire [LINE_W-1:0] tag_line = {tag_set, tag_way};

  // One RAM per way. A tag write takes the RAM of its way, and the lookup in the same cycle
  // reads the other seven ways.
  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_tag
      wire              way_we = tag_we && (tag_way == way);
      /* verilator lint_off UNUSEDSIGNAL */
      // the word is padded above the descriptor
      wire [WORD_W-1:0] way_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      lfe_ram_1rw #(
          .DEPTH(SETS),
          .WIDTH(WORD_W),
          .MACRO("fakeram7_64x256")
      ) u_tag (
          .clk  (clk),
          .ce   (lk_valid || way_we),
          .we   (way_we),
          .addr (way_we ? tag_set : lk_set),
          .wdata({{(WORD_W - DESC_W) {1'b0}}, tag_wdata}),
          .rdata(way_rdata)
      );

      assign tag_rdata[way*DESC_W+:DESC_W] = way_rdata[DESC_W-1:0];
    end
  endgenerate

  // The way written beside a lookup was not read for it, so its P0 compare leaves it out.
  reg             blind_valid_reg;
  reg [WAY_W-1:0] blind_way_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      blind_valid_reg <= 1'b0;
      blind_way_reg   <= {WAY_W{1'b0}};
    end else begin
      blind_valid_reg <= lk_valid && tag_we;
      blind_way_reg   <= tag_way;
    end
  end

  wire [WAYS-1:0] p0_blind = blind_valid_reg ? ({{(WAYS - 1) {1'b0}}, 1'b1} << blind_way_reg) :
      {WAYS{1'b0}};

  // LOOKUP
  wire [`LFE_TCC_W-1:0] p1_cand_0;
  wire [`LFE_TCC_W-1:0] p1_cand_1;
  wire [           3:0] p1_better;
  wire [           1:0] p1_stale;
  wire                  p1_first;

  lfe_tcache_lookup #(
      .RUN_CARRY(RUN_CARRY)
  ) u_lookup (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctx       (ctx),
      .tc_disable(tc_disable),
      .lk_valid  (lk_valid),
      .lk_prio   (lk_prio),
      .lk_pc     (lk_pc),
      .adv       (adv),
      .lk_set    (lk_set),
      .p0_set    (p0_set),
      .tag_rdata (tag_rdata),
      .p0_valid  (p0_valid),
      .p0_skip   (p0_skip),
      .p0_blind  (p0_blind),
      .p0_src    (p0_src),
      .clear_now (clear_now),
      .kill_valid(kill_valid),
      .kill_set  (kill_set),
      .kill_way  (kill_way),
      .tag_write (tag_we),
      .tag_line  (tag_line),
      .p1_cand_0 (p1_cand_0),
      .p1_cand_1 (p1_cand_1),
      .p1_better (p1_better),
      .p1_set    (p1_set),
      .p1_first  (p1_first),
      .p1_stale  (p1_stale),
      .p0_fresh  (p0_fresh),
      .p0_dropped(p0_dropped)
  );

  // SELECTION
  lfe_tcache_select u_select (
      .cand_0    (p1_cand_0),
      .cand_1    (p1_cand_1),
      .better    (p1_better),
      .pred      (p1_pred),
      .hit       (p1_hit),
      .partial   (p1_partial),
      .way       (p1_way),
      .len       (p1_len),
      .path      (p1_path),
      .xrec      (p1_xrec),
      .xret      (p1_xret),
      .exit_kind (p1_exit_kind),
      .exit_taken(p1_exit_taken),
      .exit_next (p1_exit_next),
      .exit_fall (p1_exit_fall),
      .exit_end  (p1_exit_end)
  );

  // STALE LINES
  wire [LINE_W-1:0] stale_line_0 = {p1_set, p1_cand_0[`LFE_TCC_WAY_LSB+:WAY_W]};
  wire [LINE_W-1:0] stale_line_1 = {p1_set, p1_cand_1[`LFE_TCC_WAY_LSB+:WAY_W]};
  wire [ LINES-1:0] stale_0 = stale_live && p1_stale[0] ? (LINE_ONE << stale_line_0) :
      {LINES{1'b0}};
  wire [ LINES-1:0] stale_1 = stale_live && p1_stale[1] ? (LINE_ONE << stale_line_1) :
      {LINES{1'b0}};

  assign stale_lines = stale_0 | stale_1;

  // TOUCH
  // A hit touches the tree one cycle after its first P1 cycle, to keep the selection off the
  // path into the 64 trees. Both candidates are kept for the disagreement counts.
  reg             touch_valid_reg;
  reg             touch_partial_reg;
  reg             touch_cand_0_reg;
  reg             touch_cand_1_reg;
  reg [SET_W-1:0] touch_set_reg;
  reg [WAY_W-1:0] touch_way_reg;
  reg [WAY_W-1:0] touch_way_0_reg;
  reg [WAY_W-1:0] touch_way_1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      touch_valid_reg <= 1'b0;
    end else begin
      touch_valid_reg <= p1_first && p1_hit;
    end
  end

  always @(posedge clk) begin
    touch_partial_reg <= p1_partial;
    touch_set_reg     <= p1_set;
    touch_way_reg     <= p1_way;
    touch_cand_0_reg  <= p1_cand_0[`LFE_TCC_VALID_BIT];
    touch_cand_1_reg  <= p1_cand_1[`LFE_TCC_VALID_BIT];
    touch_way_0_reg   <= p1_cand_0[`LFE_TCC_WAY_LSB+:WAY_W];
    touch_way_1_reg   <= p1_cand_1[`LFE_TCC_WAY_LSB+:WAY_W];
  end

  assign touch_valid   = touch_valid_reg;
  assign touch_partial = touch_partial_reg;
  assign touch_set     = touch_set_reg;
  assign touch_way     = touch_way_reg;
  assign touch_cand_0  = touch_cand_0_reg;
  assign touch_cand_1  = touch_cand_1_reg;
  assign touch_way_0   = touch_way_0_reg;
  assign touch_way_1   = touch_way_1_reg;

endmodule
