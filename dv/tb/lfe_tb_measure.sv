module lfe_tb_measure;
  import lfe_tb_ref_pkg::*;

  lfe_tb_board board;

  // One line per run, read by the measurement summary.
  function automatic void report(bit tc_disable);
    longint unsigned cycles;
    real upc;
    int low;
    int high;
    real mean;
    int trace_high;
    real trace_mean;

    cycles = board.last_commit_edge > board.first_redirect_edge ?
        board.last_commit_edge - board.first_redirect_edge : 0;
    upc = cycles == 0 ? 0.0 : real'(board.uops_committed) / real'(cycles);
    low = 0;
    high = 0;
    mean = 0.0;
    foreach (board.hit_latency[i]) begin
      if (i == 0 || board.hit_latency[i] < low) low = board.hit_latency[i];
      if (board.hit_latency[i] > high) high = board.hit_latency[i];
      mean += real'(board.hit_latency[i]);
    end
    if (board.hit_latency.size() != 0) mean /= real'(board.hit_latency.size());
    trace_high = 0;
    trace_mean = 0.0;
    foreach (board.trace_latency[i]) begin
      if (board.trace_latency[i] > trace_high) trace_high = board.trace_latency[i];
      trace_mean += real'(board.trace_latency[i]);
    end
    if (board.trace_latency.size() != 0) trace_mean /= real'(board.trace_latency.size());
    $display(
        "MEASURE %s tc_disable=%0d uops=%0d cycles=%0d upc=%0.3f hit_redirects=%0d hit_min=%0d hit_mean=%0.2f hit_max=%0d trace_redirects=%0d trace_mean=%0.2f trace_max=%0d",
        board.name, tc_disable, board.uops_committed, cycles, upc, board.hit_latency.size(), low,
        mean, high, board.trace_latency.size(), trace_mean, trace_high);
  endfunction

endmodule
