// Counts of internal events that a top-level run can require.
package lfe_obs_pkg;

  int unsigned fence_queued_lines;  // fence.i or sfence.vma with a line in the write queue
  int unsigned flush_meets_scan;  // back-end redirect over a scanned line-ending group

endpackage
