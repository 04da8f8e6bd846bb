`include "lfe_defs.vh"

package lfe_bpu_mon_pkg;

  localparam int Units = 3;  // TAGE, BTB, ITT

  int unsigned instances[Units];
  longint unsigned low_cycles[Units];
  longint unsigned low_twice[Units];
  longint unsigned low_prio[Units];
  longint unsigned drops[Units];

  // TAGE provider writes
  longint unsigned tage_checked;
  longint unsigned tage_errors;
  longint unsigned tage_stepped;  // queued updates that step the provider
  longint unsigned tage_unchanged;  // queued updates for another reason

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
    input logic drop,
    input logic drop2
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
      if (drop2) drops[UNIT]++;
      low_q <= !lk_ready;
    end
  end

endmodule

// Model of a TAGE update's provider write: each slot's counter of the metadata takes one step
// toward the resolved direction, and the provider is written exactly when that changes it.
module lfe_bpu_tage_mon (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         req_valid,
    input logic [  `LFE_TAGE_SLOTS-1:0] cond_valid,
    input logic [  `LFE_TAGE_SLOTS-1:0] cond_taken,
    input logic [ `LFE_TAGE_META_W-1:0] meta,
    input logic                         push,
    input logic                         drop,
    input logic [ `LFE_TAGE_TABLES-1:0] entry_we,
    input logic                         base_we,
    input logic [`LFE_TAGE_SLOTS*3-1:0] provider_next,
    input logic [`LFE_TAGE_SLOTS*2-1:0] base_next
);
  import lfe_bpu_mon_pkg::*;

  localparam int Slots = `LFE_TAGE_SLOTS;

  function automatic logic [Slots*3-1:0] step(logic [Slots*3-1:0] start, bit base);
    logic [Slots*3-1:0] next = start;
    for (int k = 0; k < Slots; k++) begin
      int top = base ? 3 : 7;
      int value = base ? int'(start[k*3+:2]) : int'(start[k*3+:3]);
      if (!cond_valid[k]) continue;
      if (cond_taken[k] && value < top) value++;
      if (!cond_taken[k] && value > 0) value--;
      next[k*3+:3] = 3'(value);
    end
    return next;
  endfunction

  function automatic void error(string what);
    tage_errors++;
    if (tage_errors <= 4) $display("ERROR TAGE provider write: %s", what);
  endfunction

  always @(posedge clk) begin
    if (rst_n && req_valid) begin
      int provider;
      bit base;
      logic [Slots*3-1:0] start;
      logic [Slots*3-1:0] next;
      bit changed;

      provider = int'(meta[2:0]);
      base = provider == 0;
      start = meta[3+:Slots*3];
      if (base) foreach (start[i]) if (i % 3 == 2) start[i] = 1'b0;
      next = step(start, base);
      changed = next != start;
      tage_checked++;
      if (changed && !push && !drop) begin
        error($sformatf(
              "provider %0d counters %h step to %h, but no update was queued", provider, start, next
              ));
      end
      if (push && changed) tage_stepped++;
      if (push && !changed) tage_unchanged++;
      if (push && base && base_we != changed) begin
        error($sformatf("base write %0d, counters %h step to %h", base_we, start, next));
      end
      if (push && !base && entry_we[provider-1] != changed) begin
        error($sformatf(
              "T%0d write %0d, counters %h step to %h", provider, entry_we[provider-1], start, next
              ));
      end
      for (int k = 0; k < Slots; k++) begin
        if (push && changed && base && base_next[k*2+:2] != next[k*3+:2]) begin
          error($sformatf(
                "base slot %0d written %0d, expected %0d", k, base_next[k*2+:2], next[k*3+:2]));
        end
        if (push && changed && !base && provider_next[k*3+:3] != next[k*3+:3]) begin
          error($sformatf(
                "T%0d slot %0d written %0d, expected %0d",
                provider,
                k,
                provider_next[k*3+:3],
                next[k*3+:3]
                ));
        end
      end
    end
  end

endmodule
