// Assertions for predecode, bound into lfe_predecode.
`include "lfe_defs.vh"

module lfe_predecode_chk (
    input logic clk,
    input logic rst_n,

    input logic be_flush,
    input logic rep_valid,

    input logic                       fb_valid,
    input logic                       fb_pop,
    input logic [ `LFE_FTQ_IDX_W-1:0] fb_ftq_idx,
    // Offset bits 4:1 of the block start do not bear on the window base.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [      `LFE_VA_W-1:0] fb_start_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [      `LFE_VA_W-1:0] fb_win_va,
    input logic                       fb_cont,
    input logic                       fb_last,
    input logic [     `LFE_EXC_W-1:0] fb_exc,
    input logic [`LFE_UOPQ_CNT_W-1:0] uopq_free,

    input logic [`LFE_LANES-1:0] pd_valid,
    input logic                  dec_rdr_valid,
    input logic                  dec_rdr_at,

    // internal
    input logic                      phase_reg,
    input logic                      drop_reg,
    input logic                      carry_valid_reg,
    input logic [`LFE_FTQ_IDX_W-1:0] carry_idx_reg
);

  // CHECK ENABLE
  // The checks are off until rst_n has also been high at a falling edge. The edge that ends a
  // reset samples the reset cycle, and a simulator that reads rst_n after that edge finds it high.
  logic live_reg = 1'b0;
  logic live;

  always @(negedge clk) live_reg <= rst_n;

  assign live = rst_n && live_reg;

  localparam logic [`LFE_UOPQ_CNT_W-1:0] GROUP_CREDIT = `LFE_UOPQ_CNT_W'(2 * `LFE_LANES);
  localparam int WIN_W = `LFE_VA_W - `LFE_WIN_OFF_W;

  logic             pop;
  logic [WIN_W-1:0] start_win;

  assign pop       = fb_valid & fb_pop;
  assign start_win = fb_start_pc[`LFE_VA_W-1:`LFE_WIN_OFF_W];

  // REDIRECTS SINCE THE LAST REPAIR
  logic raised_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) raised_reg <= 1'b0;
    else raised_reg <= ~be_flush & ~rep_valid & (raised_reg | dec_rdr_valid);
  end

  // GROUP
  a_packed :
  assert property (@(posedge clk) disable iff (!live) (pd_valid & (pd_valid + 1'b1)) == '0);

  a_credit :
  assert property (@(posedge clk) disable iff (!live) (uopq_free < GROUP_CREDIT) |=> pd_valid == '0);

  a_drop_quiet :
  assert property (@(posedge clk) disable iff (!live) drop_reg |=> pd_valid == '0 && !dec_rdr_valid);

  a_flush_clears :
  assert property (@(posedge clk) disable iff (!live)
    be_flush |=> pd_valid == '0 && !dec_rdr_valid && !drop_reg && !carry_valid_reg && !phase_reg);

  // REDIRECT
  a_redirect_once :
  assert property (@(posedge clk) disable iff (!live) dec_rdr_valid |-> !raised_reg);

  a_redirect_drops :
  assert property (@(posedge clk) disable iff (!live) dec_rdr_valid |-> drop_reg);

  // CARRY AND BUNDLES
  a_carry_same_block :
  assert property (@(posedge clk) disable iff (!live)
    pop && fb_cont && !drop_reg |-> carry_valid_reg && carry_idx_reg == fb_ftq_idx);

  a_carry_before_window :
  assert property (@(posedge clk) disable iff (!live)
    fb_valid && !fb_cont && !drop_reg |-> !carry_valid_reg);

  a_phase_held :
  assert property (@(posedge clk) disable iff (!live) phase_reg |-> fb_valid && !fb_cont);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!live) fb_pop |-> fb_valid);

  // The window base is not read by predecode, which forms every address from the block start.
  a_window_base :
  assert property (@(posedge clk) disable iff (!live)
    fb_valid |-> fb_win_va == {start_win + WIN_W'(fb_cont), `LFE_WIN_OFF_W'(0)});

  a_start_aligned :
  assert property (@(posedge clk) disable iff (!live) fb_valid |-> !fb_start_pc[0]);

  a_cont_last :
  assert property (@(posedge clk) disable iff (!live) fb_valid && fb_cont |-> fb_last);

  // COVERAGE
  c_two_cycles :
  cover property (@(posedge clk) disable iff (!live) phase_reg && pop);
  c_straddle :
  cover property (@(posedge clk) disable iff (!live) pop && fb_cont && carry_valid_reg);
  c_cont_fault :
  cover property (@(posedge clk) disable iff (!live)
    pop && fb_cont && carry_valid_reg && fb_exc != `LFE_EXC_NONE);
  c_redirect_at :
  cover property (@(posedge clk) disable iff (!live) dec_rdr_valid && dec_rdr_at);
  c_credit_wait :
  cover property (@(posedge clk) disable iff (!live)
    fb_valid && !drop_reg && uopq_free < GROUP_CREDIT && !fb_pop);
  c_drop_pop :
  cover property (@(posedge clk) disable iff (!live) drop_reg && pop);

endmodule
