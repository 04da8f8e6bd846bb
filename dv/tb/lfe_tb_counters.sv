`include "lfe_defs.vh"

module lfe_tb_counters (
    input logic                              clk,
    input logic                              rst_n,
    input logic [            `LFE_LANES-1:0] uop_valid,
    input logic                              uop_ready,
    input logic [`LFE_LANES*`LFE_SLOT_W-1:0] uop_slot,
    input logic                              redirect_valid,
    input logic                              commit_valid,
    input logic                              commit_second,
    input logic                              block_taken,
    input logic                              block_taken2,
    input logic                              trace_hit,
    input logic                              trace_hit2,
    input logic                              trace_partial,
    input logic                              trace_partial2,
    input logic                              pair,
    input logic                              p1b_override,
    input logic                              lk_conflict,
    input logic                              train_yield,
    input logic                              rd_conflict,
    input logic                              axi_arvalid,
    input logic                              axi_arready,
    input logic                              ptw_req_valid,
    input logic                              ptw_req_ready,
    input logic                              reg_valid,
    input logic                              reg_ready
);
  import lfe_tb_ref_pkg::*;

  typedef struct {
    longint unsigned cycles;
    longint unsigned uops;
    longint unsigned block_starts;   // slot-0 lanes transferred
    longint unsigned redirects;
    longint unsigned ar_reads;
    longint unsigned walks;
    longint unsigned uopq_empty;
    longint unsigned rename_stalls;
    longint unsigned commits;
    longint unsigned blocks;         // from the observation points
    longint unsigned trace_hits;
    longint unsigned trace_partials;
    longint unsigned pairs;
    longint unsigned p1b_overrides;
    longint unsigned lk_conflicts;
    longint unsigned rd_conflicts;
    bit              walk_pending;   // a walk request waits for ready
  } counts_t;

  // What each read of the register port must return. Names, in offset order from CYCLES. The
  // last four exist with pairs.
  localparam int Counters = 23;
  localparam int CountersBeforePairs = 19;
  localparam string Names[Counters] = '{
      "CYCLES",
      "UOPS",
      "BLOCKS",
      "REDIRECTS",
      "DREDIRECTS",
      "IC_MISSES",
      "ITLB_MISSES",
      "TC_HITS",
      "P1_OVERRIDES",
      "IC_ACCESSES",
      "PF_ISSUED",
      "PF_USEFUL",
      "ITLB_LK_MISSES",
      "TC_PARTIAL",
      "TC_FILLS",
      "TC_DROPS",
      "TC_KILLS",
      "UOPQ_EMPTY",
      "RENAME_STALLS",
      "PAIRS",
      "P1B_OVERRIDES",
      "LK_CONFLICTS",
      "TC_RD_CONFLICTS"
  };

  lfe_tb_board board;
  bit enabled = 0;  // set once the counter set is built
  bit pairs = 0;  // set once the pair counters and their observation points are built
  counts_t counts;
  counts_t snapshots[$];  // one per accepted register request, oldest first
  longint unsigned value[string];
  counts_t seen[string];

  function automatic int count();
    return pairs ? Counters : CountersBeforePairs;
  endfunction

  function automatic void clear();
    counts = '{default: 0};
    snapshots.delete();
    value.delete();
    seen.delete();
  endfunction

  // A read returns the count before the events of the cycle in which it is accepted, so the
  // snapshot is taken ahead of this edge's events.
  always @(posedge clk) begin
    if (!rst_n) clear();
    else begin
      if (reg_valid && reg_ready) begin
        counts.walk_pending = ptw_req_valid && !ptw_req_ready;
        snapshots.push_back(counts);
      end
      counts.cycles++;
      if (!uop_valid[0]) counts.uopq_empty++;
      if (uop_valid[0] && !uop_ready) counts.rename_stalls++;
      if (uop_valid[0] && uop_ready) begin
        counts.uops += longint'($countones(uop_valid));
        for (int i = 0; i < `LFE_LANES; i++) begin
          if (uop_valid[i] && uop_slot[i*`LFE_SLOT_W+:`LFE_SLOT_W] == '0) counts.block_starts++;
        end
      end
      if (redirect_valid) counts.redirects++;
      if (commit_valid) counts.commits += commit_second ? 2 : 1;
      counts.blocks += longint'(block_taken) + longint'(block_taken2);
      counts.trace_hits += longint'(trace_hit) + longint'(trace_hit2);
      counts.trace_partials += longint'(trace_partial) + longint'(trace_partial2);
      if (pair) counts.pairs++;
      if (p1b_override) counts.p1b_overrides++;
      if (lk_conflict || train_yield) counts.lk_conflicts++;
      if (rd_conflict) counts.rd_conflicts++;
      if (axi_arvalid && axi_arready) counts.ar_reads++;
      if (ptw_req_valid && ptw_req_ready) counts.walks++;
    end
  end

  function automatic string name_of(bit [7:0] addr);
    int index = (int'(addr) - int'(`LFE_REG_CYCLES)) / 8;
    if (addr < `LFE_REG_CYCLES || addr[2:0] != 0 || index >= count()) return "";
    return Names[index];
  endfunction

  // EXACT COUNTS
  // Checked at each response against the snapshot of its request.
  function automatic void answer(bit [7:0] addr, bit [63:0] data);
    string name = name_of(addr);
    counts_t at;
    longint unsigned want;
    bit exact = 1;

    if (snapshots.size() == 0) begin
      board.fail($sformatf("register %h answered without a request", addr));
      return;
    end
    at = snapshots.pop_front();
    if (!enabled || name == "") return;
    value[name] = data;
    seen[name]  = at;
    case (name)
      "CYCLES": want = at.cycles;
      "UOPS": want = at.uops;
      "REDIRECTS": want = at.redirects;
      "UOPQ_EMPTY": want = at.uopq_empty;
      "RENAME_STALLS": want = at.rename_stalls;
      "PAIRS": want = at.pairs;
      "P1B_OVERRIDES": want = at.p1b_overrides;
      "LK_CONFLICTS": want = at.lk_conflicts;
      "TC_RD_CONFLICTS": want = at.rd_conflicts;
      "ITLB_MISSES": begin
        want = at.walks;
        if (at.walk_pending && data == at.walks + 1) return;
      end
      // Two blocks may be taken or written in one cycle, so these follow the observation
      // points once those carry the second block.
      "BLOCKS": begin
        want  = at.blocks;
        exact = pairs;
      end
      "TC_HITS": begin
        want  = at.trace_hits;
        exact = pairs;
      end
      "TC_PARTIAL": begin
        want  = at.trace_partials;
        exact = pairs;
      end
      default: exact = 0;
    endcase
    if (exact && data != want) begin
      board.fail($sformatf("counter %s reads %0d, the ports give %0d", name, data, want));
    end
  endfunction

  // RELATIONS
  // Checked once every counter has been read with the ports quiet.
  function automatic void relate(bit tc_disabled_throughout, bit pairs_off_throughout);
    for (int i = 0; i < count(); i++) begin
      if (!value.exists(Names[i])) begin
        board.fail($sformatf("counter %s was not read", Names[i]));
        return;
      end
    end
    expect_sum("IC_MISSES", "PF_ISSUED", seen["IC_MISSES"].ar_reads, "AR handshakes");
    expect_le("TC_PARTIAL", value["TC_PARTIAL"], "TC_HITS", value["TC_HITS"]);
    expect_le("TC_HITS", value["TC_HITS"], "BLOCKS", value["BLOCKS"]);
    expect_le("slot-0 micro-ops transferred", seen["BLOCKS"].block_starts, "BLOCKS",
              value["BLOCKS"]);
    expect_le("commits", seen["BLOCKS"].commits, "BLOCKS", value["BLOCKS"]);
    expect_le("DREDIRECTS", value["DREDIRECTS"], "BLOCKS", value["BLOCKS"]);
    expect_le("IC_MISSES", value["IC_MISSES"], "IC_ACCESSES", value["IC_ACCESSES"]);
    expect_le("IC_ACCESSES", value["IC_ACCESSES"], "cycles", seen["IC_ACCESSES"].cycles);
    expect_le("PF_USEFUL", value["PF_USEFUL"], "PF_ISSUED", value["PF_ISSUED"]);
    expect_le("ITLB_MISSES", value["ITLB_MISSES"], "ITLB_LK_MISSES", value["ITLB_LK_MISSES"]);
    expect_le("ITLB_LK_MISSES", value["ITLB_LK_MISSES"], "cycles", seen["ITLB_LK_MISSES"].cycles);
    expect_le("P1_OVERRIDES", value["P1_OVERRIDES"], "cycles", seen["P1_OVERRIDES"].cycles);
    expect_le("TC_KILLS", value["TC_KILLS"], "TC_FILLS", value["TC_FILLS"]);
    if (pairs) begin
      expect_le("LK_CONFLICTS", value["LK_CONFLICTS"], "cycles", seen["LK_CONFLICTS"].cycles);
      expect_le("TC_RD_CONFLICTS", value["TC_RD_CONFLICTS"], "cycles",
                seen["TC_RD_CONFLICTS"].cycles);
      // Only trace blocks pair, so no pair is issued with either bit set from the start.
      if (tc_disabled_throughout || pairs_off_throughout) begin
        foreach (Names[i]) begin
          if (Names[i] inside {"PAIRS", "P1B_OVERRIDES"} && value[Names[i]] != 0) begin
            board.fail($sformatf("counter %s reads %0d with %s set throughout", Names[i],
                                 value[Names[i]], tc_disabled_throughout ? "TC_DISABLE" :
                                 "PAIR_DISABLE"));
          end
        end
      end
    end
    if (tc_disabled_throughout) begin
      foreach (Names[i]) begin
        if (Names[i] inside {"TC_HITS", "TC_PARTIAL", "TC_FILLS", "TC_KILLS"} &&
            value[Names[i]] != 0) begin
          board.fail(
              $sformatf(
              "counter %s reads %0d with TC_DISABLE set throughout", Names[i], value[Names[i]]));
        end
      end
    end
  endfunction

  function automatic void expect_le(string low_name, longint unsigned low, string high_name,
                                    longint unsigned high);
    if (low > high) begin
      board.fail($sformatf("counters: %s (%0d) exceeds %s (%0d)", low_name, low, high_name, high));
    end
  endfunction

  function automatic void expect_sum(string first, string second, longint unsigned want,
                                     string what);
    if (value[first] + value[second] != want) begin
      board.fail($sformatf(
                 "counters: %s + %s = %0d + %0d, the ports give %0d %s",
                 first,
                 second,
                 value[first],
                 value[second],
                 want,
                 what
                 ));
    end
  endfunction

  function automatic void report(string name);
    string text = "";
    for (int i = 0; i < count(); i++) begin
      if (value.exists(Names[i])) text = {text, $sformatf(" %s=%0d", Names[i], value[Names[i]])};
    end
    $display("%s: counters%s", name, text);
  endfunction

endmodule
