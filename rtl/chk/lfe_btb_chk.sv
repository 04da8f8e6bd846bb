// Bound checker for the main BTB.
`include "lfe_defs.vh"

module lfe_btb_chk #(
    parameter int XFERS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                         adv,
    input logic [                  3:0] p0_upper,
    input logic [          2*XFERS-1:0] p0_keep,
    input logic [            XFERS-1:0] p1_xfer_valid,
    input logic [XFERS*`LFE_HOFF_W-1:0] p1_xfer_end,
    input logic                         trn_drop_event,

    input logic         wr_grant,
    input logic [511:0] wr_row,
    input logic         rd_grant,
    input logic         rd_hazard,
    input logic         mod_valid_reg,
    input logic         row_write,
    input logic [  1:0] wbuf_valid_reg,
    input logic         wbuf_head_reg,
    input logic         wbuf_tail_reg,
    input logic [  3:0] q_count_reg
);

  // CHECK ENABLE
  // The checks are off until rst_n has also been high at a falling edge. The edge that ends a
  // reset samples the reset cycle, and a simulator that reads rst_n after that edge finds it high.
  logic live_reg = 1'b0;
  logic live;

  always @(negedge clk) live_reg <= rst_n;

  assign live = rst_n && live_reg;

  localparam int HOFF_W = `LFE_HOFF_W;
  localparam int KIND_W = `LFE_XFER_W;
  localparam int XFER_BITS = 28;
  localparam int WAY_BITS = 128;
  localparam int WAYS = 4;
  localparam int TAG_LSB = XFERS * XFER_BITS;
  localparam int TAG_W = 15;
  localparam int QUEUE = 8;

  // Transfers of a way are packed from slot 0, end in 1 to 17 and rise strictly.
  function automatic logic way_ordered(input logic [WAY_BITS-1:0] way);
    logic       ok;
    logic       seen_empty;
    logic [4:0] last_end;
    ok         = 1'b1;
    seen_empty = 1'b0;
    last_end   = '0;
    for (int t = 0; t < XFERS; t++) begin
      logic [KIND_W-1:0] kind;
      logic [HOFF_W-1:0] xend;
      kind = way[t*XFER_BITS+:KIND_W];
      xend = way[t*XFER_BITS+KIND_W+:HOFF_W];
      if (kind == `LFE_XFER_NONE) begin
        seen_empty = 1'b1;
      end else begin
        if (seen_empty || xend == 0 || xend > `LFE_HOFF_STRADDLE || xend <= last_end) ok = 1'b0;
        last_end = xend;
      end
    end
    return ok;
  endfunction

  logic wr_ordered;
  always_comb begin
    wr_ordered = 1'b1;
    for (int w = 0; w < WAYS; w++) begin
      if (!way_ordered(wr_row[w*WAY_BITS+:WAY_BITS])) wr_ordered = 1'b0;
    end
  end

  // Ways that share a tag hold one window: at most two, the lower one full, and every end of
  // the upper one past every end of the lower one.
  function automatic logic way_valid(input logic [WAY_BITS-1:0] way);
    logic any;
    any = 1'b0;
    for (int t = 0; t < XFERS; t++) begin
      if (way[t*XFER_BITS+:KIND_W] != `LFE_XFER_NONE) any = 1'b1;
    end
    return any;
  endfunction

  function automatic logic [HOFF_W-1:0] way_end(input logic [WAY_BITS-1:0] way, input int t);
    return way[t*XFER_BITS+KIND_W+:HOFF_W];
  endfunction

  function automatic logic ways_split(input logic [WAY_BITS-1:0] lower,
                                      input logic [WAY_BITS-1:0] upper);
    return lower[(XFERS-1)*XFER_BITS+:KIND_W] != `LFE_XFER_NONE &&
        way_end(lower, XFERS - 1) < way_end(upper, 0);
  endfunction

  logic wr_windows;
  always_comb begin
    wr_windows = 1'b1;
    for (int a = 0; a < WAYS; a++) begin
      int same;
      same = 0;
      for (int b = 0; b < WAYS; b++) begin
        logic [WAY_BITS-1:0] way_a;
        logic [WAY_BITS-1:0] way_b;
        way_a = wr_row[a*WAY_BITS+:WAY_BITS];
        way_b = wr_row[b*WAY_BITS+:WAY_BITS];
        if (b != a && way_valid(way_a) && way_valid(way_b) &&
            way_a[TAG_LSB+:TAG_W] == way_b[TAG_LSB+:TAG_W]) begin
          same++;
          if (!ways_split(way_a, way_b) && !ways_split(way_b, way_a)) wr_windows = 1'b0;
        end
      end
      if (same > 1) wr_windows = 1'b0;
    end
  end

  logic p1_ordered;
  always_comb begin
    p1_ordered = 1'b1;
    for (int t = 1; t < XFERS; t++) begin
      if (p1_xfer_valid[t]) begin
        if (!p1_xfer_valid[t-1]) p1_ordered = 1'b0;
        if (p1_xfer_end[t*HOFF_W+:HOFF_W] <= p1_xfer_end[(t-1)*HOFF_W+:HOFF_W]) p1_ordered = 1'b0;
      end
    end
  end

  // UPDATE PIPELINE
  a_wbuf_room :
  assert property (@(posedge clk) disable iff (!live)
      mod_valid_reg && row_write |-> !(&wbuf_valid_reg))
  else $error("btb: updated row with no room in the write buffer");

  // The oldest row waits at the head, and the tail is the free slot whenever one is free.
  a_wbuf_order :
  assert property (@(posedge clk) disable iff (!live)
      (wbuf_valid_reg == 2'b00 || wbuf_valid_reg == 2'b11) ? wbuf_head_reg == wbuf_tail_reg :
      wbuf_valid_reg[wbuf_head_reg] && wbuf_tail_reg != wbuf_head_reg)
  else $error("btb: write buffer head is not its oldest row");

  a_read_order :
  assert property (@(posedge clk) disable iff (!live) rd_grant |-> !rd_hazard)
  else $error("btb: set read while an older update of it is pending");

  a_write_ordered :
  assert property (@(posedge clk) disable iff (!live) wr_grant |-> wr_ordered)
  else $error("btb: written row has transfers out of order or out of range");

  a_write_windows :
  assert property (@(posedge clk) disable iff (!live) wr_grant |-> wr_windows)
  else $error("btb: written row holds a window in more than two ways or in overlapping ways");

  // TRAINING QUEUE
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!live) q_count_reg <= QUEUE)
  else $error("btb: training queue over %0d", QUEUE);

  a_drop_full :
  assert property (@(posedge clk) disable iff (!live) trn_drop_event |-> q_count_reg == QUEUE)
  else $error("btb: training dropped with room in the queue");

  // P1 ENTRY
  a_p1_ordered :
  assert property (@(posedge clk) disable iff (!live) p1_ordered)
  else $error("btb: P1 transfers not packed in end order");

  // COVERAGE
  c_hazard_wait :
  cover property (@(posedge clk) disable iff (!live) q_count_reg != 0 && rd_hazard);
  c_drop :
  cover property (@(posedge clk) disable iff (!live) trn_drop_event);
  c_four_xfers :
  cover property (@(posedge clk) disable iff (!live) &p1_xfer_valid);
  c_both_ways :
  cover property (@(posedge clk) disable iff (!live) adv && (|p0_upper) && p0_keep[XFERS-1]);

endmodule
