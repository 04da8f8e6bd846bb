`include "lfe_defs.vh"

package lfe_bpu_mon_pkg;

  localparam int Units = 3;  // TAGE, BTB, ITT

  int unsigned instances[Units];
  longint unsigned low_cycles[Units];
  longint unsigned low_twice[Units];
  longint unsigned low_prio[Units];
  longint unsigned drops[Units];

  // TAGE updates
  longint unsigned tage_checked;
  longint unsigned tage_errors;
  longint unsigned tage_stepped;  // queued updates that step the provider
  longint unsigned tage_unchanged;  // queued updates for another reason
  longint unsigned tage_newer;  // updates that start from a queued write
  longint unsigned tage_gone;  // updates whose provider row took another tag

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

// Model of TAGE training. Each committed block's write set is formed from its metadata, except
// that the provider's counters start from the newest write of the same entry still waiting in
// the queue, or from the older block of the same cycle. The model keeps its own copy of the
// queue and takes only the push, drop and pop timing from the design.
module lfe_bpu_tage_mon #(
    parameter int DEPTH = 8
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [                           1:0] req_valid,
    input logic [         2*`LFE_TAGE_SLOTS-1:0] cond_valid,
    input logic [         2*`LFE_TAGE_SLOTS-1:0] cond_taken,
    input logic [         2*`LFE_TAGE_SLOTS-1:0] cond_pred,
    input logic [        2*`LFE_TAGE_META_W-1:0] meta,
    input logic [                           1:0] bank,
    input logic [      2*`LFE_TAGE_TABLES*9-1:0] row,
    input logic [                        2*10-1:0] base_row,
    input logic [      2*`LFE_TAGE_TABLES*7-1:0] tag,
    input logic [                           1:0] push,
    input logic [                           1:0] drop,
    input logic                                  pop,
    input logic [        2*`LFE_TAGE_TABLES-1:0] entry_we,
    input logic [        2*`LFE_TAGE_TABLES-1:0] useful_we,
    input logic [        2*`LFE_TAGE_TABLES-1:0] useful_data,
    input logic [        2*`LFE_TAGE_TABLES-1:0] provider_hot,
    input logic [                  2*(7+`LFE_TAGE_SLOTS*3)-1:0] provider_entry,
    input logic [                  2*(7+`LFE_TAGE_SLOTS*3)-1:0] alloc_entry,
    input logic [                           1:0] base_we,
    input logic [         2*`LFE_TAGE_SLOTS*2-1:0] base_data,
    input logic                                  head_bank,
    input logic [        `LFE_TAGE_TABLES*9-1:0] head_row,
    input logic [                          10-1:0] head_base_row,
    input logic [          `LFE_TAGE_TABLES-1:0] head_entry_we,
    input logic [`LFE_TAGE_TABLES*(7+`LFE_TAGE_SLOTS*3)-1:0] head_entry_data,
    input logic [          `LFE_TAGE_TABLES-1:0] head_useful_we,
    input logic [          `LFE_TAGE_TABLES-1:0] head_useful_data,
    input logic                                  head_base_we,
    input logic [         `LFE_TAGE_SLOTS*2-1:0] head_base_data
);
  import lfe_bpu_mon_pkg::*;

  localparam int Slots = `LFE_TAGE_SLOTS;
  localparam int Tables = `LFE_TAGE_TABLES;
  localparam int RowW = 9;
  localparam int BaseRowW = 10;
  localparam int TagW = 7;
  localparam int CtrsW = Slots * 3;
  localparam int EntryW = TagW + CtrsW;
  localparam int BaseW = Slots * 2;
  localparam int MetaW = `LFE_TAGE_META_W;

  typedef struct {
    bit                  bank;
    logic [RowW-1:0]     row[Tables];
    logic [BaseRowW-1:0] base_row;
    bit                  entry_we[Tables];
    logic [EntryW-1:0]   entry[Tables];
    bit                  useful_we[Tables];
    bit                  useful[Tables];
    bit                  base_we;
    logic [BaseW-1:0]    base;
  } write_t;

  write_t queue[$];
  logic [15:0] lfsr;

  function automatic void error(string what);
    tage_errors++;
    if (tage_errors <= 4) $display("ERROR TAGE update: %s", what);
  endfunction

  function automatic logic [15:0] lfsr_step(logic [15:0] value);
    return (value >> 1) ^ (value[0] ? 16'hb400 : 16'h0000);
  endfunction

  function automatic bit any_write(write_t w);
    if (w.base_we) return 1;
    foreach (w.entry_we[t]) if (w.entry_we[t] || w.useful_we[t]) return 1;
    return 0;
  endfunction

  // Write set of request q. older is the write of request 0 when it was queued in this cycle.
  function automatic write_t update(int q, bit coin, bit have_older, write_t older,
                                    output bit newer, output bit gone, output bit stepped);
    write_t w;
    logic [Slots-1:0] valid = cond_valid[q*Slots+:Slots];
    logic [Slots-1:0] taken = cond_taken[q*Slots+:Slots];
    logic [Slots-1:0] pred = cond_pred[q*Slots+:Slots];
    logic [MetaW-1:0] m = meta[q*MetaW+:MetaW];
    int provider = int'(m[2:0]);
    logic [CtrsW-1:0] ctrs = m[3+:CtrsW];
    bit useful = m[3+CtrsW];
    logic [Slots-1:0] alt = m[4+CtrsW+:Slots];
    logic [Tables-1:0] table_useful = m[4+CtrsW+Slots+:Tables];
    logic [Slots-1:0] provider_taken;
    logic [Slots-1:0] differ;
    logic [Slots-1:0] wrong;
    logic [CtrsW-1:0] start;
    logic [CtrsW-1:0] next;
    logic [BaseW-1:0] base_start;
    logic [BaseW-1:0] base_next;
    bit useful_next;
    int candidates[$];

    w.bank = bank[q];
    for (int t = 0; t < Tables; t++) begin
      w.row[t] = row[(q*Tables+t)*RowW+:RowW];
      w.entry_we[t] = 0;
      w.entry[t] = '0;
      w.useful_we[t] = 0;
      w.useful[t] = 0;
    end
    w.base_row = base_row[q*BaseRowW+:BaseRowW];
    w.base_we = 0;
    w.base = '0;
    newer = 0;
    gone = 0;
    stepped = 0;

    for (int k = 0; k < Slots; k++)
      provider_taken[k] = provider == 0 ? ctrs[k*3+1] : ctrs[k*3+2];
    for (int k = 0; k < Slots; k++) base_start[k*2+:2] = ctrs[k*3+:2];
    start = ctrs;

    // newest waiting write of the provider's entry, then the older block of the same cycle
    for (int i = 0; i <= queue.size(); i++) begin
      write_t x;
      if (i < queue.size()) x = queue[i];
      else if (have_older) x = older;
      else break;
      if (x.bank != w.bank) continue;
      if (provider == 0 && x.base_we && x.base_row == w.base_row) begin
        base_start = x.base;
        newer = 1;
      end
      if (provider != 0 && x.entry_we[provider-1] && x.row[provider-1] == w.row[provider-1]) begin
        start = x.entry[provider-1][0+:CtrsW];
        gone = x.entry[provider-1][CtrsW+:TagW] != tag[(q*Tables+provider-1)*TagW+:TagW];
        newer = 1;
      end
    end

    // provider counters
    next = start;
    base_next = base_start;
    for (int k = 0; k < Slots; k++) begin
      int value = provider == 0 ? int'(base_start[k*2+:2]) : int'(start[k*3+:3]);
      int top = provider == 0 ? 3 : 7;
      if (!valid[k]) continue;
      if (taken[k] && value < top) value++;
      if (!taken[k] && value > 0) value--;
      if (provider == 0) base_next[k*2+:2] = 2'(value);
      else next[k*3+:3] = 3'(value);
    end
    if (provider == 0 && base_next != base_start) begin
      w.base_we = 1;
      w.base = base_next;
      stepped = 1;
    end
    if (provider != 0 && !gone && next != start) begin
      w.entry_we[provider-1] = 1;
      w.entry[provider-1] = {tag[(q*Tables+provider-1)*TagW+:TagW], next};
      stepped = 1;
    end

    // provider useful bit
    differ = valid & (provider_taken ^ alt);
    wrong = provider_taken ^ taken;
    useful_next = !(|(differ & wrong)) && (|(differ & ~wrong) || useful);
    if (provider != 0 && !gone && useful_next != useful) begin
      w.useful_we[provider-1] = 1;
      w.useful[provider-1] = useful_next;
    end

    // allocation above the provider
    if (|(valid & (taken ^ pred)) && provider < Tables) begin
      for (int t = provider; t < Tables; t++) if (!table_useful[t]) candidates.push_back(t);
      if (candidates.size() == 0) begin
        for (int t = provider; t < Tables; t++) w.useful_we[t] = 1;
      end else begin
        int t = (coin && candidates.size() >= 2) ? candidates[1] : candidates[0];
        w.entry_we[t] = 1;
        w.useful_we[t] = 1;
        w.entry[t][CtrsW+:TagW] = tag[(q*Tables+t)*TagW+:TagW];
        for (int k = 0; k < Slots; k++)
          w.entry[t][k*3+:3] = (valid[k] ? taken[k] : provider_taken[k]) ? 3'd4 : 3'd3;
      end
    end
    return w;
  endfunction

  function automatic void compare(string who, write_t w, bit dut_bank,
                                  logic [Tables*RowW-1:0] dut_row,
                                  logic [BaseRowW-1:0] dut_base_row,
                                  logic [Tables-1:0] dut_entry_we,
                                  logic [Tables*EntryW-1:0] dut_entry,
                                  logic [Tables-1:0] dut_useful_we,
                                  logic [Tables-1:0] dut_useful, bit dut_base_we,
                                  logic [BaseW-1:0] dut_base);
    if (dut_base_we != w.base_we || (w.base_we && dut_base != w.base))
      error($sformatf("%s base write %0d %h, expected %0d %h", who, dut_base_we, dut_base,
                      w.base_we, w.base));
    if (w.base_we && (dut_bank != w.bank || dut_base_row != w.base_row))
      error($sformatf("%s base bank %0d row %0d, expected %0d %0d", who, dut_bank, dut_base_row,
                      w.bank, w.base_row));
    for (int t = 0; t < Tables; t++) begin
      if (dut_entry_we[t] != w.entry_we[t] ||
          (w.entry_we[t] && dut_entry[t*EntryW+:EntryW] != w.entry[t]))
        error($sformatf("%s T%0d write %0d %h, expected %0d %h", who, t + 1, dut_entry_we[t],
                        dut_entry[t*EntryW+:EntryW], w.entry_we[t], w.entry[t]));
      if (dut_useful_we[t] != w.useful_we[t] || (w.useful_we[t] && dut_useful[t] != w.useful[t]))
        error($sformatf("%s T%0d useful write %0d %0d, expected %0d %0d", who, t + 1,
                        dut_useful_we[t], dut_useful[t], w.useful_we[t], w.useful[t]));
      if ((w.entry_we[t] || w.useful_we[t]) &&
          (dut_bank != w.bank || dut_row[t*RowW+:RowW] != w.row[t]))
        error($sformatf("%s T%0d bank %0d row %0d, expected %0d %0d", who, t + 1, dut_bank,
                        dut_row[t*RowW+:RowW], w.bank, w.row[t]));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      queue.delete();
      lfsr <= 16'h0001;
    end else begin
      write_t w[2];
      bit need[2];
      bit queued[2];
      bit newer;
      bit gone;
      bit stepped;
      logic [15:0] value;
      int room;

      value = lfsr;
      room = DEPTH - queue.size();

      // both committed blocks, the older first
      for (int q = 0; q < 2; q++) begin
        logic [Tables*EntryW-1:0] dut_entry;
        queued[q] = 0;
        if (!req_valid[q]) continue;
        w[q] = update(q, value[0], q == 1 && queued[0], w[0], newer, gone, stepped);
        value = lfsr_step(value);
        need[q] = any_write(w[q]);
        tage_checked++;
        if (newer) tage_newer++;
        if (gone) tage_gone++;
        if (need[q] && room > 0) begin
          queued[q] = 1;
          room--;
        end
        if (push[q] != queued[q] || drop[q] != (need[q] && !queued[q])) begin
          error($sformatf("block %0d push %0d drop %0d, expected a write %0d with %0d free",
                          q, push[q], drop[q], need[q], room + queued[q]));
        end
        if (push[q] && stepped) tage_stepped++;
        if (push[q] && !stepped) tage_unchanged++;
        for (int t = 0; t < Tables; t++) begin
          dut_entry[t*EntryW+:EntryW] = provider_hot[q*Tables+t] ?
              provider_entry[q*EntryW+:EntryW] : alloc_entry[q*EntryW+:EntryW];
        end
        if (push[q]) begin
          compare($sformatf("block %0d", q), w[q], bank[q], row[q*Tables*RowW+:Tables*RowW],
                  base_row[q*BaseRowW+:BaseRowW], entry_we[q*Tables+:Tables], dut_entry,
                  useful_we[q*Tables+:Tables], useful_data[q*Tables+:Tables], base_we[q],
                  base_data[q*BaseW+:BaseW]);
        end
      end
      if (req_valid[0]) lfsr <= value;

      // the head leaves the queue when it is written
      if (pop) begin
        if (queue.size() == 0) begin
          error("a write left an empty queue");
        end else begin
          compare("head", queue[0], head_bank, head_row, head_base_row, head_entry_we,
                  head_entry_data, head_useful_we, head_useful_data, head_base_we,
                  head_base_data);
          queue.pop_front();
        end
      end
      for (int q = 0; q < 2; q++) if (queued[q]) queue.push_back(w[q]);
    end
  end

endmodule
