module lfe_tb_watchdog (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] cycle,
    input logic        transfer
);
  import lfe_tb_ref_pkg::*;

  lfe_tb_board board;
  longint unsigned idle_limit = 20000;
  longint unsigned budget = 2000000;
  longint unsigned last_transfer = 0;
  int error_limit = 0;  // +error_limit, 0 keeps the board's own

  initial begin
    if (!$value$plusargs("error_limit=%d", error_limit)) error_limit = 0;
  end

  always @(posedge clk) begin
    if (!rst_n || transfer) last_transfer = cycle;
    if (board != null) begin
      if (error_limit > 0) board.error_limit = error_limit;
      if (cycle - last_transfer > idle_limit) begin
        board.fail($sformatf("watchdog: no micro-op accepted for %0d cycles", idle_limit));
        $fatal(1, "%s: watchdog", board.name);
      end
      if (cycle > budget) begin
        board.fail($sformatf("watchdog: cycle budget of %0d spent", budget));
        $fatal(1, "%s: cycle budget", board.name);
      end
    end
  end

endmodule
