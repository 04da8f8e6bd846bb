`include "lfe_defs.vh"

module lfe_tb_selftest;
  import lfe_tb_ref_pkg::*;

  int errors = 0;

  function automatic bit [63:0] addr(int serial);
    return 64'h8000_0000 + 64'(4 * serial);
  endfunction

  function automatic void expect_stack(lfe_tb_ras ras, string step, int depth, bit [63:0] top);
    if (ras.depth != depth || ras.top() != top) begin
      errors++;
      $display("ERROR %s: depth %0d top %h, expected depth %0d top %h", step, ras.depth, ras.top(),
               depth, top);
    end
  endfunction

  lfe_tb_ras ras;

  initial begin
    ras = new();

    // EMPTY STACK
    expect_stack(ras, "reset", 0, 0);
    ras.pop();
    expect_stack(ras, "pop when empty", 0, 0);

    // TRANSFER KINDS
    ras.apply(`LFE_XFER_CALL, addr(1));
    ras.apply(`LFE_XFER_ICALL, addr(2));
    ras.apply(`LFE_XFER_JAL, addr(90));
    ras.apply(`LFE_XFER_JALR, addr(91));
    ras.apply(`LFE_XFER_COND, addr(92));
    ras.apply(`LFE_XFER_NONE, addr(93));
    expect_stack(ras, "two pushes among other kinds", 2, addr(2));
    ras.apply(`LFE_XFER_CORET, addr(3));
    expect_stack(ras, "CORET pops, then pushes", 2, addr(3));
    ras.apply(`LFE_XFER_RET, 0);
    expect_stack(ras, "return", 1, addr(1));
    ras.apply(`LFE_XFER_RET, 0);
    ras.apply(`LFE_XFER_CORET, addr(4));
    expect_stack(ras, "CORET when empty", 1, addr(4));

    // WRAP PAST 32 ENTRIES
    // Forty pushes overwrite slots 0 to 7, so depth 8 shows the 40th address.
    ras.clear();
    for (int i = 0; i < 40; i++) ras.push(addr(100 + i));
    expect_stack(ras, "forty pushes", 40, addr(139));
    for (int i = 0; i < 8; i++) ras.pop();
    expect_stack(ras, "back to depth 32", 32, addr(131));
    for (int i = 0; i < 24; i++) ras.pop();
    expect_stack(ras, "back to depth 8", 8, addr(139));

    // SATURATION AT 63
    // Pushes at depth 63 keep writing slot 31, and the top stays at slot 30.
    ras.clear();
    for (int i = 0; i < 70; i++) ras.push(addr(200 + i));
    expect_stack(ras, "seventy pushes", 63, addr(262));
    ras.pop();
    expect_stack(ras, "one pop from 63", 62, addr(261));
    ras.push(addr(300));
    ras.push(addr(301));
    expect_stack(ras, "two pushes to 63", 63, addr(300));
    for (int i = 0; i < 70; i++) ras.pop();
    expect_stack(ras, "seventy pops", 0, 0);

    if (errors != 0) $fatal(1, "TEST FAILED lfe_tb_selftest: %0d errors", errors);
    $display("TEST PASSED lfe_tb_selftest");
    $finish;
  end

endmodule
