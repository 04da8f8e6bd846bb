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

    // second lookup, on a second copy that only training writes share
    input  wire lkb_valid,
    input  wire lkb_bank,
    output wire lkb_go,     // the second lookup reads in this cycle
    input  wire advb,
    input  wire p1b_kill,
    output wire p0b_bank,   // bank whose second-copy read data P0B holds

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

  // P0B BANK
  // The second lookup is issued only with lk_ready, so lk_ready never depends on lkb_valid.
  reg p0b_valid_reg;
  reg p0b_bank_reg;

  assign lkb_go = lkb_valid && lk_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      p0b_valid_reg <= 1'b0;
    end else if (lkb_go) begin
      p0b_valid_reg <= 1'b1;
    end else if (advb || flush || p1b_kill) begin
      p0b_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (lkb_go) p0b_bank_reg <= lkb_bank;
  end

  assign p0b_bank = p0b_bank_reg;

  // GRANTS
  // A stalled P0 keeps its bank, because the macro holds the read data only until the next
  // access.
  reg  wr_wait_reg;
  reg  rd_wait_reg;
  reg  forced_reg;  // lk_ready was held low for a bank last cycle
  reg  wr_wait_b_reg;  // the second copy was among the causes of the write's wait

  wire p0_holds = p0_valid_reg && !adv && !flush && !p1_kill;
  wire p0b_holds = p0b_valid_reg && !advb && !flush && !p1b_kill;
  wire wr_lk = lk_valid && (lk_bank == wr_bank);
  wire wr_lkb = (lkb_go && lkb_bank == wr_bank) || (p0b_holds && p0b_bank_reg == wr_bank);
  wire rd_lk = lk_valid && (lk_bank == rd_bank);
  assign wr_grant = wr_want && !wr_lk && !wr_lkb && !(p0_holds && p0_bank_reg == wr_bank);
  // A write that wants the read's bank is granted whenever the read could be, unless the
  // second copy holds it, so the read checks wr_want rather than wr_grant and stays off the
  // late lookup path. It yields to the write in both cases.
  assign rd_grant = rd_want && !(wr_want && wr_bank == rd_bank) && !rd_lk &&
      !(p0_holds && p0_bank_reg == rd_bank);

  // FORCED LOOKUP WAIT
  // An access that waited last cycle takes its bank from a lookup without priority, but never
  // in two cycles running. The second lookup's bank counts only after it held the write, so
  // an idle second lookup changes nothing.
  wire force_write = wr_want && wr_wait_reg;
  wire force_valid = !forced_reg && (force_write || (rd_want && rd_wait_reg));
  wire force_bank = force_write ? wr_bank : rd_bank;
  wire force_b = force_write && wr_wait_b_reg && (lkb_bank == wr_bank);

  assign lk_ready = lk_prio || !(force_valid && (lk_bank == force_bank || force_b));

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_wait_reg <= 1'b0;
      wr_wait_b_reg <= 1'b0;
      rd_wait_reg <= 1'b0;
      forced_reg  <= 1'b0;
    end else begin
      wr_wait_reg <= wr_want && !wr_grant;
      wr_wait_b_reg <= wr_want && wr_lkb;
      rd_wait_reg <= rd_want && !rd_grant;
      forced_reg  <= force_valid;
    end
  end

endmodule
