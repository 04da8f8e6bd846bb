`include "lfe_defs.vh"

module lfe_tb_cover (
    input logic                             clk,
    input logic                             rst_n,
    input logic [                     63:0] cycle,
    input logic [           `LFE_LANES-1:0] uop_valid,
    input logic                             uop_ready,
    input logic [ `LFE_LANES*`LFE_VA_W-1:0] uop_pc,
    input logic [           `LFE_LANES-1:0] uop_rvc,
    input logic [`LFE_LANES*`LFE_EXC_W-1:0] uop_exc,
    input logic [           `LFE_LANES-1:0] uop_exc_upper,
    input logic                             fencei_valid,
    input logic                             fencei_ready,
    input logic                             sfence_valid,
    input logic                             sfence_ready,
    input logic                             sfence_addr_valid,
    input logic                             sfence_asid_valid,
    input logic                             ptw_req_valid,
    input logic                             ptw_resp_valid,
    input logic [           `LFE_LVL_W-1:0] ptw_resp_level,
    input logic [        `LFE_PTW_ST_W-1:0] ptw_resp_status,
    input logic                             fill_in_flight,
    input logic                             walk_in_flight,
    input logic                             block_taken,
    input logic                             name_restart
);
  import lfe_tb_ref_pkg::*;

  typedef enum int {
    PARTIAL_SECOND_BRANCH,
    NT_END_BEFORE_TRACE,
    UNSEEN_TAKEN_BRANCH,
    RETURN_PAST_WRAP,
    TRACE_EMBEDDED_CALL,
    OLDEST_REPAIR_FULL_TAKEN3,
    TRACE_HIT_REDIRECT_BOUND,
    DEEP_REDIRECT_BOUND,
    EMBEDDED_CALL_NO_EXIT,
    RETURN_TO_OWN_PUSH,
    TC_DISABLE_HOT,
    COLD_WINDOW_BRANCH,
    COLD_WINDOW_AT,
    COLD_WINDOW_AT_BEHIND,
    COLD_WINDOW_AFTER,
    COLD_TRACE_BRANCH,
    COLD_TRACE_AT,
    COLD_TRACE_AT_BEHIND,
    COLD_TRACE_AFTER,
    COLD_WINDOW_AFTER_SITE,
    COLD_TRACE_AFTER_SITE,
    TC_CLEAR_MEETS_INSTALL,
    TC_CLEAR_MEETS_THREE_FILLS,
    REDIRECT_FOUR_READS_OUT,
    FILL_MEETS_TRACE_READ,
    BOARD_COVERS
  } board_cover_t;

  localparam string BoardCoverName[BOARD_COVERS] = '{
      "partial_second_branch_redirect",
      "nt_end_before_trace",
      "unseen_taken_branch",
      "return_past_wrap",
      "trace_embedded_call",
      "oldest_repair_full_taken3",
      "trace_hit_redirect_bound",
      "deep_redirect_bound",
      "embedded_call_no_exit",
      "return_to_own_push",
      "tc_disable_hot",
      "cold_window_branch",
      "cold_window_at",
      "cold_window_at_behind",
      "cold_window_after",
      "cold_trace_branch",
      "cold_trace_at",
      "cold_trace_at_behind",
      "cold_trace_after",
      "cold_window_after_site",
      "cold_trace_after_site",
      "tc_clear_meets_install",
      "tc_clear_meets_three_fills",
      "redirect_four_reads_out",
      "fill_meets_trace_read"
  };

  lfe_tb_board                    board;

  int                             count             [BOARD_COVERS];
  int                             count_seen        [BOARD_COVERS];
  logic        [BOARD_COVERS-1:0] rise;
  logic                           upper_fault;
  logic                           window_straddle;
  logic                           clear_recent;
  logic                           giant_leaf = 1'b0;

  // BOARD COUNTS
  // The back end and the checker count these situations as they find them. The counts are
  // copied on the falling edge, so that every cover samples a settled value.
  always @(negedge clk) begin
    for (int i = 0; i < BOARD_COVERS; i++) begin
      count_seen[i] = count[i];
      count[i] = board == null ? 0 : board.reached(BoardCoverName[i]);
      rise[i] = count[i] != count_seen[i];
    end
    clear_recent = board != null && longint'(cycle) - board.trace_clear_edge <= 16;
  end

  // PORT EVENTS
  always_comb begin
    upper_fault = 1'b0;
    window_straddle = 1'b0;
    for (int lane = 0; lane < `LFE_LANES; lane++) begin
      if (uop_valid[lane] && uop_exc_upper[lane] &&
          uop_exc[lane*`LFE_EXC_W+:`LFE_EXC_W] != `LFE_EXC_NONE)
        upper_fault = 1'b1;
      if (uop_valid[lane] && !uop_rvc[lane] && uop_pc[lane*`LFE_VA_W+:5] == 5'd30)
        window_straddle = 1'b1;
    end
  end

  // a Sv48 512 GB leaf has been installed since reset
  always @(posedge clk) begin
    if (!rst_n) giant_leaf <= 1'b0;
    else if (ptw_resp_valid && ptw_resp_level == 2'd3 && ptw_resp_status == `LFE_PTW_OK)
      giant_leaf <= 1'b1;
  end

  // CORNER CASES
  cov_straddle_upper_fault :
  cover property (@(posedge clk) disable iff (!rst_n) uop_ready && upper_fault);

  cov_partial_second_branch :
  cover property (@(posedge clk) disable iff (!rst_n) rise[PARTIAL_SECOND_BRANCH]);

  cov_fencei_during_fill :
  cover property (@(posedge clk) disable iff (!rst_n) fencei_valid && fencei_ready && fill_in_flight);

  cov_asid_sfence_during_walk :
  cover property (@(posedge clk) disable iff (!rst_n)
      sfence_valid && sfence_ready && sfence_asid_valid && (walk_in_flight || ptw_req_valid));

  // DESIGN REVIEW ROWS
  cov_nt_end_before_trace :
  cover property (@(posedge clk) disable iff (!rst_n) rise[NT_END_BEFORE_TRACE]);

  cov_unseen_taken_branch :
  cover property (@(posedge clk) disable iff (!rst_n) rise[UNSEEN_TAKEN_BRANCH]);

  cov_return_past_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) rise[RETURN_PAST_WRAP]);

  cov_trace_embedded_call :
  cover property (@(posedge clk) disable iff (!rst_n) rise[TRACE_EMBEDDED_CALL]);

  cov_oldest_repair_full_taken3 :
  cover property (@(posedge clk) disable iff (!rst_n) rise[OLDEST_REPAIR_FULL_TAKEN3]);

  cov_reset_with_fill_and_walk :
  cover property (@(posedge clk) rst_n && fill_in_flight && walk_in_flight ##1 !rst_n);

  cov_trace_hit_redirect_bound :
  cover property (@(posedge clk) disable iff (!rst_n) rise[TRACE_HIT_REDIRECT_BOUND]);

  cov_deep_redirect_bound :
  cover property (@(posedge clk) disable iff (!rst_n) rise[DEEP_REDIRECT_BOUND]);

  cov_sfence_in_f0 :
  cover property (@(posedge clk) disable iff (!rst_n) sfence_valid && sfence_ready && block_taken);

  cov_name_restart_without_clear :
  cover property (@(posedge clk) disable iff (!rst_n) name_restart && !clear_recent);

  cov_window_straddle :
  cover property (@(posedge clk) disable iff (!rst_n) uop_ready && window_straddle);

  cov_giant_sfence :
  cover property (@(posedge clk) disable iff (!rst_n)
      sfence_valid && sfence_ready && sfence_addr_valid && giant_leaf);

  cov_embedded_call_no_exit :
  cover property (@(posedge clk) disable iff (!rst_n) rise[EMBEDDED_CALL_NO_EXIT]);

  cov_return_to_own_push :
  cover property (@(posedge clk) disable iff (!rst_n) rise[RETURN_TO_OWN_PUSH]);

  // PLANNED CASES
  cov_tc_disable_hot :
  cover property (@(posedge clk) disable iff (!rst_n) rise[TC_DISABLE_HOT]);

  // redirects at or just behind a return-stack transfer on its first delivery in its block kind
  cov_cold_window_branch :
  cover property (@(posedge clk) disable iff (!rst_n) rise[COLD_WINDOW_BRANCH]);

  cov_cold_window_at :
  cover property (@(posedge clk) disable iff (!rst_n) rise[COLD_WINDOW_AT]);

  cov_cold_window_at_behind :
  cover property (@(posedge clk) disable iff (!rst_n) rise[COLD_WINDOW_AT_BEHIND]);

  cov_cold_window_after :
  cover property (@(posedge clk) disable iff (!rst_n) rise[COLD_WINDOW_AFTER]);

  cov_cold_trace_branch :
  cover property (@(posedge clk) disable iff (!rst_n) rise[COLD_TRACE_BRANCH]);

  cov_cold_trace_at :
  cover property (@(posedge clk) disable iff (!rst_n) rise[COLD_TRACE_AT]);

  cov_cold_trace_at_behind :
  cover property (@(posedge clk) disable iff (!rst_n) rise[COLD_TRACE_AT_BEHIND]);

  cov_cold_trace_after :
  cover property (@(posedge clk) disable iff (!rst_n) rise[COLD_TRACE_AFTER]);

  // After at the transfer itself
  cov_cold_window_after_site :
  cover property (@(posedge clk) disable iff (!rst_n) rise[COLD_WINDOW_AFTER_SITE]);

  cov_cold_trace_after_site :
  cover property (@(posedge clk) disable iff (!rst_n) rise[COLD_TRACE_AFTER_SITE]);

  // redirect bound with a trace clear and with every fill buffer held
  cov_tc_clear_meets_install :
  cover property (@(posedge clk) disable iff (!rst_n) rise[TC_CLEAR_MEETS_INSTALL]);

  cov_tc_clear_meets_three_fills :
  cover property (@(posedge clk) disable iff (!rst_n) rise[TC_CLEAR_MEETS_THREE_FILLS]);

  cov_redirect_four_reads_out :
  cover property (@(posedge clk) disable iff (!rst_n) rise[REDIRECT_FOUR_READS_OUT]);

  // a fill's install due at the first block's trace read, and that block still from the trace
  cov_fill_meets_trace_read :
  cover property (@(posedge clk) disable iff (!rst_n) rise[FILL_MEETS_TRACE_READ]);

  // TWO-AHEAD PREDICTION
  // Without the second commit port and the pair observation points these stay at zero.
  typedef enum int {
    TWO_COMMITS,
    TWO_TRACE_BLOCKS,
    P1B_OVERRIDE,
    FULL_PAIR_FIRST,
    FULL_PAIR_SECOND,
    PAIR_COVERS
  } pair_cover_t;

  localparam string PairCoverName[PAIR_COVERS] = '{
      "two_commits",
      "two_trace_blocks",
      "p1b_override",
      "full_pair_first",
      "full_pair_second"
  };

  int                            pair_count     [PAIR_COVERS];
  int                            pair_count_seen[PAIR_COVERS];
  logic        [PAIR_COVERS-1:0] pair_rise;

  always @(negedge clk) begin
    for (int i = 0; i < PAIR_COVERS; i++) begin
      pair_count_seen[i] = pair_count[i];
      pair_count[i] = board == null ? 0 : board.reached(PairCoverName[i]);
      pair_rise[i] = pair_count[i] != pair_count_seen[i];
    end
  end

  cov_two_commits :
  cover property (@(posedge clk) disable iff (!rst_n) pair_rise[TWO_COMMITS]);

  cov_two_trace_blocks :
  cover property (@(posedge clk) disable iff (!rst_n) pair_rise[TWO_TRACE_BLOCKS]);

  cov_p1b_override :
  cover property (@(posedge clk) disable iff (!rst_n) pair_rise[P1B_OVERRIDE]);

  // redirects at the oldest pair of a full FTQ
  cov_full_pair_first :
  cover property (@(posedge clk) disable iff (!rst_n) pair_rise[FULL_PAIR_FIRST]);

  cov_full_pair_second :
  cover property (@(posedge clk) disable iff (!rst_n) pair_rise[FULL_PAIR_SECOND]);

endmodule
