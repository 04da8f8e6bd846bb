// Bound checker for the fetch target queue.
`include "lfe_defs.vh"

module lfe_ftq_chk #(
    parameter int DEPTH = `LFE_FTQ_DEPTH,
    parameter int IDX_W = `LFE_FTQ_IDX_W
) (
    input wire             clk,
    input wire             rst_n,
    input wire             s_redirect_valid,
    input wire             s_redirect_ftq_valid,
    input wire [IDX_W-1:0] s_redirect_ftq_idx,
    input wire             s_commit_valid,
    input wire [IDX_W-1:0] s_commit_ftq_idx,
    input wire             s_commit_second,
    input wire             bpu_wr_valid,
    input wire             bpu_wr_ready,
    input wire             bpu_wr_take,
    input wire             bpu_wr2_valid,
    input wire             bpu_wr2_ready,
    input wire             fetch_valid,
    input wire             fetch_ready,
    input wire [IDX_W-1:0] fetch_idx,
    input wire             fetch2_valid,
    input wire             fetch2_ready,
    input wire [IDX_W-1:0] fetch2_idx,
    input wire             pf_valid,
    input wire             dec_rdr_valid,
    input wire [IDX_W-1:0] dec_rdr_idx,
    input wire             trc_rdr_valid,
    input wire [IDX_W-1:0] trc_rdr_idx,
    input wire             rep_valid,
    input wire             rep_none,
    input wire             rep_tc_suppress,
    input wire             full,
    input wire [  IDX_W:0] bpu_ptr_reg,
    input wire [  IDX_W:0] fetch_ptr_reg,
    input wire [  IDX_W:0] pf_ptr_reg,
    input wire [  DEPTH-1:0] fetch_sel_reg,
    input wire [  IDX_W:0] commit_ptr_reg,
    input wire             commit_fire,
    input wire             commit2_fire,
    input wire             trn_valid,
    input wire [IDX_W-1:0] trn_idx_reg,
    input wire             trn2_valid,
    input wire [IDX_W-1:0] trn2_idx_reg,
    input wire [IDX_W-1:0] rep_idx,
    input wire             rep_remove,
    input wire             rdr_valid_reg,
    input wire             rdr_committed_reg
);

  // CHECK ENABLE
  // The checks are off until rst_n has also been high at a falling edge. The edge that ends a
  // reset samples the reset cycle, and a simulator that reads rst_n after that edge finds it high.
  logic live_reg = 1'b0;
  logic live;

  always @(negedge clk) live_reg <= rst_n;

  assign live = rst_n && live_reg;

  localparam logic [IDX_W-1:0] LAST_IDX = IDX_W'(DEPTH - 1);

  function automatic logic [IDX_W-1:0] idx_next(input logic [IDX_W-1:0] idx);
    return idx == LAST_IDX ? '0 : idx + 1'b1;
  endfunction

  // Entries from the commit pointer up to a pointer.
  function automatic int ptr_dist(input logic [IDX_W:0] ptr);
    if (ptr[IDX_W] == commit_ptr_reg[IDX_W])
      return int'(ptr[IDX_W-1:0]) - int'(commit_ptr_reg[IDX_W-1:0]);
    else return int'(ptr[IDX_W-1:0]) + DEPTH - int'(commit_ptr_reg[IDX_W-1:0]);
  endfunction

  // Entries from the commit pointer up to a live index.
  function automatic int idx_dist(input logic [IDX_W-1:0] idx);
    if (idx >= commit_ptr_reg[IDX_W-1:0]) return int'(idx) - int'(commit_ptr_reg[IDX_W-1:0]);
    else return int'(idx) + DEPTH - int'(commit_ptr_reg[IDX_W-1:0]);
  endfunction

  int bpu_dist;
  int fetch_dist;
  int pf_dist;
  // The distances of named entries are worked out here, not in the assertions, because a
  // simulator may read the commit pointer inside a function after the clock edge.
  int redirect_dist;
  int dec_dist;
  int trc_dist;

  always_comb begin
    bpu_dist      = ptr_dist(bpu_ptr_reg);
    fetch_dist    = ptr_dist(fetch_ptr_reg);
    pf_dist       = ptr_dist(pf_ptr_reg);
    redirect_dist = idx_dist(s_redirect_ftq_idx);
    dec_dist      = idx_dist(dec_rdr_idx);
    trc_dist      = idx_dist(trc_rdr_idx);
  end

  logic [DEPTH-1:0] fetched_reg;  // taken by fetch since written or since the last repair
  logic started_reg;  // a redirect has been sampled since reset

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetched_reg <= '0;
      started_reg <= 1'b0;
    end else begin
      if (s_redirect_valid) started_reg <= 1'b1;
      if (rep_valid) begin
        fetched_reg <= '0;
      end else begin
        if (fetch_valid && fetch_ready) fetched_reg[fetch_idx] <= 1'b1;
        if (fetch_valid && fetch_ready && fetch2_valid && fetch2_ready) begin
          fetched_reg[fetch2_idx] <= 1'b1;
        end
        if (bpu_wr_valid && bpu_wr_ready) fetched_reg[bpu_ptr_reg[IDX_W-1:0]] <= bpu_wr_take;
        if (bpu_wr_valid && bpu_wr_ready && bpu_wr2_valid && bpu_wr2_ready) begin
          fetched_reg[idx_next(bpu_ptr_reg[IDX_W-1:0])] <= 1'b0;
        end
      end
    end
  end

  // POINTER ORDER
  a_ptr_range :
  assert property (@(posedge clk) disable iff (!live)
      bpu_ptr_reg[IDX_W-1:0] <= LAST_IDX && fetch_ptr_reg[IDX_W-1:0] <= LAST_IDX &&
      pf_ptr_reg[IDX_W-1:0] <= LAST_IDX && commit_ptr_reg[IDX_W-1:0] <= LAST_IDX)
  else $error("ftq: pointer index out of range");

  a_fetch_onehot :
  assert property (@(posedge clk) disable iff (!live)
      fetch_sel_reg == DEPTH'(1) << fetch_ptr_reg[IDX_W-1:0])
  else $error("ftq: one-hot fetch index disagrees with the fetch pointer");

  a_count_max :
  assert property (@(posedge clk) disable iff (!live) bpu_dist >= 0 && bpu_dist <= DEPTH)
  else $error("ftq: %0d entries held", bpu_dist);

  a_fetch_order :
  assert property (@(posedge clk) disable iff (!live) fetch_dist >= 0 && fetch_dist <= bpu_dist)
  else $error("ftq: fetch pointer outside commit..BPU");

  a_pf_order :
  assert property (@(posedge clk) disable iff (!live) pf_dist >= fetch_dist && pf_dist <= bpu_dist)
  else $error("ftq: prefetch pointer outside fetch..BPU");

  a_full :
  assert property (@(posedge clk) disable iff (!live) full == (bpu_dist == DEPTH))
  else $error("ftq: full flag disagrees with the pointers");

  // BPU WRITE
  a_no_write_full :
  assert property (@(posedge clk) disable iff (!live) bpu_wr_valid && bpu_wr_ready |-> !full)
  else $error("ftq: BPU write accepted while full");

  a_no_ready_repair :
  assert property (@(posedge clk) disable iff (!live) rep_valid |-> !bpu_wr_ready)
  else $error("ftq: BPU write accepted during repair");

  // SECOND BPU WRITE
  a_wr2_with_wr :
  assert property (@(posedge clk) disable iff (!live) bpu_wr2_valid |-> bpu_wr_valid)
  else $error("ftq: second BPU write without the first");

  a_wr2_ready :
  assert property (@(posedge clk) disable iff (!live)
      bpu_wr2_ready == (bpu_dist <= DEPTH - 2 && !rep_valid))
  else $error("ftq: bpu_wr2_ready %b with %0d entries held", bpu_wr2_ready, bpu_dist);

  a_wr2_ready_one :
  assert property (@(posedge clk) disable iff (!live) bpu_wr2_ready |-> bpu_wr_ready)
  else $error("ftq: room for two writes but not for one");

  // TRACE BYPASS
  a_take_empty :
  assert property (@(posedge clk) disable iff (!live)
      bpu_wr_take && bpu_wr_valid && bpu_wr_ready |-> fetch_ptr_reg == bpu_ptr_reg)
  else $error("ftq: bypass take while an unfetched entry exists");

  a_take_valid :
  assert property (@(posedge clk) disable iff (!live) bpu_wr_take |-> bpu_wr_valid)
  else $error("ftq: bypass take without a write");

  // FETCH
  a_fetch2_with_fetch :
  assert property (@(posedge clk) disable iff (!live) fetch2_ready |-> fetch_ready)
  else $error("ftq: fetch2_ready without fetch_ready");

  a_fetch2_valid :
  assert property (@(posedge clk) disable iff (!live)
      fetch2_valid == (fetch_valid && fetch_dist + 2 <= bpu_dist))
  else $error("ftq: fetch2_valid %b with fetch at %0d of %0d", fetch2_valid, fetch_dist, bpu_dist);

  a_fetch2_idx :
  assert property (@(posedge clk) disable iff (!live)
      fetch2_valid |-> fetch2_idx == idx_next(fetch_idx))
  else $error("ftq: fetch2_idx %0d does not follow fetch_idx %0d", fetch2_idx, fetch_idx);

  a_fetch2_once :
  assert property (@(posedge clk) disable iff (!live)
      fetch_valid && fetch_ready && fetch2_valid && fetch2_ready |-> !fetched_reg[fetch2_idx])
  else $error("ftq: entry %0d given to fetch twice", fetch2_idx);

  a_fetch2_hold :
  assert property (@(posedge clk) disable iff (!live)
      fetch2_valid && !fetch_ready ##1 !rep_valid |-> fetch2_valid && $stable(
      fetch2_idx
  ))
  else $error("ftq: second fetch entry withdrawn without a repair");

  a_fetch_idle_repair :
  assert property (@(posedge clk) disable iff (!live) rep_valid |-> !fetch_valid && !pf_valid)
  else $error("ftq: fetch or prefetch valid in the repair cycle");

  a_fetch_once :
  assert property (@(posedge clk) disable iff (!live)
      fetch_valid && fetch_ready |-> !fetched_reg[fetch_idx])
  else $error("ftq: entry %0d given to fetch twice", fetch_idx);

  a_fetch_hold :
  assert property (@(posedge clk) disable iff (!live)
      fetch_valid && !fetch_ready ##1 !rep_valid |-> fetch_valid && $stable(
      fetch_idx
  ))
  else $error("ftq: fetch entry withdrawn without a repair");

  // COMMIT
  a_commit_fetched :
  assert property (@(posedge clk) disable iff (!live) s_commit_valid |-> fetch_dist > 0)
  else $error("ftq: commit of an entry not taken by fetch");

  a_commit2_fetched :
  assert property (@(posedge clk) disable iff (!live)
      s_commit_valid && s_commit_second |-> fetch_dist > 1)
  else $error("ftq: second commit of an entry not taken by fetch");

  // The younger of two committing entries may be named, but not the older one, because the
  // redirect would squash the younger.
  a_redirect_commit2 :
  assert property (@(posedge clk) disable iff (!live)
      s_redirect_valid && s_redirect_ftq_valid && s_commit_valid && s_commit_second |->
      s_redirect_ftq_idx != commit_ptr_reg[IDX_W-1:0])
  else $error("ftq: redirect names the older of two committing entries");

  a_commit_idx :
  assert property (@(posedge clk) disable iff (!live)
      s_commit_valid |-> s_commit_ftq_idx == commit_ptr_reg[IDX_W-1:0])
  else $error("ftq: commit names %0d, oldest is %0d", s_commit_ftq_idx, commit_ptr_reg[IDX_W-1:0]);

  // REDIRECTS
  a_first_redirect_none :
  assert property (@(posedge clk) disable iff (!live)
      s_redirect_valid && !started_reg |-> !s_redirect_ftq_valid)
  else $error("ftq: first redirect after reset names an entry");

  a_redirect_fetched :
  assert property (@(posedge clk) disable iff (!live)
      s_redirect_valid && s_redirect_ftq_valid |->
      s_redirect_ftq_idx <= LAST_IDX && redirect_dist < fetch_dist)
  else $error("ftq: redirect names entry %0d, not a fetched live entry", s_redirect_ftq_idx);

  a_dec_redirect_fetched :
  assert property (@(posedge clk) disable iff (!live)
      dec_rdr_valid |-> dec_rdr_idx <= LAST_IDX && dec_dist < fetch_dist)
  else $error("ftq: decode redirect names entry %0d, not a fetched live entry", dec_rdr_idx);

  a_trc_redirect_fetched :
  assert property (@(posedge clk) disable iff (!live)
      trc_rdr_valid |-> trc_rdr_idx <= LAST_IDX && trc_dist < fetch_dist)
  else $error("ftq: trace redirect names entry %0d, not a fetched live entry", trc_rdr_idx);

  a_suppress_trace_only :
  assert property (@(posedge clk) disable iff (!live)
      rep_tc_suppress |-> rep_valid && trc_rdr_valid && !dec_rdr_valid)
  else $error("ftq: trace lookup suppressed by a repair that is not a trace redirect");

  // COMMIT AND TRUNCATION
  // Entries left after a repair: those up to the named one, less the one committing now. A
  // named entry committed in the sample cycle leaves none.
  int rep_keep;

  always_comb begin
    if (rdr_valid_reg && rdr_committed_reg) rep_keep = 0;
    else
      rep_keep = idx_dist(rep_idx) + (rep_remove ? 0 : 1) - (commit_fire ? 1 : 0) -
          (commit2_fire ? 1 : 0);
  end

  a_commit_unfetched_ignored :
  assert property (@(posedge clk) disable iff (!live) s_commit_valid && fetch_dist == 0 |=> !trn_valid)
  else $error("ftq: commit of an unfetched entry taken");

  a_commit_oldest :
  assert property (@(posedge clk) disable iff (!live)
      s_commit_valid && fetch_dist > 0 |=> trn_valid && trn_idx_reg == $past(
      commit_ptr_reg[IDX_W-1:0]
  ))
  else $error("ftq: commit did not retire the oldest fetched entry");

  a_commit2_unfetched_ignored :
  assert property (@(posedge clk) disable iff (!live)
      s_commit_valid && s_commit_second && fetch_dist <= 1 |=> !trn2_valid)
  else $error("ftq: second commit of an unfetched entry taken");

  a_commit2_oldest :
  assert property (@(posedge clk) disable iff (!live)
      s_commit_valid && s_commit_second && fetch_dist > 1 |=> trn_valid && trn2_valid &&
      trn2_idx_reg == idx_next(
      $past(commit_ptr_reg[IDX_W-1:0])
  ))
  else $error("ftq: second commit did not retire the entry after the oldest");

  a_trn2_with_trn :
  assert property (@(posedge clk) disable iff (!live) trn2_valid |-> trn_valid)
  else $error("ftq: second training read-out without the first");

  a_truncate_named :
  assert property (@(posedge clk) disable iff (!live)
      rep_valid && !rep_none |=> bpu_dist == $past(
      rep_keep
  ))
  else $error("ftq: repair kept %0d entries, not %0d", bpu_dist, $past(rep_keep));

  a_truncate_none :
  assert property (@(posedge clk) disable iff (!live) rep_valid && rep_none |=> bpu_dist == 0)
  else $error("ftq: repair that names nothing left %0d entries", bpu_dist);

  // COVERAGE
  c_full :
  cover property (@(posedge clk) disable iff (!live) full && bpu_wr_valid);
  c_redirect_on_commit :
  cover property (@(posedge clk) disable iff (!live)
      s_redirect_valid && s_redirect_ftq_valid && s_commit_valid &&
      s_redirect_ftq_idx == commit_ptr_reg[IDX_W-1:0]);
  c_redirect_none :
  cover property (@(posedge clk) disable iff (!live) rep_valid && rep_none);
  c_dec_redirect :
  cover property (@(posedge clk) disable iff (!live) rep_valid && dec_rdr_valid);
  c_trc_redirect :
  cover property (@(posedge clk) disable iff (!live) rep_valid && rep_tc_suppress);
  c_write2 :
  cover property (@(posedge clk) disable iff (!live) bpu_wr2_valid && bpu_wr2_ready);
  c_write2_refused :
  cover property (@(posedge clk) disable iff (!live)
      bpu_wr2_valid && bpu_wr_ready && !bpu_wr2_ready);
  c_fetch2 :
  cover property (@(posedge clk) disable iff (!live)
      fetch_valid && fetch_ready && fetch2_valid && fetch2_ready);
  c_commit2 :
  cover property (@(posedge clk) disable iff (!live) commit2_fire);
  c_redirect_on_commit2 :
  cover property (@(posedge clk) disable iff (!live)
      s_redirect_valid && s_redirect_ftq_valid && s_commit_valid && s_commit_second &&
      s_redirect_ftq_idx == idx_next(commit_ptr_reg[IDX_W-1:0]));
  c_take :
  cover property (@(posedge clk) disable iff (!live) bpu_wr_take && bpu_wr_valid && bpu_wr_ready);

endmodule
