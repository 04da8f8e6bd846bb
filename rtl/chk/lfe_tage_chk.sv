// Assertions for the TAGE predictor, bound into lfe_tage.
`include "lfe_defs.vh"

module lfe_tage_chk #(
    parameter int QUEUE_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                        lk_valid,
    input logic                        lk_prio,
    input logic                        lk_ready,
    input logic                        adv,
    input logic [ `LFE_TAGE_SLOTS-1:0] p1_pred,
    input logic [`LFE_TAGE_META_W-1:0] p1_meta,
    input logic                        trn_valid,
    input logic                        req_valid_reg,
    input logic                        trn_drop_event,

    // internal state
    input logic       head_valid,
    input logic       head_pop,
    input logic [1:0] look,
    input logic [1:0] write_bank,
    input logic       age_start,
    input logic [3:0] queue_count
);

  // CHECK ENABLE
  // The checks are off until rst_n has also been high at a falling edge. The edge that ends a
  // reset samples the reset cycle, and a simulator that reads rst_n after that edge finds it high.
  logic live_reg = 1'b0;
  logic live;

  always @(negedge clk) live_reg <= rst_n;

  assign live = rst_n && live_reg;

  localparam int PROV_W = 3;
  localparam logic [3:0] COUNT_FULL = 4'(QUEUE_DEPTH);

  logic loaded_reg;  // P1 has been loaded since reset

  always_ff @(posedge clk) begin
    if (!rst_n) loaded_reg <= 1'b0;
    else if (adv) loaded_reg <= 1'b1;
  end

  // LOOKUP PORT
  a_valid_ready :
  assert property (@(posedge clk) disable iff (!live) lk_valid |-> lk_ready)
  else $error("tage: lookup issued while lk_ready is low");

  a_prio_ready :
  assert property (@(posedge clk) disable iff (!live) lk_prio |-> lk_ready)
  else $error("tage: lk_ready low against lk_prio");

  a_ready_bound :
  assert property (@(posedge clk) disable iff (!live) !lk_ready |=> lk_ready)
  else $error("tage: lk_ready low in two cycles running");

  a_steal_writes :
  assert property (@(posedge clk) disable iff (!live) !lk_ready |-> head_pop)
  else $error("tage: lk_ready low without a training write");

  // BANKS
  a_bank_one_user :
  assert property (@(posedge clk) disable iff (!live) (look & write_bank) == '0)
  else $error("tage: two accesses to one bank in a cycle");

  a_one_lookup_bank :
  assert property (@(posedge clk) disable iff (!live) $onehot0(look) && (lk_valid == |look))
  else $error("tage: lookup bank select wrong");

  a_write_from_head :
  assert property (@(posedge clk) disable iff (!live) |write_bank == head_pop)
  else $error("tage: write bank and queue pop disagree");

  // QUEUE
  a_queue_range :
  assert property (@(posedge clk) disable iff (!live) queue_count <= COUNT_FULL)
  else $error("tage: queue count %0d out of range", queue_count);

  a_queue_head :
  assert property (@(posedge clk) disable iff (!live) head_valid == (queue_count != '0))
  else $error("tage: queue head valid disagrees with the count");

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!live) head_pop |-> head_valid)
  else $error("tage: pop from an empty queue");

  a_drop_full :
  assert property (@(posedge clk) disable iff (!live)
      trn_drop_event |-> req_valid_reg && queue_count == COUNT_FULL)
  else $error("tage: update dropped while the queue had room");

  a_request :
  assert property (@(posedge clk) disable iff (!live) trn_valid |=> req_valid_reg)
  else $error("tage: committed block not registered");

  a_reset_empty :
  assert property (@(posedge clk) !rst_n |=> queue_count == '0 && lk_ready)
  else $error("tage: queue not empty or lookup held off after reset");

  // P1 RESULT
  a_p1_stable :
  assert property (@(posedge clk) disable iff (!live) loaded_reg && !adv |=> p1_pred === $past(
      p1_pred
  ) && p1_meta === $past(
      p1_meta
  ))
  else $error("tage: P1 result changed without adv");

  // Array content is unknown until written, so an unknown provider is not checked.
  a_provider_range :
  assert property (@(posedge clk) disable iff (!live) loaded_reg && !$isunknown(
      p1_meta[PROV_W-1:0]
  ) |-> p1_meta[PROV_W-1:0] <= PROV_W'(`LFE_TAGE_TABLES))
  else $error("tage: provider %0d out of range", p1_meta[PROV_W-1:0]);

  // COVERAGE
  c_steal :
  cover property (@(posedge clk) disable iff (!live) !lk_ready);
  c_prio_conflict :
  cover property (@(posedge clk) disable iff (!live) lk_prio && lk_valid && head_valid && !head_pop);
  c_drop :
  cover property (@(posedge clk) disable iff (!live) trn_drop_event);
  c_age :
  cover property (@(posedge clk) disable iff (!live) age_start);
  c_stall_write :
  cover property (@(posedge clk) disable iff (!live) !lk_valid && !adv && head_pop);

endmodule
