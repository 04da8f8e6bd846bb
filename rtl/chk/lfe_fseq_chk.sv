// Assertions for the fetch sequencer, bound into lfe_fseq.
`include "lfe_defs.vh"

module lfe_fseq_chk (
    input logic clk,
    input logic rst_n,

    input logic                      fetch_valid,
    input logic                      fetch_ready,
    input logic [`LFE_FTQ_IDX_W-1:0] fetch_idx,
    input logic                      fetch2_valid,
    input logic                      fetch2_ready,
    input logic [`LFE_FTQ_IDX_W-1:0] fetch2_idx,
    input logic                      pair_disable,
    input logic                      be_flush,
    input logic                      rep_valid,

    input logic bpu_wr_valid,
    input logic bpu_wr_ready,
    input logic bpu_wr_take,

    input logic tlb_lk_valid,
    input logic ic_req_valid,
    input logic ic_req_ready,
    input logic ic_resp_valid,
    input logic ic_resp_hit,
    input logic ic_resp_err,
    input logic ic_resp_cancel,

    input logic                     kill_valid,
    input logic [`LFE_IC_SET_W-1:0] kill_set,
    input logic [`LFE_IC_WAY_W-1:0] kill_way,

    input logic                      fb_valid,
    input logic                      fb_pop,
    input logic [`LFE_FTQ_IDX_W-1:0] fb_ftq_idx,
    input logic                      fb_cont,
    input logic                      fb_last,
    input logic [    `LFE_EXC_W-1:0] fb_exc,
    input logic                      fb_src_valid,
    input logic [ `LFE_IC_SET_W-1:0] fb_src_set,
    input logic [ `LFE_IC_WAY_W-1:0] fb_src_way,
    input logic                      fb_unfit,

    // internal
    input logic                      stop_reg,
    input logic                      f1_valid_reg,
    input logic [               2:0] fb_count_reg,
    input logic                      fb_push,
    input logic [`LFE_FTQ_IDX_W-1:0] f1_idx_reg,
    input logic                      f1_cont_reg,
    input logic                      push_last,
    input logic [    `LFE_EXC_W-1:0] push_exc,

    // trace delivery
    input logic                       f3_valid,
    input logic [`LFE_UOPQ_CNT_W-1:0] uopq_free,
    input logic                       tc_rd_valid,
    input logic                       tc_rd_ok,
    input logic                       tc_rdb_valid,
    input logic                       tc_rdb_ok,
    input logic [   `LFE_UOPQ_IN-1:0] trace_pd_valid,
    input logic                       trace2_valid,
    input logic                       trc_rdr_valid,
    input logic                       trc_pend_reg,
    input logic                       trc2_pend_reg,
    input logic                       cont_reg,
    input logic                       retry_reg
);

  // CHECK ENABLE
  // The checks are off until rst_n has also been high at a falling edge. The edge that ends a
  // reset samples the reset cycle, and a simulator that reads rst_n after that edge finds it high.
  logic live_reg = 1'b0;
  logic live;

  always @(negedge clk) live_reg <= rst_n;

  assign live = rst_n && live_reg;

  localparam logic [2:0] FB_DEPTH = 3'd4;
  localparam int SHADOW_W = `LFE_FTQ_IDX_W + 1 + 1 + `LFE_EXC_W;

  logic flush;
  logic pop;
  logic ftq_take;

  assign flush    = be_flush | rep_valid;
  assign pop      = fb_pop & fb_valid;
  assign ftq_take = fetch_valid & fetch_ready | bpu_wr_take;

  // newest entry taken in this cycle
  logic [`LFE_FTQ_IDX_W-1:0] take_last_idx;
  assign take_last_idx = fetch2_ready ? fetch2_idx : fetch_idx;

  function automatic logic [`LFE_FTQ_IDX_W-1:0] idx_inc(input logic [`LFE_FTQ_IDX_W-1:0] idx);
    return (idx == `LFE_FTQ_DEPTH - 1) ? '0 : idx + 1'b1;
  endfunction

  // SHADOW FIFO
  logic [SHADOW_W-1:0] shadow_reg       [FB_DEPTH];
  logic [         1:0] shadow_wr_reg;
  logic [         1:0] shadow_rd_reg;
  logic [         2:0] shadow_count_reg;
  logic [SHADOW_W-1:0] shadow_head;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      shadow_wr_reg    <= '0;
      shadow_rd_reg    <= '0;
      shadow_count_reg <= '0;
    end else begin
      if (fb_push) begin
        shadow_reg[shadow_wr_reg] <= {f1_idx_reg, f1_cont_reg, push_last, push_exc};
        shadow_wr_reg <= shadow_wr_reg + 1'b1;
      end
      if (pop) shadow_rd_reg <= shadow_rd_reg + 1'b1;
      shadow_count_reg <= shadow_count_reg + 3'(fb_push) - 3'(pop);
    end
  end

  assign shadow_head = shadow_reg[shadow_rd_reg];

  // head held without a pop
  logic [SHADOW_W-1:0] head_fields;
  logic                hold_reg;
  logic [SHADOW_W-1:0] hold_fields_reg;

  assign head_fields = {fb_ftq_idx, fb_cont, fb_last, fb_exc};

  always_ff @(posedge clk) begin
    if (!rst_n) hold_reg <= 1'b0;
    else hold_reg <= fb_valid && !fb_pop && !flush;
    hold_fields_reg <= head_fields;
  end

  // PUSH ORDER
  logic                      last_push_valid_reg;  // a bundle was pushed since the flush
  logic [`LFE_FTQ_IDX_W-1:0] last_push_idx_reg;
  logic                      last_push_last_reg;
  logic                      push_order_ok;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      last_push_valid_reg <= 1'b0;
      last_push_idx_reg   <= '0;
      last_push_last_reg  <= 1'b0;
    end else if (fb_push) begin
      last_push_valid_reg <= 1'b1;
      last_push_idx_reg   <= f1_idx_reg;
      last_push_last_reg  <= push_last;
    end else if (tc_rd_valid) begin
      // a trace block takes its place in the order of window blocks
      last_push_valid_reg <= 1'b1;
      last_push_idx_reg   <= take_last_idx;
      last_push_last_reg  <= 1'b1;
    end
  end

  always_comb begin
    if (f1_cont_reg)
      push_order_ok = last_push_valid_reg && !last_push_last_reg && f1_idx_reg == last_push_idx_reg;
    else
      push_order_ok = !last_push_valid_reg || (last_push_last_reg && f1_idx_reg == idx_inc(
        last_push_idx_reg
      ));
  end

  // FTQ TAKE ORDER
  logic                      last_take_valid_reg;
  logic [`LFE_FTQ_IDX_W-1:0] last_take_idx_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      last_take_valid_reg <= 1'b0;
      last_take_idx_reg   <= '0;
    end else if (ftq_take) begin
      last_take_valid_reg <= 1'b1;
      last_take_idx_reg   <= take_last_idx;
    end
  end

  // FAULT STOP
  logic fault_seen_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) fault_seen_reg <= 1'b0;
    else if (fb_push && push_exc != `LFE_EXC_NONE) fault_seen_reg <= 1'b1;
  end

  // FIFO RULES
  a_fb_no_underflow :
  assert property (@(posedge clk) disable iff (!live) fb_pop |-> fb_valid)
  else $error("fetch buffer popped while empty");

  a_fb_no_overflow :
  assert property (@(posedge clk) disable iff (!live) fb_push |-> fb_count_reg < FB_DEPTH || pop)
  else $error("fetch buffer written while full");

  a_fb_count_range :
  assert property (@(posedge clk) disable iff (!live) fb_count_reg <= FB_DEPTH)
  else $error("fetch buffer count out of range");

  a_fb_valid_count :
  assert property (@(posedge clk) disable iff (!live) fb_valid == (fb_count_reg != 0))
  else $error("fetch buffer valid disagrees with its count");

  a_fb_shadow_count :
  assert property (@(posedge clk) disable iff (!live) fb_count_reg == shadow_count_reg)
  else $error("fetch buffer count disagrees with the pushes and pops");

  a_fb_head_order :
  assert property (@(posedge clk) disable iff (!live) fb_valid |-> head_fields == shadow_head)
  else $error("fetch buffer head is not the oldest bundle");

  a_fb_head_stable :
  assert property (@(posedge clk) disable iff (!live)
      hold_reg |-> fb_valid && head_fields == hold_fields_reg)
  else $error("fetch buffer head changed before it was popped");

  a_fb_flush :
  assert property (@(posedge clk) disable iff (!live) flush |=> !fb_valid && !f1_valid_reg)
  else $error("fetch buffer or F1 not cleared by a flush");

  // BUNDLE RULES
  a_fb_fault_bundle :
  assert property (@(posedge clk) disable iff (!live)
      fb_valid && fb_exc != `LFE_EXC_NONE |-> fb_last && !fb_src_valid)
  else $error("faulting bundle is followed by a continuation or names a source");

  a_fb_kill_head :
  assert property (@(posedge clk) disable iff (!live)
      fb_valid && fb_src_valid && kill_valid && kill_set == fb_src_set && kill_way == fb_src_way
      |-> fb_unfit)
  else $error("killed source not marked unfit");

  // IN-ORDER ISSUE
  a_take_valid :
  assert property (@(posedge clk) disable iff (!live) fetch_ready |-> fetch_valid)
  else $error("FTQ entry taken while none is offered");

  a_take_order :
  assert property (@(posedge clk) disable iff (!live)
      ftq_take && last_take_valid_reg |-> fetch_idx == idx_inc(
      last_take_idx_reg
  ))
  else $error("FTQ entries taken out of order");

  a_push_order :
  assert property (@(posedge clk) disable iff (!live) fb_push |-> push_order_ok)
  else $error("bundle pushed out of order");

  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!live)
      flush |-> !fetch_ready && !ic_req_valid && !tlb_lk_valid && !tc_rd_valid)
  else $error("F0 active in a flush cycle");

  // TRACE DELIVERY
  // A trace read takes exactly one FTQ entry, from the head or from the P1 write, and the
  // second read takes the entry after the head. Every read in flight holds a line of room.
  int trace_need;

  assign trace_need = `LFE_TC_UOPS * (1 + int'(tc_rdb_valid) + int'(f3_valid) +
      int'(trc_pend_reg) + int'(trc2_pend_reg));

  a_bypass_empty :
  assert property (@(posedge clk) disable iff (!live)
      bpu_wr_take |-> bpu_wr_valid && bpu_wr_ready && !fetch_valid)
  else $error("trace bypass while an unfetched entry exists or nothing is written");

  a_trace_take :
  assert property (@(posedge clk) disable iff (!live)
      tc_rd_valid |-> (fetch_valid && fetch_ready) != bpu_wr_take)
  else $error("trace read without exactly one FTQ take");

  a_trace_idle :
  assert property (@(posedge clk) disable iff (!live)
      tc_rd_valid |-> !flush && !stop_reg && !cont_reg && !retry_reg && !f1_valid_reg &&
      fb_count_reg == 0 && !ic_req_valid)
  else $error("trace read while an older window block is in F0 to F2");

  a_pair_take :
  assert property (@(posedge clk) disable iff (!live)
      fetch2_ready |-> fetch_valid && fetch_ready && fetch2_valid && tc_rd_valid && tc_rdb_valid &&
      !bpu_wr_take && fetch2_idx == idx_inc(fetch_idx))
  else $error("second entry taken without the head");

  a_pair_read :
  assert property (@(posedge clk) disable iff (!live) tc_rdb_valid |-> fetch2_ready)
  else $error("second trace read without a second take");

  a_pair_disable :
  assert property (@(posedge clk) disable iff (!live) pair_disable |-> !fetch2_ready)
  else $error("second entry taken with pairs off");

  a_pair_pend :
  assert property (@(posedge clk) disable iff (!live) trc2_pend_reg |-> trc_pend_reg)
  else $error("second trace read pending without the first");

  a_pair_deliver :
  assert property (@(posedge clk) disable iff (!live)
      trace2_valid |-> trc2_pend_reg && tc_rdb_ok && trace_pd_valid[0] && !flush)
  else $error("second trace block delivered without a good read behind the first");

  a_pair_lanes :
  assert property (@(posedge clk) disable iff (!live)
      !trace2_valid |-> trace_pd_valid[`LFE_UOPQ_IN-1:`LFE_LANES] == '0)
  else $error("trace lanes past the first block without a second block");

  a_trace_room :
  assert property (@(posedge clk) disable iff (!live) tc_rd_valid |-> int'(uopq_free) >= trace_need)
  else $error("trace read without queue room");

  // A read can be offered in a reset cycle, from state that reset clears only at the edge that
  // ends the cycle, and reset then leaves no read pending.
  a_trace_pend :
  assert property (@(posedge clk) disable iff (!live) trc_pend_reg == $past(rst_n && tc_rd_valid))
  else $error("trace read stage lost");

  a_trace_deliver :
  assert property (@(posedge clk) disable iff (!live)
      trace_pd_valid != '0 |-> trc_pend_reg && tc_rd_ok && !flush && trace_pd_valid[0])
  else $error("trace micro-ops without a good read");

  a_trace_mismatch :
  assert property (@(posedge clk) disable iff (!live)
      trc_pend_reg && !tc_rd_ok && !flush |=> trc_rdr_valid)
  else $error("name mismatch raised no redirect");

  a_trace_mismatch2 :
  assert property (@(posedge clk) disable iff (!live)
      trc2_pend_reg && !tc_rdb_ok && trc_pend_reg && tc_rd_ok && !flush |=> trc_rdr_valid)
  else $error("name mismatch of the second block raised no redirect");

  a_trace_redirect :
  assert property (@(posedge clk) disable iff (!live) trc_rdr_valid |-> $past(
      rst_n && trc_pend_reg && !flush && (!tc_rd_ok || trc2_pend_reg && !tc_rdb_ok)
  ))
  else $error("name-mismatch redirect without a failed read");

  a_trace_redirect_flush :
  assert property (@(posedge clk) disable iff (!live) trc_rdr_valid |-> rep_valid || be_flush)
  else $error("name-mismatch redirect not applied as a repair");

  // I-CACHE CONTRACT
  a_ic_resp :
  assert property (@(posedge clk) disable iff (!live)
      ic_req_valid && ic_req_ready |=> ic_resp_valid)
  else $error("accepted I-cache request got no response");

  // Fetch holds exactly the lookups that it did not cancel. The request behind a miss is
  // cancelled, and a retry of the missed block never is while F1 has not resolved it.
  a_ic_cancel :
  assert property (@(posedge clk) disable iff (!live)
      ic_resp_valid |-> ic_resp_cancel == !f1_valid_reg)
  else $error("I-cache lookup cancelled although F1 holds it, or held although cancelled");

  a_ic_cancel_behind_miss :
  assert property (@(posedge clk) disable iff (!live)
      !retry_reg && f1_valid_reg && ic_resp_valid && !ic_resp_hit && ic_req_valid && ic_req_ready
      |=> ic_resp_cancel)
  else $error("request behind a missed lookup not cancelled");

  a_ic_retry_live :
  assert property (@(posedge clk) disable iff (!live)
      retry_reg && ic_req_valid && ic_req_ready &&
      !(f1_valid_reg && ic_resp_valid && (ic_resp_hit || ic_resp_err)) |=> !ic_resp_cancel)
  else $error("retry of a missed block cancelled before it resolved");

  // STOP AFTER FAULT
  a_stop_quiet :
  assert property (@(posedge clk) disable iff (!live)
      stop_reg |-> !ic_req_valid && !tlb_lk_valid && !fetch_ready && !tc_rd_valid && !tc_rdb_valid)
  else $error("F0 issued after a fault");

  a_fault_quiet :
  assert property (@(posedge clk) disable iff (!live)
      fault_seen_reg |-> !ic_req_valid && !fetch_ready && !fb_push && !tc_rd_valid)
  else $error("fetch went on after a faulting bundle");

endmodule
