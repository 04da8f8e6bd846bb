// Gate-level reset check: every control output of the design is known once reset is released.
module lfe_reset_check;

  localparam CHECK_CYCLES = 64;

  wire clk = lfe_tb_top.clk;
  wire rst_n = lfe_tb_top.rst_n;

  // CONTROL OUTPUTS
  wire [7:0] uop_valid = lfe_tb_top.dut.m_uop_valid;
  wire [7:0] handshakes = {
    lfe_tb_top.dut.s_fencei_ready,
    lfe_tb_top.dut.s_sfence_ready,
    lfe_tb_top.dut.m_axi_arvalid,
    lfe_tb_top.dut.m_axi_rready,
    lfe_tb_top.dut.s_inval_ready,
    lfe_tb_top.dut.m_ptw_req_valid,
    lfe_tb_top.dut.s_reg_ready,
    lfe_tb_top.dut.m_reg_rvalid
  };

  integer cycle;
  integer errors = 0;

  // Sampled on the falling edge, half a period after the design's registers change.
  initial begin
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if ($isunknown({uop_valid, handshakes})) begin
        errors = errors + 1;
        $display("RESET CHECK FAILED cycle %0d after release: m_uop_valid %b, handshakes %b",
                 cycle, uop_valid, handshakes);
      end
    end
    if (errors == 0) begin
      $display("RESET CHECK PASSED %0d cycles after release", CHECK_CYCLES);
    end else begin
      $error("reset check: %0d cycles with unknown control outputs", errors);
    end
    $finish;
  end

endmodule
