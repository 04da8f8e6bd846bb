package lfe_bpu_mon_pkg;

  localparam int Units = 3;  // TAGE, BTB, ITT

  int unsigned instances[Units];
  longint unsigned low_cycles[Units];
  longint unsigned low_twice[Units];
  longint unsigned low_prio[Units];
  longint unsigned drops[Units];

  function automatic string unit_name(int unit);
    case (unit)
      0: return "TAGE";
      1: return "BTB";
      default: return "ITT";
    endcase
  endfunction

endpackage

module lfe_bpu_lk_mon #(
    parameter int UNIT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic lk_prio,
    input logic lk_ready,
    input logic drop
);
  import lfe_bpu_mon_pkg::*;

  logic low_q;

  initial instances[UNIT]++;

  // A unit refuses a lookup for at most one cycle in two, and never the first after a repair.
  always @(posedge clk) begin
    if (!rst_n) begin
      low_q <= 1'b0;
    end else begin
      if (!lk_ready) low_cycles[UNIT]++;
      if (!lk_ready && low_q) low_twice[UNIT]++;
      if (!lk_ready && lk_prio) low_prio[UNIT]++;
      if (drop) drops[UNIT]++;
      low_q <= !lk_ready;
    end
  end

endmodule
