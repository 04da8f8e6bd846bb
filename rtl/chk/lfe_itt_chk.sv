// Bound checker for the indirect target table.
`include "lfe_defs.vh"

module lfe_itt_chk (
    input logic clk,
    input logic rst_n,

    input logic lk_valid,
    input logic lk_prio,
    input logic lk_ready,
    input logic adv,
    input logic flush,
    input logic p1_kill,
    input logic trn_valid,

    input logic       p0_valid_reg,
    input logic       p0_holds,
    input logic       p0_bank_reg,
    input logic       lk_bank,
    input logic       wr_grant,
    input logic       wr_bank,
    input logic       rd_grant,
    input logic       rd_bank,
    input logic       rd_hazard,
    input logic       mod_valid_reg,
    input logic       new_write,
    input logic [1:0] wbuf_valid_reg,
    input logic [1:0] q_count_reg
);

  localparam int QUEUE = 2;

  // LOOKUP INTERFACE
  a_valid_ready :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid |-> lk_ready)
  else $error("itt: lookup issued while lk_ready is low");

  a_prio_ready :
  assert property (@(posedge clk) disable iff (!rst_n) lk_prio |-> lk_ready)
  else $error("itt: priority lookup refused");

  a_p0_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_valid |-> !p0_valid_reg || adv || flush || p1_kill)
  else $error("itt: lookup replaced a P0 block that neither advanced nor was squashed");

  a_adv_p0 :
  assert property (@(posedge clk) disable iff (!rst_n) adv |-> p0_valid_reg)
  else $error("itt: adv with an empty P0");

  // BANK SHARING
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(wr_grant && rd_grant && wr_bank == rd_bank) &&
      !(lk_valid && wr_grant && lk_bank == wr_bank) &&
      !(lk_valid && rd_grant && lk_bank == rd_bank))
  else $error("itt: two accesses to one bank in one cycle");

  a_pinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(p0_holds && ((wr_grant && p0_bank_reg == wr_bank) || (rd_grant && p0_bank_reg == rd_bank))))
  else $error("itt: training took the bank whose read data a stalled P0 holds");

  a_refuse_once :
  assert property (@(posedge clk) disable iff (!rst_n) !lk_ready |=> lk_ready)
  else $error("itt: training refused lookups in two cycles running");

  // UPDATE PIPELINE
  a_wbuf_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      mod_valid_reg && new_write |-> !(&wbuf_valid_reg))
  else $error("itt: updated entry with no room in the write buffer");

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> !rd_hazard)
  else $error("itt: entry read while an older update of it is pending");

  // TRAINING QUEUE
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) q_count_reg <= QUEUE)
  else $error("itt: training queue over %0d", QUEUE);

  // COVERAGE
  c_forced :
  cover property (@(posedge clk) disable iff (!rst_n) !lk_ready && (wr_grant || rd_grant));
  c_hazard_wait :
  cover property (@(posedge clk) disable iff (!rst_n) q_count_reg != 0 && rd_hazard);
  c_full_drop :
  cover property (@(posedge clk) disable iff (!rst_n) trn_valid && q_count_reg == QUEUE);

endmodule
