// Bound checker for the main BTB.
`include "lfe_defs.vh"

module lfe_btb_chk #(
    parameter int XFERS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                         lk_valid,
    input logic                         lk_prio,
    input logic                         lk_ready,
    input logic                         adv,
    input logic                         flush,
    input logic                         p1_kill,
    input logic [            XFERS-1:0] p1_xfer_valid,
    input logic [XFERS*`LFE_HOFF_W-1:0] p1_xfer_end,
    input logic                         trn_drop_event,

    input logic         p0_valid_reg,
    input logic         p0_holds,
    input logic         p0_bank_reg,
    input logic         lk_bank,
    input logic         wr_grant,
    input logic         wr_bank,
    input logic [511:0] wr_row,
    input logic         rd_grant,
    input logic         rd_bank,
    input logic         rd_hazard,
    input logic         mod_valid_reg,
    input logic         row_write,
    input logic [  1:0] wbuf_valid_reg,
    input logic [  2:0] q_count_reg
);

  localparam int HOFF_W = `LFE_HOFF_W;
  localparam int KIND_W = `LFE_XFER_W;
  localparam int XFER_BITS = 28;
  localparam int WAY_BITS = 128;
  localparam int WAYS = 4;
  localparam int QUEUE = 4;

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

  // LOOKUP INTERFACE
  a_valid_ready :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid |-> lk_ready)
  else $error("btb: lookup issued while lk_ready is low");

  a_prio_ready :
  assert property (@(posedge clk) disable iff (!rst_n) lk_prio |-> lk_ready)
  else $error("btb: priority lookup refused");

  a_p0_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_valid |-> !p0_valid_reg || adv || flush || p1_kill)
  else $error("btb: lookup replaced a P0 block that neither advanced nor was squashed");

  a_adv_p0 :
  assert property (@(posedge clk) disable iff (!rst_n) adv |-> p0_valid_reg)
  else $error("btb: adv with an empty P0");

  // BANK SHARING
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(wr_grant && rd_grant && wr_bank == rd_bank) &&
      !(lk_valid && wr_grant && lk_bank == wr_bank) &&
      !(lk_valid && rd_grant && lk_bank == rd_bank))
  else $error("btb: two accesses to one bank in one cycle");

  a_pinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(p0_holds && ((wr_grant && p0_bank_reg == wr_bank) || (rd_grant && p0_bank_reg == rd_bank))))
  else $error("btb: training took the bank whose read data a stalled P0 holds");

  a_refuse_once :
  assert property (@(posedge clk) disable iff (!rst_n) !lk_ready |=> lk_ready)
  else $error("btb: training refused lookups in two cycles running");

  // UPDATE PIPELINE
  a_wbuf_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      mod_valid_reg && row_write |-> !(&wbuf_valid_reg))
  else $error("btb: updated row with no room in the write buffer");

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> !rd_hazard)
  else $error("btb: set read while an older update of it is pending");

  a_write_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) wr_grant |-> wr_ordered)
  else $error("btb: written row has transfers out of order or out of range");

  // TRAINING QUEUE
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) q_count_reg <= QUEUE)
  else $error("btb: training queue over %0d", QUEUE);

  a_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n) trn_drop_event |-> q_count_reg == QUEUE)
  else $error("btb: training dropped with room in the queue");

  // P1 ENTRY
  a_p1_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) p1_ordered)
  else $error("btb: P1 transfers not packed in end order");

  // COVERAGE
  c_forced :
  cover property (@(posedge clk) disable iff (!rst_n) !lk_ready && (wr_grant || rd_grant));
  c_read_and_write :
  cover property (@(posedge clk) disable iff (!rst_n) wr_grant && rd_grant);
  c_hazard_wait :
  cover property (@(posedge clk) disable iff (!rst_n) q_count_reg != 0 && rd_hazard);
  c_pinned_wait :
  cover property (@(posedge clk) disable iff (!rst_n) p0_holds && wbuf_valid_reg != 0);
  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) trn_drop_event);
  c_four_xfers :
  cover property (@(posedge clk) disable iff (!rst_n) &p1_xfer_valid);

endmodule
