// Bound checker for the prediction stages.
`include "lfe_defs.vh"

module lfe_npc_chk (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         rep_valid,
    input wire                         ftq_wr_valid,
    input wire                         ftq_wr_ready,
    input wire [       `LFE_BLK_W-1:0] ftq_wr_blk,
    input wire                         p0_valid_reg,
    input wire [ `LFE_GHIST_PTR_W-1:0] ghist_ptr_reg,
    input wire [`LFE_UBTB_ENTRIES-1:0] ubtb_hit,
    input wire [`LFE_UBTB_ENTRIES-1:0] train_hit,
    input wire                         train_en
);

  localparam HPTR_W = `LFE_GHIST_PTR_W;
  localparam integer HIST_LEN = `LFE_GHIST_LEN;
  localparam integer HBITS = `LFE_GHIST_BITS;

  logic started_reg;  // a redirect has been applied since reset

  always_ff @(posedge clk) begin
    if (!rst_n) started_reg <= 1'b0;
    else if (rep_valid) started_reg <= 1'b1;
  end

  function automatic logic [HPTR_W-1:0] hist_advance(input logic [HPTR_W-1:0] ptr);
    return (int'(ptr) == HIST_LEN - HBITS) ? '0 : ptr + HPTR_W'(HBITS);
  endfunction

  wire [`LFE_HOFF_W-1:0] wr_end = ftq_wr_blk[`LFE_BLK_END_LSB+:`LFE_HOFF_W];
  wire [            3:0] wr_start_half = ftq_wr_blk[`LFE_BLK_START_LSB+1+:4];
  wire                   wr_hist_odd = ftq_wr_blk[`LFE_BLK_HPTR_LSB];

  // IDLE UNTIL THE FIRST REDIRECT
  a_idle_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !started_reg |-> !ftq_wr_valid && !p0_valid_reg)
  else $error("npc: FTQ write or active P0 before the first redirect");

  // FTQ WRITE HANDSHAKE
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftq_wr_valid && !ftq_wr_ready && !rep_valid |=> ftq_wr_valid && $stable(
      ftq_wr_blk
  ))
  else $error("npc: FTQ write dropped or changed while not ready");

  a_wr_end_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftq_wr_valid |-> wr_end <= `LFE_HOFF_STRADDLE && wr_end > {1'b0, wr_start_half})
  else $error("npc: block end %0d outside its window", wr_end);

  a_wr_hist_ptr_even :
  assert property (@(posedge clk) disable iff (!rst_n) ftq_wr_valid |-> !wr_hist_odd)
  else $error("npc: block history pointer is odd");

  // HISTORY POINTER
  a_hist_ptr_even :
  assert property (@(posedge clk) disable iff (!rst_n) !ghist_ptr_reg[0])
  else $error("npc: history pointer is odd");

  a_hist_ptr_step :
  assert property (@(posedge clk) disable iff (!rst_n) !rep_valid |=> ghist_ptr_reg == $past(
      ghist_ptr_reg
  ) || ghist_ptr_reg == hist_advance(
      $past(ghist_ptr_reg)
  ))
  else $error("npc: history pointer moved by other than 0 or 2 outside repair");

  // MICRO-BTB
  a_ubtb_single_hit :
  assert property (@(posedge clk) disable iff (!rst_n) p0_valid_reg |-> $onehot0(ubtb_hit))
  else $error("npc: several micro-BTB entries hit one block start");

  a_train_single_hit :
  assert property (@(posedge clk) disable iff (!rst_n) train_en |-> $onehot0(train_hit))
  else $error("npc: several micro-BTB entries hit the trained block start");

  // COVERAGE
  c_wr_stall :
  cover property (@(posedge clk) disable iff (!rst_n) ftq_wr_valid && !ftq_wr_ready && !rep_valid);
  c_ubtb_hit_taken :
  cover property (@(posedge clk) disable iff (!rst_n)
      ftq_wr_valid && ftq_wr_blk[`LFE_BLK_UHIT_BIT] && ftq_wr_blk[`LFE_BLK_TAKEN_BIT]);
  c_wr_straddle :
  cover property (@(posedge clk) disable iff (!rst_n) ftq_wr_valid && wr_end == `LFE_HOFF_STRADDLE);

endmodule
