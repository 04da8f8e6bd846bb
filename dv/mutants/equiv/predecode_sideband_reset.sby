# Reset values of the predecode group's trace-source valid bit (pd_src_valid_reg) and unfit bit
# (pd_unfit_reg), proved unobservable without a bound. The fill unit is the only reader of the
# two bits, so the proof runs on predecode, decode and the fill unit wired as in lfe_top, with
# every other input free. The two bits, the group valid bits (pd_valid_reg) and the fill unit's
# registered copies (grp_valid_reg, grp_fit_reg) are kept. Every other register is cut open and
# shared by the original (gold) and the planted fault (gate), and its next value is compared.
# The three nets that read grp_fit_reg are compared and then shared as well. The kept registers
# start at zero in both copies, which covers every start state, because the copies differ only
# after a reset and every kept register is reset.

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv -I gold gold/lfe_rvc_expand.v gold/lfe_predecode.v gold/lfe_decode_lane.v
read_verilog -sv -I gold gold/lfe_decode.v gold/lfe_tfill_lane.v gold/lfe_tfill_queue.v
read_verilog -sv -I gold gold/lfe_tfill.v
read_verilog -sv -I gold sideband_pair.v
prep -top sideband_pair
flatten
memory_map
opt_clean
dffunmap
rename sideband_pair gold
expose -evert-dff gold/t:$dff gold/w:u_predecode.pd_src_valid_reg gold/w:u_predecode.pd_unfit_reg gold/w:u_predecode.pd_valid_reg gold/w:u_tfill.grp_valid_reg gold/w:u_tfill.grp_fit_reg %u %u %u %u %ci1 gold/t:$dff %i %d
expose -cut gold/w:u_tfill.grp_use gold/w:u_tfill.old_ok gold/w:u_tfill.new_ok
design -stash gold

read_verilog -sv -I gate gate/lfe_rvc_expand.v gate/lfe_predecode.v gate/lfe_decode_lane.v
read_verilog -sv -I gate gate/lfe_decode.v gate/lfe_tfill_lane.v gate/lfe_tfill_queue.v
read_verilog -sv -I gate gate/lfe_tfill.v
read_verilog -sv -I gate sideband_pair.v
prep -top sideband_pair
flatten
memory_map
opt_clean
dffunmap
rename sideband_pair gate
expose -evert-dff gate/t:$dff gate/w:u_predecode.pd_src_valid_reg gate/w:u_predecode.pd_unfit_reg gate/w:u_predecode.pd_valid_reg gate/w:u_tfill.grp_valid_reg gate/w:u_tfill.grp_fit_reg %u %u %u %u %ci1 gate/t:$dff %i %d
expose -cut gate/w:u_tfill.grp_use gate/w:u_tfill.old_ok gate/w:u_tfill.new_ok
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -zero -init
select -assert-count 10 t:$dff

[files]
gold gold
gate gate

[file sideband_pair.v]
`include "lfe_defs.vh"
module sideband_pair (
    input wire clk,
    input wire rst_n,
    input wire be_flush,
    input wire rep_valid,
    input wire fb_valid,
    output wire fb_pop,
    input wire [`LFE_FTQ_IDX_W-1:0] fb_ftq_idx,
    input wire [`LFE_VA_W-1:0] fb_start_pc,
    input wire [`LFE_HOFF_W-1:0] fb_end_hoff,
    input wire fb_taken,
    input wire [`LFE_XFER_W-1:0] fb_kind,
    input wire [`LFE_VA_W-1:0] fb_next_pc,
    input wire [`LFE_VA_W-1:0] fb_win_va,
    input wire fb_cont,
    input wire fb_last,
    input wire [`LFE_EXC_W-1:0] fb_exc,
    input wire [`LFE_IC_HALF_W-1:0] fb_data,
    input wire fb_src_valid,
    input wire [`LFE_IC_SET_W-1:0] fb_src_set,
    input wire [`LFE_IC_WAY_W-1:0] fb_src_way,
    input wire fb_unfit,
    input wire kill_valid,
    input wire [`LFE_IC_SET_W-1:0] kill_set,
    input wire [`LFE_IC_WAY_W-1:0] kill_way,
    input wire tc_clear,
    input wire [`LFE_UOPQ_CNT_W-1:0] uopq_free,
    output wire [`LFE_LANES-1:0] uop_valid,
    output wire [`LFE_LANES*`LFE_UOP_W-1:0] uop_lane,
    output wire dec_rdr_valid,
    output wire [`LFE_FTQ_IDX_W-1:0] dec_rdr_idx,
    output wire [`LFE_SLOT_W-1:0] dec_rdr_slot,
    output wire dec_rdr_at,
    output wire [`LFE_VA_W-1:0] dec_rdr_pc,
    output wire [`LFE_VA_W-1:0] dec_rdr_target,
    output wire [`LFE_HOFF_W-1:0] dec_rdr_end_hoff,
    output wire dec_rdr_taken,
    output wire [`LFE_XFER_W-1:0] dec_rdr_kind,
    input wire tc_disable,
    input wire fence_clear,
    input wire [`LFE_CTX_W-1:0] ctx,
    input wire fl_gap,
    input wire rep_none,
    input wire [`LFE_FTQ_IDX_W-1:0] rep_idx,
    input wire [`LFE_SLOT_W-1:0] rep_slot,
    input wire rep_at,
    output wire wr_valid,
    input wire wr_ready,
    output wire [`LFE_TFL_W-1:0] wr_line,
    input wire wr_abort,
    output wire drop_event
);
  wire [`LFE_LANES-1:0] pd_valid;
  wire [`LFE_LANES*`LFE_PDI_W-1:0] pd_lane;
  wire pd_src_valid;
  wire [`LFE_IC_SET_W-1:0] pd_src_set;
  wire [`LFE_IC_WAY_W-1:0] pd_src_way;
  wire pd_unfit;

  lfe_predecode u_predecode (
      .clk(clk), .rst_n(rst_n), .be_flush(be_flush), .rep_valid(rep_valid),
      .fb_valid(fb_valid), .fb_pop(fb_pop), .fb_ftq_idx(fb_ftq_idx), .fb_start_pc(fb_start_pc),
      .fb_end_hoff(fb_end_hoff), .fb_taken(fb_taken), .fb_kind(fb_kind), .fb_next_pc(fb_next_pc),
      .fb_win_va(fb_win_va), .fb_cont(fb_cont), .fb_last(fb_last), .fb_exc(fb_exc),
      .fb_data(fb_data), .fb_src_valid(fb_src_valid), .fb_src_set(fb_src_set),
      .fb_src_way(fb_src_way), .fb_unfit(fb_unfit), .kill_valid(kill_valid),
      .kill_set(kill_set), .kill_way(kill_way), .tc_clear(tc_clear), .uopq_free(uopq_free),
      .pd_valid(pd_valid), .pd_lane(pd_lane), .pd_src_valid(pd_src_valid),
      .pd_src_set(pd_src_set), .pd_src_way(pd_src_way), .pd_unfit(pd_unfit),
      .dec_rdr_valid(dec_rdr_valid), .dec_rdr_idx(dec_rdr_idx), .dec_rdr_slot(dec_rdr_slot),
      .dec_rdr_at(dec_rdr_at), .dec_rdr_pc(dec_rdr_pc), .dec_rdr_target(dec_rdr_target),
      .dec_rdr_end_hoff(dec_rdr_end_hoff), .dec_rdr_taken(dec_rdr_taken),
      .dec_rdr_kind(dec_rdr_kind)
  );

  lfe_decode u_decode (
      .pd_valid(pd_valid), .pd_lane(pd_lane), .uop_valid(uop_valid), .uop_lane(uop_lane)
  );

  lfe_tfill u_tfill (
      .clk(clk), .rst_n(rst_n), .tc_disable(tc_disable), .fence_clear(fence_clear), .ctx(ctx),
      .fl_valid(uop_valid), .fl_uop(uop_lane), .fl_src_valid(pd_src_valid),
      .fl_src_set(pd_src_set), .fl_src_way(pd_src_way), .fl_unfit(pd_unfit), .fl_gap(fl_gap),
      .rep_valid(rep_valid), .rep_none(rep_none), .rep_idx(rep_idx), .rep_slot(rep_slot),
      .rep_at(rep_at), .be_flush(be_flush), .kill_valid(kill_valid), .kill_set(kill_set),
      .kill_way(kill_way), .wr_valid(wr_valid), .wr_ready(wr_ready), .wr_line(wr_line),
      .wr_abort(wr_abort), .drop_event(drop_event)
  );
endmodule
