// Bound checker for the two-bank arbitration of the BTB and the ITT.
module lfe_bank_arb_chk (
    input logic clk,
    input logic rst_n,

    input logic lk_valid,
    input logic lk_prio,
    input logic lk_bank,
    input logic lk_ready,
    input logic adv,
    input logic flush,
    input logic p1_kill,
    input logic wr_want,
    input logic wr_bank,
    input logic wr_grant,
    input logic rd_want,
    input logic rd_bank,
    input logic rd_grant,

    input logic p0_valid_reg,
    input logic p0_bank_reg,
    input logic p0_holds
);

  // CHECK ENABLE
  // The checks are off until rst_n has also been high at a falling edge. The edge that ends a
  // reset samples the reset cycle, and a simulator that reads rst_n after that edge finds it high.
  logic live_reg = 1'b0;
  logic live;

  always @(negedge clk) live_reg <= rst_n;

  assign live = rst_n && live_reg;

  // LOOKUP INTERFACE
  a_valid_ready :
  assert property (@(posedge clk) disable iff (!live) lk_valid |-> lk_ready)
  else $error("%m: lookup issued while lk_ready is low");

  a_prio_ready :
  assert property (@(posedge clk) disable iff (!live) lk_prio |-> lk_ready)
  else $error("%m: priority lookup refused");

  a_p0_free :
  assert property (@(posedge clk) disable iff (!live)
      lk_valid |-> !p0_valid_reg || adv || flush || p1_kill)
  else $error("%m: lookup replaced a P0 block that neither advanced nor was squashed");

  a_adv_p0 :
  assert property (@(posedge clk) disable iff (!live) adv |-> p0_valid_reg)
  else $error("%m: adv with an empty P0");

  // BANK SHARING
  a_one_access :
  assert property (@(posedge clk) disable iff (!live)
      !(wr_grant && rd_grant && wr_bank == rd_bank) &&
      !(lk_valid && wr_grant && lk_bank == wr_bank) &&
      !(lk_valid && rd_grant && lk_bank == rd_bank))
  else $error("%m: two accesses to one bank in one cycle");

  a_grant_wanted :
  assert property (@(posedge clk) disable iff (!live) !(wr_grant && !wr_want) && !(rd_grant && !rd_want))
  else $error("%m: grant without a request");

  a_pinned :
  assert property (@(posedge clk) disable iff (!live)
      !(p0_holds && ((wr_grant && p0_bank_reg == wr_bank) || (rd_grant && p0_bank_reg == rd_bank))))
  else $error("%m: training took the bank whose read data a stalled P0 holds");

  a_refuse_once :
  assert property (@(posedge clk) disable iff (!live) !lk_ready |=> lk_ready)
  else $error("%m: training refused lookups in two cycles running");

  a_refuse_wanted :
  assert property (@(posedge clk) disable iff (!live) !lk_ready |-> wr_want || rd_want)
  else $error("%m: lookups refused with no training access waiting");

  // COVERAGE
  c_forced :
  cover property (@(posedge clk) disable iff (!live) !lk_ready && (wr_grant || rd_grant));
  c_read_and_write :
  cover property (@(posedge clk) disable iff (!live) wr_grant && rd_grant);
  c_pinned_wait :
  cover property (@(posedge clk) disable iff (!live) p0_holds && (wr_want || rd_want) &&
      !wr_grant && !rd_grant);

endmodule
