// Bank arbitration between predictor lookups and training reads and writes of one table.
module lfe_bank_arb (
    input wire clk,
    input wire rst_n,

    // lookup
    input  wire lk_valid,
    input  wire lk_prio,
    input  wire lk_bank,
    output wire lk_ready,
    input  wire adv,
    input  wire flush,
    input  wire p1_kill,
    output wire p0_bank,   // bank whose read data P0 holds

    // training
    input  wire wr_want,
    input  wire wr_bank,
    output wire wr_grant,
    input  wire rd_want,
    input  wire rd_bank,
    output wire rd_grant
);

  // P0 BANK
  reg p0_valid_reg;
  reg p0_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p0_valid_reg <= 1'b0;
    end else if (lk_valid) begin
      p0_valid_reg <= 1'b1;
    end else if (adv || flush || p1_kill) begin
      p0_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (lk_valid) p0_bank_reg <= lk_bank;
  end

  assign p0_bank = p0_bank_reg;

  // GRANTS
  // A stalled P0 keeps its bank, because the macro holds the read data only until the next
  // access.
  reg  wr_wait_reg;
  reg  rd_wait_reg;
  reg  forced_reg;  // lk_ready was held low for a bank last cycle

  wire p0_holds = p0_valid_reg && !adv && !flush && !p1_kill;
  wire wr_lk = lk_valid && (lk_bank == wr_bank);
  wire rd_lk = lk_valid && (lk_bank == rd_bank);
  assign wr_grant = wr_want && !wr_lk && !(p0_holds && p0_bank_reg == wr_bank);
  // A write that wants the read's bank is granted exactly when the read could be, so the read
  // checks wr_want rather than wr_grant and stays off the late lookup path.
  assign rd_grant = rd_want && !(wr_want && wr_bank == rd_bank) && !rd_lk &&
      !(p0_holds && p0_bank_reg == rd_bank);

  // FORCED LOOKUP WAIT
  // An access that waited last cycle takes its bank from a lookup without priority, but never
  // in two cycles running.
  wire force_valid = !forced_reg && ((wr_want && wr_wait_reg) || (rd_want && rd_wait_reg));
  wire force_bank = (wr_want && wr_wait_reg) ? wr_bank : rd_bank;

  assign lk_ready = lk_prio || !(force_valid && lk_bank == force_bank);

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_wait_reg <= 1'b0;
      rd_wait_reg <= 1'b0;
      forced_reg  <= 1'b0;
    end else begin
      wr_wait_reg <= wr_want && !wr_grant;
      rd_wait_reg <= rd_want && !rd_grant;
      forced_reg  <= force_valid;
    end
  end

endmodule
