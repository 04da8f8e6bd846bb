// Formal harness for trace lines read after fence.i, clears and I-cache kills.
`include "lfe_defs.vh"
`include "lfe_tcache_desc.vh"

module tcache_inval (
    input wire clk,
    input wire rst_n,

    input wire [`LFE_CTX_W-1:0] ctx,
    input wire                  tc_disable,
    input wire                  fence_clear,

    input wire                       lk_valid,
    input wire                       lk_prio,
    input wire                       adv,
    input wire [      `LFE_VA_W-1:0] lk_pc,
    input wire [`LFE_TAGE_SLOTS-1:0] p1_pred,

    input wire                       lkb_valid,
    input wire                       advb,
    input wire [      `LFE_VA_W-1:0] lkb_pc,
    input wire [`LFE_TAGE_SLOTS-1:0] p1b_pred,

    input wire                      rd_valid,
    input wire [ `LFE_TC_SET_W-1:0] rd_set,
    input wire [ `LFE_TC_WAY_W-1:0] rd_way,
    input wire [`LFE_TC_NAME_W-1:0] rd_name,
    input wire                      rd_mark,

    input wire                      rdb_valid,
    input wire [ `LFE_TC_SET_W-1:0] rdb_set,
    input wire [ `LFE_TC_WAY_W-1:0] rdb_way,
    input wire [`LFE_TC_NAME_W-1:0] rdb_name,
    input wire                      rdb_mark,

    input wire                  wr_valid,
    input wire [`LFE_TFL_W-1:0] wr_line,

    input wire                     kill_valid,
    input wire [`LFE_IC_SET_W-1:0] kill_set,
    input wire [`LFE_IC_WAY_W-1:0] kill_way
);

  localparam integer UOPS = `LFE_TC_UOPS;
  localparam integer TCU_W = `LFE_TCU_W;
  localparam integer SRCS = `LFE_TC_SRCS;
  localparam integer SRC_W = `LFE_TC_SRC_W;
  // Bit 31 of the instruction is payload to the trace cache, so it marks the watched micro-ops.
  localparam integer MARK_TCU = `LFE_TCU_INSTR_LSB + `LFE_INSTR_W - 1;
  localparam integer SRCS_W = SRCS * SRC_W;

  `include "trace_marks.svh"

  wire rd_ok;
  wire [UOPS*TCU_W-1:0] rd_uops;
  wire rdb_ok;
  wire [UOPS*TCU_W-1:0] rdb_uops;
  wire wr_ready;

  lfe_tcache dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx          (ctx),
      .tc_disable   (tc_disable),
      .fence_clear  (fence_clear),
      .lk_valid     (lk_valid),
      .lk_prio      (lk_prio),
      .adv          (adv),
      .lk_pc        (lk_pc),
      .lk_ready     (),
      .p1_pred      (p1_pred),
      .p1_hit       (),
      .p1_partial   (),
      .p1_way       (),
      .p1_set       (),
      .p1_len       (),
      .p1_path      (),
      .p1_xrec      (),
      .p1_xret      (),
      .p1_exit_kind (),
      .p1_exit_taken(),
      .p1_exit_next (),
      .p1_exit_fall (),
      .p1_exit_end  (),
      .lkb_valid     (lkb_valid),
      .advb          (advb),
      .lkb_pc        (lkb_pc),
      .p1b_pred      (p1b_pred),
      .p1b_hit       (),
      .p1b_partial   (),
      .p1b_way       (),
      .p1b_set       (),
      .p1b_len       (),
      .p1b_path      (),
      .p1b_xrec      (),
      .p1b_xret      (),
      .p1b_exit_kind (),
      .p1b_exit_taken(),
      .p1b_exit_next (),
      .p1b_exit_fall (),
      .p1b_exit_end  (),
      .rd_valid     (rd_valid),
      .rd_set       (rd_set),
      .rd_way       (rd_way),
      .rd_name      (rd_name),
      .rd_mark      (rd_mark),
      .rd_ok        (rd_ok),
      .rd_uops      (rd_uops),
      .rdb_valid    (rdb_valid),
      .rdb_set      (rdb_set),
      .rdb_way      (rdb_way),
      .rdb_name     (rdb_name),
      .rdb_mark     (rdb_mark),
      .rdb_ok       (rdb_ok),
      .rdb_uops     (rdb_uops),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_line      (wr_line),
      .kill_valid   (kill_valid),
      .kill_set     (kill_set),
      .kill_way     (kill_way),
      .chg_vec      (),
      .wr_abort     (),
      .sel_hold     (),
      .fill_event   (),
      .kill_event   (),
      .rd_conflict_event()
  );

  // WATCHED BYTES
  // Lines built from one I-cache location carry the mark until the first fence, clear or kill
  // of that location after a marked line was offered. From then on the fill unit offers no
  // marked line, and no marked micro-op may be read out.
  // The location is held from a free start value, because read_slang keeps no anyconst.
  reg [`LFE_IC_SET_W-1:0] watch_set;
  reg [`LFE_IC_WAY_W-1:0] watch_way;

  always @(posedge clk) begin
    watch_set <= watch_set;
    watch_way <= watch_way;
  end

  reg started_reg;
  reg seen_reg;  // a marked line has been offered
  reg stale_reg;
  initial started_reg = 1'b0;

  wire wr_marked = uops_marked(wr_line[`LFE_TFL_UOP_LSB+:UOPS*TCU_W]);
  wire rd_marked = uops_marked(rd_uops);
  wire rdb_marked = uops_marked(rdb_uops);
  wire wr_records = srcs_record(wr_line[`LFE_TFL_SRC_LSB+:SRCS_W], watch_set, watch_way);

  wire wr_offer = wr_valid && wr_marked;
  wire watch_kill = kill_valid && kill_set == watch_set && kill_way == watch_way;
  wire stale_event = (seen_reg || wr_offer) && (fence_clear || tc_disable || watch_kill);

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= 1'b1;
      seen_reg    <= 1'b0;
      stale_reg   <= 1'b0;
    end else begin
      if (wr_offer) seen_reg <= 1'b1;
      if (stale_event) stale_reg <= 1'b1;
    end
  end

  // FILL UNIT RULES
  // A marked line records the watched location, and none is offered after the cycle of the
  // fence, clear or kill. The fill-unit proof shows both.
  always @* begin
    if (!started_reg) assume (!rst_n);
    if (wr_offer) assume (wr_records && !stale_reg);
  end

  // PROPERTY
  // A read that returns data in the cycle of the fence, clear or kill itself was started
  // before it, so the check starts in the next cycle. Both data copies are checked.
  always @* begin
    if (rst_n && started_reg && stale_reg) assert (!(rd_ok && rd_marked));
    if (rst_n && started_reg && stale_reg) assert (!(rdb_ok && rdb_marked));
  end

  // INVARIANTS
  // These make the property inductive. Every line and the line being written are covered.
  localparam integer LINES = `LFE_TC_LINES;
  localparam [1:0] WRITE_IDLE = 2'd0;
  localparam [1:0] WRITE_DATA = 2'd2;

  wire [`LFE_TFL_W-1:0] write_line = dut.u_write.line_reg;
  wire write_busy = dut.u_write.state_reg != WRITE_IDLE;
  wire write_marked = uops_marked(write_line[`LFE_TFL_UOP_LSB+:UOPS*TCU_W]);
  wire write_records = srcs_record(write_line[`LFE_TFL_SRC_LSB+:SRCS_W], watch_set, watch_way);
  wire [`LFE_TC_LINE_W-1:0] write_target = {dut.tag_set, dut.u_write.way_reg};

  logic [LINES-1:0] line_marked;
  logic [LINES-1:0] lineb_marked;
  logic [LINES-1:0] line_records;

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      line_marked[l]  = uops_marked(dut.u_read.u_data.g_flop.mem[l][`LFE_TCW_UOP_LSB+:UOPS*TCU_W]);
      lineb_marked[l] = uops_marked(dut.u_read_b.u_data.g_flop.mem[l][`LFE_TCW_UOP_LSB+:UOPS*TCU_W]);
      line_records[l] = srcs_record(dut.src_reg[l*SRCS_W+:SRCS_W], watch_set, watch_way);
    end
  end

  always @* begin
    if (rst_n && started_reg) begin
      // a marked line in the writer records the location, and none is left once stale
      if (write_busy && write_marked) assert (write_records);
      if (write_busy && stale_reg) assert (!write_marked);
      if (dut.u_write.state_reg == WRITE_DATA) assert (!dut.valid_reg[write_target]);

      // the chicken bit holds the cache empty
      if (dut.disable_reg) assert (dut.valid_reg == '0 && !write_busy);

      // a valid line with marks records the location, and none is left once stale
      for (int l = 0; l < LINES; l++) begin
        if (dut.valid_reg[l] && line_marked[l]) assert (line_records[l]);
        if (dut.valid_reg[l] && stale_reg) assert (!line_marked[l]);
        if (dut.valid_reg[l] && lineb_marked[l]) assert (line_records[l]);
        if (dut.valid_reg[l] && stale_reg) assert (!lineb_marked[l]);
      end

      // a read that can still succeed holds unmarked data
      if (stale_reg && dut.u_read.pending_reg && dut.valid_reg[dut.u_read.line_reg] &&
          !dut.u_read.stop_reg)
        assert (!rd_marked);
      if (stale_reg && dut.u_read_b.pending_reg && dut.valid_reg[dut.u_read_b.line_reg] &&
          !dut.u_read_b.stop_reg)
        assert (!rdb_marked);
    end
  end

endmodule
