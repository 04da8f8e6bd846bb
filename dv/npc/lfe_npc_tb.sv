`include "lfe_defs.vh"

bind lfe_npc lfe_npc_chk u_npc_chk (.*);

package lfe_npc_test_pkg;
  import lfe_npc_model_pkg::*;

  localparam int ReportedPerCheck = 4;
  localparam int MaxErrors = 200;
  localparam int ContextLines = 4;
  localparam int FtqDepth = `LFE_FTQ_DEPTH;
  localparam int WriteTimeout = 8;
  localparam int FirstWriteDelay = 2;  // cycles from the repair cycle to the first write
  localparam int PoolSize = 80;
  localparam int RegionWindows = 48;
  localparam va_t RegionBase = 64'h0000_0000_8000_0000;
  localparam va_t FarBase = 64'hfedc_ba98_7654_3200;

  // An FTQ entry as the testbench keeps it: the block, its fall-through and the return
  // stack that its checkpoint stands for.
  typedef struct {
    blk_t raw;
    va_t  fall;
    ras_t ras;
  } ftq_entry_t;

  typedef enum int {
    StallNone,
    StallLight,
    StallHeavy,
    StallBursts,
    StallFill
  } stall_mode_e;

  class lfe_npc_env;

    // TESTBENCH STATE
    // DUT outputs of the cycle, and the history just after the rising edge
    logic obs_valid;
    blk_t obs_blk;
    va_t obs_fall;
    hptr_t obs_ptr;
    logic [RingBits-1:0] obs_ring;
    fold_t obs_fold;
    va_t obs_ras_top;
    int obs_ras_depth;
    logic obs_lk_valid;
    logic obs_lk_prio;
    va_t obs_lk_pc;
    logic obs_adv;
    logic obs_override;
    logic [`LFE_TAGE_SLOTS-1:0] obs_tc_pred;
    logic [`LFE_TAGE_SLOTS-1:0] obs_tage_pred;
    logic [`LFE_RAS_CKPT_W-1:0] dut_ras_ckpt;  // the current checkpoint, for loose repairs
    logic [`LFE_RAS_CKPT_W-1:0] dut_p1_ckpt;  // the checkpoint of the block in P1
    logic dut_p1_valid;
    logic [`LFE_RAS_CKPT_W-1:0] loose_ckpt;  // oldest uncommitted checkpoint of a loose repair
    bit loose_from_ftq;
    hptr_t edge_ptr;
    logic [RingBits-1:0] edge_ring;
    event cycle_done;
    event edge_done;

    lfe_npc_model model;
    inputs_t drive;
    logic ready_level;
    longint unsigned cycle;
    longint unsigned cycle_limit;
    int errors;
    int unsigned failures[string];
    int unsigned covered[string];
    string context_lines[$];
    string test_name;
    int unsigned seed;
    int unsigned run_cycles;
    bit trace;
    bit in_reset;

    // last handshake
    bit wrote;
    block_t last_write;
    blk_t last_write_raw;
    ras_t last_ras;
    bit use_current_ras;  // the repair's checkpoint is the current one, read at the cycle
    block_t recent[$];

    // Every written block follows the one before, or the target of the latest repair.
    bit chain_valid;
    va_t chain_start;

    // FTQ copy for the random traffic
    ftq_entry_t ftq[$];
    trace_t trace_lines[va_t];  // trace-cache selection by block start
    trace_t p1_trace;
    int unsigned trace_serial;
    stall_mode_e stall_mode;
    int stall_cycles;
    int burst_left;
    va_t pool[$];
    hoff_t profile_end[va_t];
    kind_t profile_kind[va_t];

    // HELPERS
    function bit chance(int unsigned percent);
      return $urandom_range(99, 0) < percent;
    endfunction

    function int pick(int low, int high);
      if (high <= low) return low;
      return low + int'($urandom_range(high - low, 0));
    endfunction

    function va_t random_va();
      return {$urandom, $urandom};
    endfunction

    function blk_t random_bits();
      logic [`LFE_BLK_W+31:0] wide;
      for (int k = 0; k < `LFE_BLK_W; k += 32) wide[k+:32] = $urandom;
      return wide[`LFE_BLK_W-1:0];
    endfunction

    function hptr_t random_even_ptr();
      return hptr_t'($urandom) & ~hptr_t'(1);
    endfunction

    function block_t make_block(va_t start, int end_hoff, logic taken, kind_t kind, va_t next);
      block_t b  = '{default: '0};
      b.start    = start;
      b.end_hoff = hoff_t'(end_hoff);
      b.taken    = taken;
      b.kind     = kind;
      b.next     = next;
      b.count    = taken ? 2'd1 : 2'd0;
      b.pairs    = taken ? pairs_t'(history_bits(end_address(start, hoff_t'(end_hoff)), next)) : '0;
      b.fall     = end_address(start, hoff_t'(end_hoff));
      return b;
    endfunction

    // A trace-cache selection: up to three transfers in slot order, the last one at the end
    // of the line being its exit.
    function trace_t random_trace(va_t start);
      trace_t t = '{default: '0};
      int len = pick(1, `LFE_TC_UOPS);
      int transfers = pick(0, 3);
      int slot = 0;
      t.hit     = 1'b1;
      t.partial = chance(20);
      t.way     = `LFE_TC_WAY_W'($urandom);
      t.set     = `LFE_TC_SET_W'($urandom);
      t.len     = `LFE_TC_LEN_W'(len);
      t.path    = `LFE_TC_PATH_W'($urandom);
      t.exit_kind = `LFE_XFER_NONE;
      for (int r = 0; r < transfers && slot < len; r++) begin
        int pos = (r == transfers - 1 && chance(70)) ? len - 1 : pick(slot, len - 1);
        logic at_end = pos == len - 1;
        kind_t kind;
        logic taken;
        if (at_end) kind = random_kind();
        else kind = chance(60) ? `LFE_XFER_COND : `LFE_XFER_JAL;
        if (kind == `LFE_XFER_NONE) kind = `LFE_XFER_COND;
        taken = kind == `LFE_XFER_COND ? chance(50) : 1'b1;
        t.xrec[r*`LFE_XREC_W+:`LFE_XREC_W] = make_record(pos, kind, taken, hbits_t'($urandom));
        if (at_end) begin
          t.exit_kind  = kind;
          t.exit_taken = taken;
        end
        slot = pos + 1;
      end
      t.exit_next = chance(80) ? pool_pick() : start;
      t.exit_fall = pool_pick();
      t.exit_end  = 4'($urandom);
      return t;
    endfunction

    function void count_event(string name);
      if (covered.exists(name)) covered[name]++;
      else covered[name] = 1;
    endfunction

    // Random runs must reach every case they are meant to mix.
    function void check_reached();
      string required[$];
      if (test_name == "random" || test_name == "reset_traffic") begin
        required = '{
            "taken block written",
            "straddling block written",
            "repair while stalled",
            "no-entry repair with commit",
            "branch repair",
            "after repair",
            "at repair",
            "decode at repair",
            "loose repair",
            "stall"
        };
      end
      if (test_name == "random") begin
        required.push_back("override");
        required.push_back("trace block written");
        required.push_back("override while the FTQ is full");
        required.push_back("return predicted from the stack");
        required.push_back("BTB transfers for the block in P1");
        required.push_back("window override");
      end
      if (test_name == "reset_traffic") required.push_back("repair in the first cycle after reset");
      foreach (required[i]) begin
        if (!covered.exists(required[i])) fail("stimulus", {"never reached: ", required[i]});
      end
      if (test_name == "random") begin
        require(
            model.evictions > 0 && model.counter_updates > 0 && model.rewrites > 0 &&
                  model.refused > 0,
            "stimulus", "a micro-BTB update case was never reached");
      end
    endfunction

    function void finish();
      $display("npc %s seed %0d: %0d cycles, %0d mismatches", test_name, seed, cycle, errors);
      foreach (failures[name]) $display("  mismatches %-32s %0d", name, failures[name]);
      foreach (covered[name]) $display("  covered %-35s %0d", name, covered[name]);
      $display("  micro-BTB allocations %0d evictions %0d rewrites %0d counter updates %0d",
               model.allocations, model.evictions, model.rewrites, model.counter_updates);
      $display("  refused trainings %0d hits %0d misses %0d stalled cycles %0d", model.refused,
               model.hits, model.misses, model.stalls);
      $display("  overrides %0d trace blocks %0d lookups issued again %0d", model.overrides,
               model.trace_blocks, model.reissues);
      if (errors != 0) begin
        $display("TEST FAILED npc %s seed %0d: %0d mismatches", test_name, seed, errors);
        $fatal(1, "lfe_npc_tb failed");
      end
      $display("npc %s seed %0d: PASSED", test_name, seed);
      $finish;
    endfunction

    function void fail(string check, string what);
      errors++;
      if (failures.exists(check)) failures[check]++;
      else failures[check] = 1;
      if (failures[check] <= ReportedPerCheck) begin
        $display("ERROR cycle %0d %s: %s: %s", cycle, test_name, check, what);
        foreach (context_lines[i]) $display("    %s", context_lines[i]);
      end
      if (errors > MaxErrors) finish();
    endfunction

    function void require(bit condition, string check, string what);
      if (!condition) fail(check, what);
    endfunction

    function string input_line();
      string line = $sformatf("cycle %0d rst_n %0d ready %0d", cycle, drive.rst_n, drive.ready);
      if (drive.rep_valid) begin
        line = {
          line,
          $sformatf(
              " rep none %0d snap %0d target %h train %0d ptr %0d pairs %0d:%b ras %0d suppress %0d",
              drive.rep_none,
              drive.rep_snap_valid,
              drive.rep_target,
              drive.rep_train,
              drive.rep_hist_ptr,
              drive.rep_hist_cnt,
              drive.rep_hist_bits,
              drive.rep_ras_op,
              drive.rep_tc_suppress
          )
        };
        if (drive.rep_train) line = {line, " blk ", describe(unpack(drive.rep_blk))};
      end
      if (drive.trn_valid) line = {line, " trn ", describe(unpack(drive.trn_blk))};
      if (drive.trace.hit) line = {line, $sformatf(" trace exit %0d next %h", drive.trace.exit_kind,
                                                   drive.trace.exit_next)};
      if (!drive.lk_ready) line = {line, " lookup refused"};
      if (drive.btb_hit) line = {line, $sformatf(" btb %b pred %b", drive.btb_valid, drive.tage_pred)};
      if (obs_valid) line = {line, " wr ", describe(unpack(obs_blk))};
      return line;
    endfunction

    // Ring positions that differ, lowest first.
    function string ring_differences(logic [RingBits-1:0] seen, logic [RingBits-1:0] expected);
      string text = "";
      int shown = 0;
      for (int i = 0; i < RingBits && shown < 8; i++) begin
        if (seen[i] !== expected[i]) begin
          text = {text, $sformatf(" [%0d] seen %b expected %b", i, seen[i], expected[i])};
          shown++;
        end
      end
      return text;
    endfunction

    // STIMULUS AND CHECKS
    function void idle_inputs();
      drive.rep_valid       = 1'b0;
      drive.rep_none        = 1'b0;
      drive.rep_snap_valid  = 1'b0;
      drive.rep_train       = 1'b0;
      drive.rep_hist_cnt    = '0;
      drive.rep_ras_op      = RasNone;
      drive.rep_tc_suppress = 1'b0;
      drive.trn_valid       = 1'b0;
      drive.rep_target      = random_va();
      drive.rep_blk         = random_bits();
      drive.rep_hist_ptr    = hptr_t'($urandom);
      drive.rep_hist_bits   = pairs_t'($urandom);
      drive.rep_ras_addr    = random_va();
      drive.trn_blk         = random_bits();
      drive.trn_fall        = random_va();
      use_current_ras       = 1'b0;
      drive.rep_ras_committed = 1'b0;
      drive.rep_oldest_ftq  = 1'b0;
    endfunction

    // A committed block, with no return-stack action when it is not a block the BPU wrote.
    function void commit_random();
      drive.trn_valid = 1'b1;
      drive.trn_blk   = no_stack_action(random_bits());
    endfunction

    // A committed block must carry the actions the BPU applied, so a block it never wrote
    // commits without one: no records, a conditional exit.
    function blk_t no_stack_action(blk_t blk);
      blk_t quiet = blk;
      quiet[`LFE_BLK_KIND_LSB+:`LFE_XFER_W] = `LFE_XFER_COND;
      for (int r = 0; r < `LFE_XRECS; r++) begin
        quiet[`LFE_BLK_XREC_LSB+r*`LFE_XREC_W+`LFE_XREC_VALID_BIT] = 1'b0;
      end
      return quiet;
    endfunction

    // A repair applies the call and return records of the corrected block again, which the
    // stimulus here does not model, so they are dropped from the repairs it drives.
    function blk_t no_stack_records(blk_t blk);
      blk_t quiet = blk;
      for (int r = 0; r < `LFE_XRECS; r++) begin
        case (blk[`LFE_BLK_XREC_LSB+r*`LFE_XREC_W+`LFE_XREC_KIND_LSB+:`LFE_XFER_W])
          `LFE_XFER_CALL, `LFE_XFER_ICALL, `LFE_XFER_RET, `LFE_XFER_CORET: begin
            quiet[`LFE_BLK_XREC_LSB+r*`LFE_XREC_W+`LFE_XREC_VALID_BIT] = 1'b0;
          end
          default: ;
        endcase
      end
      return quiet;
    endfunction

    function void commit_oldest();
      ftq_entry_t entry = ftq.pop_front();
      drive.trn_valid = 1'b1;
      drive.trn_blk   = no_stack_records(entry.raw);
      drive.trn_fall  = entry.fall;
    endfunction

    // The valid output is not compared in a repair cycle, where ready is low, nor in the first
    // cycle of a reset, where the pipeline still holds its old state.
    function void check_outputs();
      logic  expected_valid = model.started && model.p1_valid;
      string text;
      block_t seen;

      if (drive.rst_n) begin
        if (obs_lk_valid !== model.lookup_now || obs_lk_prio !== drive.rep_valid ||
            (model.lookup_now && obs_lk_pc !== model.lookup_pc)) begin
          fail("lookup", $sformatf(
               "tc_lk_valid %b prio %b pc %h, expected %b %b %h",
               obs_lk_valid,
               obs_lk_prio,
               obs_lk_pc,
               model.lookup_now,
               drive.rep_valid,
               model.lookup_pc
               ));
        end
        if (obs_adv !== model.advance_now) begin
          fail("tc_adv", $sformatf("tc_adv %b, expected %b", obs_adv, model.advance_now));
        end
        if (obs_override !== model.override_now) begin
          fail("override_event", $sformatf(
               "override_event %b, expected %b", obs_override, model.override_now));
        end
        if (obs_tc_pred !== obs_tage_pred) begin
          fail("tc_pred", $sformatf("tc_pred %b, TAGE gives %b", obs_tc_pred, obs_tage_pred));
        end
      end

      if (drive.rst_n || in_reset) begin
        if (obs_valid !== expected_valid) begin
          fail("ftq_wr_valid", $sformatf(
               "seen %b expected %b%s",
               obs_valid,
               expected_valid,
               expected_valid ? {" with ", describe(
                   model.p1
               )} : ""
               ));
        end else if (expected_valid) begin
          seen = unpack(obs_blk);
          seen.fall = obs_fall;
          text = differences(seen, model.final_block);
          if (text != "") begin
            fail("ftq_wr_blk", $sformatf(
                 "fields%s differ: seen %s, expected %s",
                 text,
                 describe(
                     seen
                 ),
                 describe(
                     model.final_block
                 )
                 ));
          end
        end
      end

      // The first reset cycle still shows the state from before, random at time zero.
      if (!drive.rst_n && !in_reset) return;
      if (obs_ptr !== model.ptr) begin
        fail("history pointer", $sformatf("seen %0d expected %0d", obs_ptr, model.ptr));
      end
      if (obs_ring !== model.ring) begin
        fail("history ring", ring_differences(obs_ring, model.ring));
      end
      if (obs_fold !== model.fold()) begin
        fail("folded history", $sformatf("seen %h expected %h", obs_fold, model.fold()));
      end
      if (obs_ras_depth != model.ras.depth || obs_ras_top !== model.ras_top()) begin
        fail("return stack", $sformatf(
             "top %h depth %0d, expected %h %0d",
             obs_ras_top,
             obs_ras_depth,
             model.ras_top(),
             model.ras.depth
             ));
      end
    endfunction

    function void note_write();
      wrote = drive.rst_n && obs_valid === 1'b1 && drive.ready;
      if (!wrote) return;
      last_write_raw = obs_blk;
      last_write = unpack(obs_blk);
      last_write.fall = obs_fall;
      last_ras = model.p1_ras;
      if (last_write.trace) count_event("trace block written");
      if (last_write.taken && is_return(last_write.kind) && !last_write.trace)
        count_event("return predicted from the stack");
      recent.push_back(last_write);
      if (recent.size() > 64) void'(recent.pop_front());
      if (!chain_valid) begin
        fail("chain", $sformatf("write with no repair since reset: %s", describe(last_write)));
      end else if (last_write.start !== chain_start) begin
        fail("chain", $sformatf(
             "block starts at %h, the previous next PC or repair target is %h",
             last_write.start,
             chain_start
             ));
      end
      chain_start = last_write.next;
      if (last_write.taken) count_event("taken block written");
      if (last_write.end_hoff == `LFE_HOFF_STRADDLE) count_event("straddling block written");
    endfunction

    // CYCLE
    // Inputs change at the falling edge and outputs are compared just after. The model then
    // takes the rising edge. Tests set the next inputs in drive and wait in tick().
    function void begin_cycle();
      if (!drive.rst_n || drive.rep_valid) drive.ready = 1'b0;
      else drive.ready = ready_level;
      if (drive.rep_valid && use_current_ras) begin
        drive.rep_blk[`LFE_BLK_RAS_LSB+:`LFE_RAS_CKPT_W] = dut_ras_ckpt;
      end
      if (drive.rep_valid && drive.rep_ras_committed) begin
        if (loose_from_ftq) drive.rep_blk[`LFE_BLK_RAS_LSB+:`LFE_RAS_CKPT_W] = loose_ckpt;
        else if (dut_p1_valid) drive.rep_blk[`LFE_BLK_RAS_LSB+:`LFE_RAS_CKPT_W] = dut_p1_ckpt;
        else drive.rep_blk[`LFE_BLK_RAS_LSB+:`LFE_RAS_CKPT_W] = dut_ras_ckpt;
      end
      if (drive.rep_valid) drive.rep_blk = no_stack_records(drive.rep_blk);
      // The trace cache's selection holds while the block stays in P1.
      if (model.p1_valid && model.p1_serial != trace_serial) begin
        trace_serial = model.p1_serial;
        p1_trace = '{default: '0};
        if (trace_lines.exists(model.p1.start)) p1_trace = trace_lines[model.p1.start];
      end
      drive.trace = model.p1_valid ? p1_trace : '{default: '0};
    endfunction

    function void end_cycle();
      model.evaluate(drive);
      check_outputs();
      note_write();
      context_lines.push_back(input_line());
      if (context_lines.size() > ContextLines) void'(context_lines.pop_front());
      if (trace) $display("%s", context_lines[$]);

      if (drive.rep_valid && model.p1_valid && !ready_level) count_event("repair while stalled");
      if (model.override_now) count_event("override");
      if (model.override_now && !drive.ready) count_event("override while the FTQ is full");
      if (drive.rst_n && !drive.lk_ready) count_event("lookup refused by a unit");
      if (drive.rst_n && model.p1_valid && drive.btb_hit && (|drive.btb_valid)) begin
        count_event("BTB transfers for the block in P1");
      end
      if (model.override_now && !model.final_block.trace) count_event("window override");
      if (model.p1_valid && !model.final_block.trace && drive.btb_hit && (|drive.btb_valid) &&
          model.final_block.end_hoff == `LFE_HOFF_STRADDLE && !model.final_block.taken) begin
        count_event("straddle kept over BTB conditionals");
      end
      if (drive.rep_valid && drive.rep_none && drive.trn_valid) begin
        count_event("no-entry repair with commit");
      end
      if (drive.rep_valid) begin
        chain_valid = 1'b1;
        chain_start = drive.rep_target;
      end
      if (!drive.rst_n) chain_valid = 1'b0;

      model.step(drive);
      in_reset = !drive.rst_n;
      cycle++;
      if (cycle > cycle_limit) begin
        $display("TEST FAILED npc %s seed %0d: watchdog at cycle %0d", test_name, seed, cycle);
        $fatal(1, "lfe_npc_tb watchdog");
      end
      idle_inputs();
      ->cycle_done;
    endfunction

    task tick();
      @(cycle_done);
    endtask

    task run(int cycles);
      repeat (cycles) tick();
    endtask

    task do_reset(int cycles);
      drive.rst_n = 1'b0;
      repeat (cycles) tick();
      drive.rst_n = 1'b1;
      ftq.delete();
      recent.delete();
    endtask

    // A repair naming no entry, with the oldest entry of the FTQ copy as the snapshot.
    function void drive_none(va_t target);
      drive.rep_valid      = 1'b1;
      drive.rep_none       = 1'b1;
      drive.rep_target     = target;
      drive.rep_snap_valid = ftq.size() != 0;
      drive.rep_oldest_ftq = ftq.size() != 0;
      if (ftq.size() != 0) begin
        drive.rep_ras      = ftq[0].ras;
        drive.rep_blk      = ftq[0].raw;
        drive.rep_hist_ptr = ftq[0].raw[`LFE_BLK_HPTR_LSB+:`LFE_GHIST_PTR_W];
      end
      drive.rep_hist_cnt = '0;
    endfunction

    task repair_none(va_t target);
      drive_none(target);
      tick();
    endtask

    // A snapshot at hptr whose return stack is the current one.
    function blk_t current_snapshot(blk_t base, hptr_t hptr);
      blk_t blk = base;
      blk[`LFE_BLK_FOLD_LSB+:`LFE_FOLD_W] = fold_of(model.ring, hptr);
      use_current_ras = 1'b1;
      drive.rep_ras = model.ras;
      return blk;
    endfunction

    // A repair naming an entry. The history is restored to hptr and the block's pair is
    // pushed when it is taken.
    task repair_train(block_t b, va_t target, hptr_t hptr);
      drive.rep_valid      = 1'b1;
      drive.rep_none       = 1'b0;
      drive.rep_snap_valid = 1'b1;
      drive.rep_target     = target;
      drive.rep_train      = 1'b1;
      drive.rep_hist_ptr   = hptr;
      drive.rep_blk        = current_snapshot(pack(b, random_bits()), hptr);
      drive.rep_blk[`LFE_BLK_TRACE_BIT] = 1'b0;
      drive.rep_hist_cnt   = b.taken ? 2'd1 : 2'd0;
      drive.rep_hist_bits  = pairs_t'(history_bits(end_address(b.start, b.end_hoff), b.next));
      tick();
    endtask

    // A repair with a history restore only.
    task repair_at(va_t target, hptr_t hptr, count_t count, pairs_t pairs);
      drive.rep_valid      = 1'b1;
      drive.rep_snap_valid = 1'b1;
      drive.rep_target     = target;
      drive.rep_hist_ptr   = hptr;
      drive.rep_blk        = current_snapshot(random_bits(), hptr);
      drive.rep_hist_cnt   = count;
      drive.rep_hist_bits  = pairs;
      tick();
    endtask

    task train(block_t b);
      repair_train(b, b.next, model.ptr);
    endtask

    task wait_write(output block_t b);
      for (int i = 0; i < WriteTimeout; i++) begin
        tick();
        if (wrote) begin
          b = last_write;
          return;
        end
      end
      fail("no write", $sformatf("no FTQ write within %0d cycles", WriteTimeout));
      b = make_block('0, 0, 1'b0, `LFE_XFER_NONE, '0);
    endtask

    // The first block predicted from a start, seen after a repair that names no entry.
    task look(va_t start, output block_t b);
      repair_none(start);
      wait_write(b);
    endtask

    function void expect_block(block_t b, va_t start, int end_hoff, logic taken, kind_t kind,
                               va_t next, string what);
      string wanted;
      if (b.start === start && b.end_hoff === hoff_t'(end_hoff) && b.taken === taken &&
          b.kind === kind && b.next === next) begin
        return;
      end
      wanted = $sformatf("start %h end %0d taken %0d kind %0d next %h", start, end_hoff, taken,
                         kind, next);
      fail(what, {"seen ", describe(b), ", expected ", wanted});
    endfunction

    task expect_prediction(va_t start, int end_hoff, logic taken, kind_t kind, va_t next,
                           string what);
      block_t b;
      look(start, b);
      expect_block(b, start, end_hoff, taken, kind, next, what);
    endtask

    task expect_sequential(va_t start, string what);
      va_t window = window_of(start);
      expect_prediction(start, int'(`LFE_HOFF_WIN_END), 1'b0, `LFE_XFER_NONE, window + 32, what);
    endtask

    // Reads the history state right after the coming rising edge.
    task peek_history(output hptr_t ptr, output logic [RingBits-1:0] ring);
      @(edge_done);
      ptr  = edge_ptr;
      ring = edge_ring;
    endtask

    // DIRECTED TESTS
    task test_reset_start();
      block_t b;
      int delay;

      do_reset(4);
      ready_level = 1'b1;
      for (int i = 0; i < 40; i++) begin
        if (i % 7 == 3) begin
          drive.trn_valid = 1'b1;
          drive.trn_blk = no_stack_action(random_bits());
          drive.trn_blk[`LFE_BLK_HPTR_LSB] = 1'b0;
        end
        tick();
        require(!wrote && obs_valid !== 1'b1, "write before the first repair",
                "ftq_wr_valid rose with no repair since reset");
      end

      repair_none(RegionBase + 64'h46);
      delay = 0;
      do begin
        tick();
        delay++;
      end while (!wrote && delay < WriteTimeout);
      require(delay == FirstWriteDelay, "first write", $sformatf(
              "first write %0d cycles after the repair, expected %0d", delay, FirstWriteDelay));
      expect_block(last_write, RegionBase + 64'h46, 16, 1'b0, `LFE_XFER_NONE, RegionBase + 64'h60,
                   "first block");
      run(20);

      // repair in the first cycle after reset, with a stalled write pending
      ready_level = 1'b0;
      run(3);
      do_reset(1);
      ready_level = 1'b1;
      repair_none(RegionBase + 64'h3fe);
      wait_write(b);
      expect_block(b, RegionBase + 64'h3fe, 16, 1'b0, `LFE_XFER_NONE, RegionBase + 64'h400,
                   "first block after reset");
      run(10);

      // an idle reset leaves nothing behind
      do_reset(2);
      run(25);
      repair_none(RegionBase);
      run(10);
    endtask

    task test_sequential();
      va_t windows[] = '{
          RegionBase + 64'h200,
          64'h0000_0000_0000_0000,
          FarBase,
          64'h7fff_ffff_0000_1240
      };
      block_t b;

      do_reset(2);
      ready_level = 1'b1;
      foreach (windows[w]) begin
        for (int offset = 0; offset < `LFE_WIN_HALVES; offset++) begin
          va_t start = windows[w] + va_t'(2 * offset);
          expect_sequential(start, "sequential block");
          wait_write(b);
          expect_block(b, windows[w] + 32, 16, 1'b0, `LFE_XFER_NONE, windows[w] + 64,
                       "following window");
          wait_write(b);
          expect_block(b, windows[w] + 64, 16, 1'b0, `LFE_XFER_NONE, windows[w] + 96,
                       "following window");
        end
      end
    endtask

    // A trained loop of taken exits, written in every cycle once it has started.
    // The loop has no call, because without commits the return stack holds only 64 pushes.
    task train_loop(output va_t loop_start);
      va_t a = RegionBase + 64'h106;
      va_t b = RegionBase + 64'h21c;
      va_t c = RegionBase + 64'h340;
      va_t d = RegionBase + 64'h47e;
      train(make_block(a, 6, 1'b1, `LFE_XFER_JAL, b));
      train(make_block(b, 15, 1'b1, `LFE_XFER_COND, c));
      train(make_block(c, 2, 1'b1, `LFE_XFER_JAL, d));
      train(make_block(d, 17, 1'b1, `LFE_XFER_JALR, a));
      loop_start = a;
    endtask

    task test_taken_stream();
      va_t loop_start;
      va_t self_loop = RegionBase + 64'h5a8;
      va_t expected[4];
      int writes;

      do_reset(2);
      ready_level = 1'b1;
      train_loop(loop_start);
      expected = '{
          RegionBase + 64'h106,
          RegionBase + 64'h21c,
          RegionBase + 64'h340,
          RegionBase + 64'h47e
      };

      repair_none(loop_start);
      run(FirstWriteDelay - 1);
      writes = 0;
      for (int i = 0; i < 400; i++) begin
        tick();
        if (!wrote) fail("bubble", "no FTQ write in a cycle of the trained loop");
        else begin
          expect_block(last_write, expected[writes%4], int'(last_write.end_hoff), 1'b1,
                       last_write.kind, expected[(writes+1)%4], "loop block");
          writes++;
        end
      end

      // a self loop trained by the repair that jumps to it
      repair_train(make_block(self_loop, 9, 1'b1, `LFE_XFER_JAL, self_loop), self_loop, model.ptr);
      run(FirstWriteDelay - 1);
      for (int i = 0; i < 100; i++) begin
        tick();
        if (!wrote) fail("bubble", "no FTQ write in a cycle of the self loop");
        else
          expect_block(last_write, self_loop, 9, 1'b1, `LFE_XFER_JAL, self_loop, "self loop block");
      end
    endtask

    task test_counter();
      va_t start = RegionBase + 64'h806;
      va_t window = window_of(start);
      va_t fall = window + 18;
      va_t t1 = RegionBase + 64'h100;
      va_t t2 = RegionBase + 64'h2a2;
      va_t t3 = RegionBase + 64'h3c4;
      block_t b;
      logic taken;

      do_reset(2);
      ready_level = 1'b1;
      repair_none(RegionBase);

      // counter 2, then 3
      train(make_block(start, 9, 1'b1, `LFE_XFER_COND, t1));
      expect_prediction(start, 9, 1'b1, `LFE_XFER_COND, t1, "new taken branch");
      train(make_block(start, 9, 1'b1, `LFE_XFER_COND, t1));
      expect_prediction(start, 9, 1'b1, `LFE_XFER_COND, t1, "counter 3");

      // one not taken keeps the prediction and the target, the second flips it
      train(make_block(start, 9, 1'b0, `LFE_XFER_COND, fall));
      expect_prediction(start, 9, 1'b1, `LFE_XFER_COND, t1, "counter 2 after not taken");
      train(make_block(start, 9, 1'b0, `LFE_XFER_COND, fall));
      expect_prediction(start, 9, 1'b0, `LFE_XFER_COND, fall, "counter 1");
      train(make_block(start, 9, 1'b0, `LFE_XFER_COND, fall));
      expect_prediction(start, 9, 1'b0, `LFE_XFER_COND, fall, "counter 0");
      train(make_block(start, 9, 1'b0, `LFE_XFER_COND, fall));
      expect_prediction(start, 9, 1'b0, `LFE_XFER_COND, fall, "counter saturated at 0");

      // from 0 one taken is not enough
      train(make_block(start, 9, 1'b1, `LFE_XFER_COND, t2));
      expect_prediction(start, 9, 1'b0, `LFE_XFER_COND, fall, "counter 1 after taken");
      train(make_block(start, 9, 1'b1, `LFE_XFER_COND, t2));
      expect_prediction(start, 9, 1'b1, `LFE_XFER_COND, t2, "counter 2 after taken");
      repeat (4) train(make_block(start, 9, 1'b1, `LFE_XFER_COND, t3));
      expect_prediction(start, 9, 1'b1, `LFE_XFER_COND, t3, "counter saturated at 3");
      train(make_block(start, 9, 1'b0, `LFE_XFER_COND, fall));
      expect_prediction(start, 9, 1'b1, `LFE_XFER_COND, t3, "counter 2 from saturation");
      train(make_block(start, 9, 1'b0, `LFE_XFER_COND, fall));
      expect_prediction(start, 9, 1'b0, `LFE_XFER_COND, fall, "counter 1 from saturation");

      // a taken update moves the target even when the prediction stays not taken
      train(make_block(start, 9, 1'b1, `LFE_XFER_COND, t1));
      train(make_block(start, 9, 1'b0, `LFE_XFER_COND, fall));
      train(make_block(start, 9, 1'b1, `LFE_XFER_COND, t2));
      expect_prediction(start, 9, 1'b1, `LFE_XFER_COND, t2, "target of the latest taken update");

      // updates looked up in the cycle right after training
      for (int i = 0; i < 12; i++) begin
        taken = i % 3 != 0;
        repair_train(make_block(start, 9, taken, `LFE_XFER_COND, taken ? t1 : fall), start,
                     model.ptr);
        wait_write(b);
      end
    endtask

    task test_rewrite();
      va_t start = RegionBase + 64'ha14;
      va_t window = window_of(start);
      va_t t4 = RegionBase + 64'h4;
      va_t t5 = RegionBase + 64'h52;
      va_t t6 = RegionBase + 64'h6e;
      va_t t7 = RegionBase + 64'h7e;

      do_reset(2);
      ready_level = 1'b1;
      repair_none(RegionBase);

      train(make_block(start, 12, 1'b1, `LFE_XFER_COND, t4));
      train(make_block(start, 12, 1'b1, `LFE_XFER_COND, t4));
      expect_prediction(start, 12, 1'b1, `LFE_XFER_COND, t4, "counter 3 before rewrite");

      // another end: written whole, counter 1
      train(make_block(start, 14, 1'b0, `LFE_XFER_COND, window + 28));
      expect_prediction(start, 14, 1'b0, `LFE_XFER_COND, window + 28, "rewrite with a new end");
      train(make_block(start, 14, 1'b1, `LFE_XFER_COND, t4));
      expect_prediction(start, 14, 1'b1, `LFE_XFER_COND, t4, "counter 2 after rewrite");

      // another kind
      train(make_block(start, 14, 1'b1, `LFE_XFER_JAL, t5));
      expect_prediction(start, 14, 1'b1, `LFE_XFER_JAL, t5, "rewrite with a new kind");
      train(make_block(start, 14, 1'b0, `LFE_XFER_COND, window + 28));
      expect_prediction(start, 14, 1'b0, `LFE_XFER_COND, window + 28, "rewrite back to a branch");
      train(make_block(start, 14, 1'b1, `LFE_XFER_COND, t5));
      expect_prediction(start, 14, 1'b1, `LFE_XFER_COND, t5, "counter 2 after kind change");

      // a taken branch rewritten by a new end keeps nothing of the old counter
      train(make_block(start, 14, 1'b1, `LFE_XFER_COND, t5));
      train(make_block(start, 13, 1'b1, `LFE_XFER_COND, t6));
      train(make_block(start, 13, 1'b0, `LFE_XFER_COND, window + 26));
      expect_prediction(start, 13, 1'b0, `LFE_XFER_COND, window + 26, "counter 2 after new end");

      // same end and kind of an unconditional exit rewrites the target
      train(make_block(start, 13, 1'b1, `LFE_XFER_JALR, t6));
      train(make_block(start, 13, 1'b1, `LFE_XFER_JALR, t7));
      expect_prediction(start, 13, 1'b1, `LFE_XFER_JALR, t7, "indirect target rewritten");
      // a return takes the return-stack top, the committed one after a repair naming no entry
      train(make_block(start, 13, 1'b1, `LFE_XFER_RET, t4));
      expect_prediction(start, 13, 1'b1, `LFE_XFER_RET, lfe_npc_model::top_of(model.committed),
                        "return");
      train(make_block(start, 13, 1'b1, `LFE_XFER_CORET, t5));
      expect_prediction(start, 13, 1'b1, `LFE_XFER_CORET, lfe_npc_model::top_of(model.committed),
                        "coroutine return");
      train(make_block(start, 13, 1'b1, `LFE_XFER_ICALL, t6));
      expect_prediction(start, 13, 1'b1, `LFE_XFER_ICALL, t6, "indirect call");

      // a non-transfer exit that is not taken, as after a branch predicted on a plain instruction
      train(make_block(start, 15, 1'b0, `LFE_XFER_NONE, window + 30));
      expect_prediction(start, 15, 1'b0, `LFE_XFER_NONE, window + 30, "not-taken plain exit");
    endtask

    task test_straddle();
      va_t w = RegionBase + 64'hc00;
      block_t b;

      do_reset(2);
      ready_level = 1'b1;
      repair_none(RegionBase);

      // trained as a decode At redirect does
      train(make_block(w + 28, 17, 1'b0, `LFE_XFER_NONE, w + 34));
      expect_prediction(w + 28, 17, 1'b0, `LFE_XFER_NONE, w + 34, "straddling fall-through");
      wait_write(b);
      expect_block(b, w + 34, 16, 1'b0, `LFE_XFER_NONE, w + 64, "block after the straddle");

      train(make_block(w + 30, 17, 1'b0, `LFE_XFER_NONE, w + 34));
      expect_prediction(w + 30, 17, 1'b0, `LFE_XFER_NONE, w + 34, "straddle from offset 30");
      train(make_block(w, 17, 1'b0, `LFE_XFER_COND, w + 34));
      expect_prediction(w, 17, 1'b0, `LFE_XFER_COND, w + 34, "straddling branch not taken");
      train(make_block(w, 17, 1'b1, `LFE_XFER_COND, w + 34));
      expect_prediction(w, 17, 1'b1, `LFE_XFER_COND, w + 34, "straddling branch to fall-through");
      train(make_block(w + 6, 17, 1'b1, `LFE_XFER_JAL, RegionBase + 64'h12));
      expect_prediction(w + 6, 17, 1'b1, `LFE_XFER_JAL, RegionBase + 64'h12, "straddling jump");
      train(make_block(w + 64 + 30, 17, 1'b1, `LFE_XFER_RET, w + 64 + 30));
      expect_prediction(w + 64 + 30, 17, 1'b1, `LFE_XFER_RET,
                        lfe_npc_model::top_of(model.committed), "straddling return");

      // A conditional that the BTB holds and TAGE predicts not taken leaves the straddling
      // fall-through that P0 predicts. Commits teach both the conditional: a taken one
      // allocates it in the BTB, and not-taken ones move TAGE.
      for (int i = 0; i < 16; i++) begin
        drive.trn_valid = 1'b1;
        drive.trn_blk = pack(make_block(w + 128, 5, i < 2, `LFE_XFER_COND, i < 2 ? w : w + 138),
                             random_bits());
        drive.trn_blk[`LFE_BLK_TRACE_BIT] = 1'b0;
        tick();
        run(3);
      end
      train(make_block(w + 128, 17, 1'b0, `LFE_XFER_NONE, w + 162));
      for (int i = 0; i < 8; i++) look(w + 128, b);
      require(covered.exists("straddle kept over BTB conditionals"), "stimulus",
              "no straddling block formed over a BTB conditional");
    endtask

    // A committed window block. With meta the BTB takes it as P1 saw it, else as a block for
    // which P1 saw no BTB transfer.
    task commit_block(block_t b, blk_t raw = '0, bit as_written = 1'b0);
      drive.trn_valid = 1'b1;
      drive.trn_blk = as_written ? raw : pack(b, random_bits());
      drive.trn_blk[`LFE_BLK_TRACE_BIT] = 1'b0;
      if (!as_written) drive.trn_blk[`LFE_BLK_META_LSB+`LFE_META_BTB_LSB+:`LFE_BTB_META_W] = '0;
      tick();
      run(30);
    endtask

    // A repair's window block stands against BTB transfers that contradict it, because the
    // block it corrected would otherwise come back from the BTB on the restart. Once a commit
    // of it has taught the BTB, the entry is confirmed, and a later BTB block overrides again.
    task test_repaired();
      va_t w = RegionBase + 64'h3000;
      va_t f = w + 30;
      va_t ra = RegionBase + 64'h48;
      va_t w2 = RegionBase + 64'h3100;
      va_t w3 = RegionBase + 64'h3200;
      block_t b;

      do_reset(2);
      ready_level = 1'b1;
      repair_none(RegionBase);

      // a return at offset 30 that became the lower half of a straddling jalr
      commit_block(make_block(f, 16, 1'b1, `LFE_XFER_RET, ra));
      repair_train(make_block(f, 17, 1'b0, `LFE_XFER_NONE, w + 34), f, model.ptr);
      wait_write(b);
      expect_block(b, f, 17, 1'b0, `LFE_XFER_NONE, w + 34, "straddle restart over a BTB return");
      if (last_write_raw[`LFE_BLK_META_LSB+`LFE_META_BTB_LSB+`LFE_BTB_META_KEPT] !== 1'b1) begin
        fail("kept bit", "straddle kept over the BTB without its metadata bit");
      end
      for (int i = 0; i < 3; i++) begin
        expect_prediction(f, 17, 1'b0, `LFE_XFER_NONE, w + 34, "straddle kept until commit");
      end

      // the commit teaches the BTB, which then agrees, and a new return overrides again
      commit_block(b, last_write_raw, 1'b1);
      expect_prediction(f, 17, 1'b0, `LFE_XFER_NONE, w + 34, "straddle after its commit");
      require(!model.entry_repaired[model.find(f)], "confirm", "straddle entry still marked");
      commit_block(make_block(f, 16, 1'b1, `LFE_XFER_RET, ra));
      look(f, b);
      expect_block(b, f, 16, 1'b1, `LFE_XFER_RET, lfe_npc_model::top_of(model.committed),
                   "return overrides a confirmed entry");

      // a direct jump whose target the BTB holds stale
      commit_block(make_block(w2, 8, 1'b1, `LFE_XFER_JAL, RegionBase + 64'h200));
      repair_train(make_block(w2, 8, 1'b1, `LFE_XFER_JAL, RegionBase + 64'h280), w2, model.ptr);
      wait_write(b);
      expect_block(b, w2, 8, 1'b1, `LFE_XFER_JAL, RegionBase + 64'h280, "jump target kept");
      expect_prediction(w2, 8, 1'b1, `LFE_XFER_JAL, RegionBase + 64'h280, "jump target again");

      // a call that the bytes no longer hold, before a block without exit
      commit_block(make_block(w3 + 4, 6, 1'b1, `LFE_XFER_CALL, RegionBase + 64'h300));
      repair_train(make_block(w3 + 4, 16, 1'b0, `LFE_XFER_NONE, w3 + 32), w3 + 4, model.ptr);
      wait_write(b);
      expect_block(b, w3 + 4, 16, 1'b0, `LFE_XFER_NONE, w3 + 32, "stale call dropped");
      expect_prediction(w3 + 4, 16, 1'b0, `LFE_XFER_NONE, w3 + 32, "stale call dropped again");
    endtask

    function va_t replacement_start(int i);
      int offset = i % 16;
      return RegionBase + 64'h1_0000 + va_t'(longint'(i) * 96 + longint'(2 * offset));
    endfunction

    function va_t replacement_target(int i);
      int offset = i % 13;
      return RegionBase + 64'h2_0000 + va_t'(longint'(i) * 32 + longint'(2 * offset));
    endfunction

    function int replacement_end(int i);
      return (i % 16) + 1 + (i % 2);
    endfunction

    task train_numbered(int i);
      train(make_block(
            replacement_start(i), replacement_end(i), 1'b1, `LFE_XFER_JAL, replacement_target(i)));
    endtask

    task expect_numbered(int i, string what);
      expect_prediction(replacement_start(i), replacement_end(i), 1'b1, `LFE_XFER_JAL,
                        replacement_target(i), what);
    endtask

    task test_replacement();
      do_reset(3);
      ready_level = 1'b1;
      repair_none(RegionBase);

      // 64 allocations, with updates and refused trainings that must not advance the pointer
      for (int i = 0; i < `LFE_UBTB_ENTRIES; i++) begin
        train_numbered(i);
        if (i == 20) train_numbered(5);
        if (i == 30) begin
          train(
              make_block(
              replacement_start(7), replacement_end(7), 1'b1, `LFE_XFER_JALR, replacement_target(7)
              ));
          train(make_block(
                replacement_start(7), replacement_end(7), 1'b1, `LFE_XFER_JAL, replacement_target(7)
                ));
        end
        if (i == 40) begin
          train(make_block(RegionBase + 64'h3_000a, 5, 1'b1, `LFE_XFER_JAL, RegionBase));
          train(make_block(RegionBase + 64'h3_001e, 2, 1'b0, `LFE_XFER_COND, RegionBase));
        end
      end
      for (int i = 0; i < `LFE_UBTB_ENTRIES; i++) expect_numbered(i, "all 64 entries held");
      expect_sequential(RegionBase + 64'h3_000a, "refused training");

      // the 65th start evicts entry 0, the next one entry 1
      train_numbered(64);
      expect_sequential(replacement_start(0), "first allocation evicted");
      expect_numbered(1, "second allocation kept");
      expect_numbered(64, "65th start held");
      train_numbered(65);
      expect_sequential(replacement_start(1), "second allocation evicted");
      expect_numbered(2, "third allocation kept");

      // an evicted start comes back in the next slot
      train_numbered(0);
      expect_numbered(0, "evicted start retrained");
      expect_sequential(replacement_start(2), "third allocation evicted");
      for (int i = 3; i <= 65; i++) expect_numbered(i, "entries after the wrap");

      // reset empties the micro-BTB and restarts the pointer at entry 0
      do_reset(2);
      repair_none(RegionBase);
      expect_sequential(replacement_start(3), "entry after reset");
      for (int i = 100; i < 100 + `LFE_UBTB_ENTRIES + 1; i++) train_numbered(i);
      expect_sequential(replacement_start(100), "first allocation after reset evicted");
      expect_numbered(101, "second allocation after reset kept");
    endtask

    task test_bad_end();
      va_t w = RegionBase + 64'he00;
      va_t t = RegionBase + 64'h40;

      do_reset(2);
      ready_level = 1'b1;
      repair_none(RegionBase);

      // ends at or before the start
      train(make_block(w + 10, 5, 1'b1, `LFE_XFER_JAL, t));
      expect_sequential(w + 10, "end equal to start");
      train(make_block(w + 10, 3, 1'b0, `LFE_XFER_COND, w + 6));
      expect_sequential(w + 10, "end before start");
      train(make_block(w, 0, 1'b1, `LFE_XFER_JAL, t));
      expect_sequential(w, "end 0");
      train(make_block(w + 30, 15, 1'b1, `LFE_XFER_JAL, t));
      expect_sequential(w + 30, "end 15 from offset 30");

      // the first legal ends
      train(make_block(w + 10, 6, 1'b1, `LFE_XFER_JAL, t));
      expect_prediction(w + 10, 6, 1'b1, `LFE_XFER_JAL, t, "end one past start");
      train(make_block(w + 30, 16, 1'b1, `LFE_XFER_JAL, t + 2));
      expect_prediction(w + 30, 16, 1'b1, `LFE_XFER_JAL, t + 2, "end 16 from offset 30");
      train(make_block(w, 1, 1'b0, `LFE_XFER_COND, w + 2));
      expect_prediction(w, 1, 1'b0, `LFE_XFER_COND, w + 2, "end 1 from offset 0");

      // a refused update leaves an existing entry alone
      train(make_block(w + 10, 4, 1'b0, `LFE_XFER_COND, w + 8));
      expect_prediction(w + 10, 6, 1'b1, `LFE_XFER_JAL, t, "existing entry after refused update");
      train(make_block(w + 10, 5, 1'b1, `LFE_XFER_JALR, t + 4));
      expect_prediction(w + 10, 6, 1'b1, `LFE_XFER_JAL, t, "existing entry after refused update");

      // Refused trainings of new starts take no slot, so entry 0 survives 64 allocations.
      for (int i = 0; i < `LFE_UBTB_ENTRIES - 3; i++) begin
        train(make_block(RegionBase + 64'h4_0000 + va_t'(64 * i), 4, 1'b1, `LFE_XFER_JAL, t));
        if (i % 9 == 0) begin
          train(make_block(RegionBase + 64'h5_0008 + va_t'(64 * i), 2, 1'b1, `LFE_XFER_JAL, t));
        end
      end
      expect_prediction(w + 10, 6, 1'b1, `LFE_XFER_JAL, t, "entry 0 held after 64 allocations");
      train(make_block(RegionBase + 64'h6_0000, 4, 1'b1, `LFE_XFER_JAL, t));
      expect_sequential(w + 10, "entry 0 evicted by the 65th allocation");
      expect_prediction(w + 30, 16, 1'b1, `LFE_XFER_JAL, t + 2, "entry 1 kept");
    endtask

    // Every start bit from 1 up is part of the tag.
    task test_tag();
      va_t start = RegionBase + 64'ha46;
      va_t high_start = FarBase + 64'h1c;
      va_t t = RegionBase + 64'h300;

      do_reset(2);
      ready_level = 1'b1;
      repair_none(RegionBase);
      train(make_block(start, 7, 1'b1, `LFE_XFER_JAL, t));
      train(make_block(high_start, 16, 1'b1, `LFE_XFER_CALL, start));
      for (int k = 1; k < `LFE_VA_W; k++) begin
        expect_sequential(start ^ (va_t'(1) << k), "start differing in one bit");
      end
      expect_prediction(start, 7, 1'b1, `LFE_XFER_JAL, t, "trained start");
      expect_prediction(high_start, 16, 1'b1, `LFE_XFER_CALL, start, "trained high start");
      expect_sequential(high_start ^ 64'h8000_0000_0000_0000, "high start differing in bit 63");
    endtask

    task test_stall();
      va_t loop_start;

      do_reset(2);
      ready_level = 1'b1;
      train_loop(loop_start);
      repair_none(loop_start);

      for (int phase = 0; phase < 12; phase++) begin
        for (int i = 0; i < 150; i++) begin
          case (phase % 4)
            0: ready_level = chance(50);
            1: ready_level = (i / 7) % 3 != 0;
            2: ready_level = i % 2 == 0;
            default: ready_level = !chance(10);
          endcase
          tick();
        end
        // a long stall from a full pipeline
        ready_level = 1'b0;
        run(pick(5, 40));
        ready_level = 1'b1;
        run(pick(1, 5));
        // sequential blocks between the trained ones
        if (phase == 5) repair_none(RegionBase + 64'h13a);
      end
    endtask

    task test_stall_repair();
      va_t loop_start;
      va_t targets[] = '{
          RegionBase + 64'h106,
          RegionBase + 64'h21c,
          RegionBase + 64'h340,
          RegionBase + 64'h47e,
          RegionBase + 64'h90,
          RegionBase + 64'h5e
      };
      int lead;
      int trail;

      do_reset(2);
      ready_level = 1'b1;
      train_loop(loop_start);
      repair_none(loop_start);
      run(10);

      for (int i = 0; i < 120; i++) begin
        lead = pick(0, 6);
        trail = pick(0, 6);
        ready_level = 1'b0;
        run(lead);
        // stalled repair, sometimes with training, sometimes naming no entry
        case (i % 3)
          0: repair_none(targets[pick(0, 5)]);
          1:
          repair_train(make_block(targets[4], 6, 1'b1, `LFE_XFER_JAL, targets[pick(0, 5)]),
                       targets[pick(0, 5)], random_even_ptr());
          default: repair_at(targets[pick(0, 5)], random_even_ptr(), count_t'(pick(0, 1)),
                             pairs_t'($urandom));
        endcase
        run(trail);
        ready_level = 1'b1;
        run(pick(0, 8));
      end
    endtask

    task test_history();
      va_t loop_start;
      hptr_t ptr;
      hptr_t expected;
      logic [RingBits-1:0] ring;
      block_t b;
      hptr_t previous;
      int taken_writes;

      do_reset(3);
      ready_level = 1'b1;
      peek_history(ptr, ring);
      require(ptr == 0 && ring == '0, "history after reset", $sformatf(
              "pointer %0d, ring %0s", ptr, ring == '0 ? "zero" : "not zero"));

      // a loop of taken exits wraps the ring
      train_loop(loop_start);
      repair_none(loop_start);
      taken_writes = 0;
      for (int i = 0; i < 700; i++) begin
        previous = last_write.hptr;
        tick();
        if (wrote) begin
          if (taken_writes > 0 && last_write.hptr != previous + hptr_t'(2))
            fail("history step", $sformatf("hist_ptr %0d after %0d", last_write.hptr, previous));
          require(last_write.count == 2'd1 && last_write.pairs[1:0] == history_bits(
                  end_address(last_write.start, last_write.end_hoff), last_write.next),
                  "history hash", describe(last_write));
          taken_writes++;
        end
      end
      ready_level = 1'b0;
      run(3);
      peek_history(ptr, ring);
      foreach (recent[i]) begin
        if (i + 2 < recent.size()) begin
          require(
              ring[recent[i].hptr] == recent[i].pairs[0] &&
                ring[recent[i].hptr+1'b1] == recent[i].pairs[1],
              "history ring bits", $sformatf(
              "ring at %0d holds %b%b for %s",
              recent[i].hptr,
              ring[recent[i].hptr+1'b1],
              ring[recent[i].hptr],
              describe(
                  recent[i]
              )
              ));
        end
      end

      // a repair restores the named pointer and pushes its pairs
      b = recent[recent.size()-10];
      repair_at(RegionBase + 64'h90, b.hptr, 2'd1, 6'b000010);
      peek_history(ptr, ring);
      require(ptr == b.hptr + 2 && ring[b.hptr] == 1'b0 && ring[b.hptr+1'b1] == 1'b1,
              "repair with one pair", $sformatf("pointer %0d for %0d", ptr, b.hptr));
      ready_level = 1'b1;
      run(5);

      // three pairs in one repair, across the ring end, first pair first
      repair_at(loop_start, 10'd1020, 2'd3, 6'b100111);
      peek_history(ptr, ring);
      require(ptr == 2 && ring[1020] && ring[1021] && ring[1022] && !ring[1023] && !ring[0] &&
                ring[1], "three pairs at the ring end", $sformatf("pointer %0d", ptr));
      run(20);

      repair_at(loop_start, 10'd300, 2'd0, '0);
      peek_history(ptr, ring);
      require(ptr == 300, "repair without pairs", $sformatf("pointer %0d", ptr));
      run(20);

      // a repair naming no entry takes the FTQ's snapshot when it gives one
      drive_none(loop_start);
      drive.rep_snap_valid = 1'b1;
      drive.rep_hist_ptr   = 10'd400;
      drive.rep_blk        = current_snapshot(random_bits(), 10'd400);
      tick();
      peek_history(ptr, ring);
      require(ptr == 400, "no-entry repair with a snapshot", $sformatf("pointer %0d", ptr));
      run(30);

      // without one it takes the start of the block in P1
      ready_level = 1'b0;
      run(4);
      require(model.p1_valid, "stimulus", "no block held in P1");
      expected = model.p1.hptr;
      repair_none(loop_start);
      peek_history(ptr, ring);
      require(ptr == expected, "no-entry repair from the block in P1", $sformatf(
              "pointer %0d, block in P1 starts at %0d", ptr, expected));
      ready_level = 1'b1;

      // or keeps the current state when P1 is empty, as in the cycle after a repair
      expected = model.ptr;
      repair_none(loop_start);
      peek_history(ptr, ring);
      require(ptr == expected, "no-entry repair with P1 empty", $sformatf(
              "pointer %0d, expected %0d", ptr, expected));
      run(10);

      // reset clears the history
      do_reset(1);
      ready_level = 1'b1;
      repair_none(loop_start);
      peek_history(ptr, ring);
      require(ptr == 0, "no-entry repair after reset", $sformatf("pointer %0d", ptr));
      run(10);

      // random restores and commits, checked against the model
      for (int i = 0; i < 400; i++) begin
        if (chance(30)) commit_random();
        if (chance(15)) begin
          if (chance(40)) begin
            drive_none(chance(50) ? loop_start : RegionBase + va_t'(2 * pick(0, 255)));
            if (chance(50)) begin
              drive.rep_snap_valid = 1'b1;
              drive.rep_hist_ptr   = random_even_ptr();
              drive.rep_blk        = current_snapshot(random_bits(), drive.rep_hist_ptr);
            end
          end else begin
            drive.rep_valid      = 1'b1;
            drive.rep_snap_valid = 1'b1;
            drive.rep_target     = chance(50) ? loop_start : RegionBase + va_t'(2 * pick(0, 255));
            drive.rep_hist_ptr   = random_even_ptr();
            drive.rep_blk        = current_snapshot(random_bits(), drive.rep_hist_ptr);
            drive.rep_hist_cnt   = count_t'(pick(0, 3));
          end
        end
        tick();
      end
    endtask

    // A call block, the callee's return and the block after the call, in a loop; then a
    // chain of calls deeper than the stack and the returns that unwind it.
    task test_returns();
      va_t caller = RegionBase + 64'h3006;
      va_t callee = RegionBase + 64'h5010;
      va_t after = end_address(caller, 8);
      va_t chain[48];

      do_reset(2);
      ready_level = 1'b1;
      repair_none(RegionBase);
      train(make_block(caller, 8, 1'b1, `LFE_XFER_CALL, callee));
      train(make_block(callee, 12, 1'b1, `LFE_XFER_RET, RegionBase + 64'h7770));
      train(make_block(after, 14, 1'b1, `LFE_XFER_JAL, caller));
      repair_none(caller);
      run(300);

      // 48 nested calls and 48 returns
      for (int i = 0; i < 48; i++) chain[i] = RegionBase + 64'h10_0000 + va_t'(i * 64);
      for (int i = 0; i < 47; i++) begin
        train(make_block(chain[i], 2, 1'b1, `LFE_XFER_CALL, chain[i+1]));
      end
      train(make_block(chain[47], 6, 1'b1, `LFE_XFER_RET, RegionBase));
      for (int i = 0; i < 47; i++) begin
        train(make_block(end_address(chain[i], 2), 4, 1'b1, `LFE_XFER_RET, RegionBase));
      end
      for (int phase = 0; phase < 6; phase++) begin
        repair_none(chain[0]);
        ready_level = phase % 2 == 0;
        for (int i = 0; i < 150; i++) begin
          if (phase % 2 != 0) ready_level = chance(60);
          tick();
        end
      end
      ready_level = 1'b1;
      run(20);
    endtask

    // Trace selections: override of the sequential block, the micro-BTB taught the trace
    // block with three pairs, suppression for one block, and jalr exits.
    task test_trace();
      va_t s = RegionBase + 64'h1006;
      va_t r = RegionBase + 64'h1806;
      trace_t line = '{default: '0};
      int unsigned overrides;

      do_reset(2);
      ready_level = 1'b1;
      build_pool();
      trace_lines.delete();
      line.hit = 1'b1;
      line.len = 4'd6;
      line.way = 3'd3;
      line.set = 6'd17;
      line.path = 4'b0101;
      line.xrec = {
        make_record(5, `LFE_XFER_JAL, 1'b1, 2'b11),
        make_record(3, `LFE_XFER_COND, 1'b1, 2'b10),
        make_record(1, `LFE_XFER_JAL, 1'b1, 2'b01)
      };
      line.exit_kind = `LFE_XFER_JAL;
      line.exit_taken = 1'b1;
      line.exit_next = s;
      line.exit_fall = s + 40;
      line.exit_end = 4'h5;
      trace_lines[s] = line;
      repair_none(s);
      run(60);
      require(model.overrides == 1, "trace override", $sformatf(
              "%0d overrides, expected one for the first visit", model.overrides));

      // suppressed for one block: the micro-BTB's trace entry gives way to a window block
      overrides = model.overrides;
      drive_none(s);
      drive.rep_tc_suppress = 1'b1;
      tick();
      run(60);
      repair_none(s);
      run(20);
      require(model.overrides == overrides + 2, "suppressed trace", $sformatf(
              "%0d overrides after the suppressed block and the next visit, expected 2",
              model.overrides - overrides));

      // a return exit takes the top at the block start, an indirect jump the ITT or P0's guess
      line.xrec = {make_record(7, `LFE_XFER_RET, 1'b1, 2'b00), 24'b0};
      line.len = 4'd8;
      line.exit_kind = `LFE_XFER_RET;
      line.exit_end = 4'h9;
      trace_lines[r] = line;
      repair_none(r);
      run(20);
      line.exit_kind = `LFE_XFER_JALR;
      line.xrec = {make_record(7, `LFE_XFER_JALR, 1'b1, 2'b00), 24'b0};
      trace_lines[r] = line;
      repair_none(r);
      run(20);
      line.exit_kind = `LFE_XFER_CALL;
      line.xrec = {make_record(7, `LFE_XFER_CALL, 1'b1, 2'b00), 24'b0};
      line.exit_next = s;
      trace_lines[r] = line;
      repair_none(r);
      run(40);
      // an override while the FTQ is full
      trace_lines[s].exit_next = r;
      ready_level = 1'b0;
      repair_none(s);
      run(6);
      ready_level = 1'b1;
      run(40);
    endtask

    // RANDOM TRAFFIC
    function void build_pool();
      pool.delete();
      profile_end.delete();
      profile_kind.delete();
      trace_lines.delete();
      for (int i = 0; i < PoolSize; i++) begin
        va_t window = RegionBase + va_t'(32 * pick(0, RegionWindows - 1));
        int  offset;
        case (i % 8)
          0: offset = 0;
          1: offset = 15;
          2: offset = 14;
          default: offset = pick(0, 15);
        endcase
        pool.push_back(window + va_t'(2 * offset));
      end
      foreach (pool[i]) begin
        if (chance(30)) trace_lines[pool[i]] = random_trace(pool[i]);
      end
    endfunction

    function va_t pool_pick();
      return pool[pick(0, pool.size()-1)];
    endfunction

    function kind_t random_kind();
      int roll = pick(0, 99);
      if (roll < 50) return `LFE_XFER_COND;
      if (roll < 60) return `LFE_XFER_JAL;
      if (roll < 68) return `LFE_XFER_CALL;
      if (roll < 76) return `LFE_XFER_JALR;
      if (roll < 82) return `LFE_XFER_ICALL;
      if (roll < 90) return `LFE_XFER_RET;
      if (roll < 94) return `LFE_XFER_CORET;
      return `LFE_XFER_NONE;
    endfunction

    function va_t random_target(va_t start, int end_hoff);
      int roll = pick(0, 99);
      if (roll < 70) return pool_pick();
      if (roll < 78) return start;
      if (roll < 86) return end_address(start, hoff_t'(end_hoff));
      if (roll < 94) return RegionBase + va_t'(2 * pick(0, 16 * RegionWindows - 1));
      return FarBase + va_t'(2 * pick(0, 1023));
    endfunction

    // A corrected exit for a start. Most starts keep their end and kind, so that counters move.
    function block_t corrected_block(va_t start);
      int offset = int'(start[`LFE_WIN_OFF_W-1:1]);
      int end_hoff;
      kind_t kind;
      logic taken;

      if (profile_end.exists(start) && chance(75)) begin
        end_hoff = int'(profile_end[start]);
        kind     = profile_kind[start];
      end else begin
        end_hoff            = chance(12) ? 17 : pick(offset + 1, 16);
        kind                = random_kind();
        profile_end[start]  = hoff_t'(end_hoff);
        profile_kind[start] = kind;
      end
      if (chance(4)) end_hoff = pick(0, offset);

      if (kind == `LFE_XFER_COND) taken = chance(55);
      else taken = kind != `LFE_XFER_NONE;
      return make_block(
          start,
          end_hoff,
          taken,
          kind,
          taken ? random_target(
              start, end_hoff
          ) : end_address(
              start, hoff_t'(end_hoff))
      );
    endfunction

    function void choose_stall_mode();
      if (stall_cycles > 0) begin
        stall_cycles--;
        return;
      end
      stall_mode   = stall_mode_e'(pick(0, 4));
      stall_cycles = pick(100, 1200);
      count_event($sformatf("stall mode %s", stall_mode.name()));
    endfunction

    function logic stall_now();
      case (stall_mode)
        StallLight: return chance(10);
        StallHeavy: return chance(60);
        StallBursts: begin
          if (burst_left > 0) begin
            burst_left--;
            return 1'b1;
          end
          if (chance(5)) burst_left = pick(1, 40);
          return 1'b0;
        end
        default: return 1'b0;
      endcase
    endfunction

    // Keeps the FTQ copy from the named entry on, and sets the named entry's exit.
    function void truncate_copy(int index, blk_t raw, va_t fall, logic remove);
      while (ftq.size() > index + 1) void'(ftq.pop_back());
      if (remove) begin
        void'(ftq.pop_back());
      end else begin
        ftq[index].raw  = raw;
        ftq[index].fall = fall;
      end
    endfunction

    // A repair of a trace entry at a slot: the pairs of the taken records before the slot,
    // then the redirecting transfer's when it is kept taken.
    function void trace_repair(int index);
      blk_t raw = ftq[index].raw;
      block_t entry = unpack(raw);
      int slot = pick(0, int'(entry.tlen) - 1);
      int roll = pick(0, 99);
      va_t pc = random_va() & ~va_t'(1);
      va_t end_addr = pc + (chance(50) ? 2 : 4);
      block_t fixed = entry;
      count_t count = '0;
      pairs_t pairs = '0;

      for (int r = 0; r < Records; r++) begin
        if (rec_valid(entry.xrec, r) && rec_taken(entry.xrec, r) &&
            int'(entry.xrec[r*`LFE_XREC_W+`LFE_XREC_POS_LSB+:`LFE_XREC_POS_W]) < slot &&
            count != 2'd3) begin
          pairs[2*count+:2] = rec_hbits(entry.xrec, r);
          count++;
        end
      end
      if (roll < 60) begin
        fixed.kind  = random_kind();
        fixed.taken = fixed.kind == `LFE_XFER_COND ? chance(50) : fixed.kind != `LFE_XFER_NONE;
        fixed.next  = fixed.taken ? pool_pick() : end_addr;
        if (fixed.taken && count != 2'd3) begin
          pairs[2*count+:2] = history_bits(end_addr, fixed.next);
          count++;
        end
        drive.rep_ras_op   = fixed.taken ? ras_action(fixed.kind) : RasNone;
        drive.rep_ras_addr = end_addr;
        count_event("trace branch repair");
      end else begin
        fixed.kind  = `LFE_XFER_NONE;
        fixed.taken = 1'b0;
        fixed.next  = pool_pick();
        count_event("trace cut repair");
      end
      fixed.count          = count;
      fixed.pairs          = pairs;
      drive.rep_hist_cnt   = count;
      drive.rep_hist_bits  = pairs;
      drive.rep_blk        = pack(fixed, raw);
      drive.rep_target     = fixed.next;
      drive.rep_train      = chance(50);
      truncate_copy(index, pack(fixed, raw), end_addr, roll >= 80 && slot == 0);
    endfunction

    // A repair naming an entry of the FTQ copy, shaped like one of the FTQ's redirect kinds.
    function void named_repair();
      int index = pick(0, ftq.size() - 1);
      blk_t raw = ftq[index].raw;
      block_t entry = unpack(raw);
      block_t fixed;
      va_t window = window_of(entry.start);
      int roll = pick(0, 99);
      int offset = int'(entry.start[`LFE_WIN_OFF_W-1:1]);
      int point;

      drive.rep_valid      = 1'b1;
      drive.rep_none       = 1'b0;
      drive.rep_snap_valid = 1'b1;
      drive.rep_hist_ptr   = entry.hptr;
      drive.rep_ras        = ftq[index].ras;
      drive.rep_hist_cnt   = '0;
      drive.rep_tc_suppress = chance(5);

      if (entry.trace) begin
        trace_repair(index);
        return;
      end

      if (roll < 60) begin
        // Branch or decode redirect, with the exit's return-stack action
        fixed               = corrected_block(entry.start);
        fixed.hptr          = entry.hptr;
        drive.rep_train     = chance(92);
        drive.rep_blk       = pack(fixed, raw);
        drive.rep_target    = fixed.next;
        drive.rep_hist_cnt  = fixed.count;
        drive.rep_hist_bits = fixed.pairs;
        drive.rep_ras_op    = fixed.taken ? ras_action(fixed.kind) : RasNone;
        drive.rep_ras_addr  = end_address(entry.start, fixed.end_hoff);
        truncate_copy(index, pack(fixed, raw), end_address(entry.start, fixed.end_hoff), 1'b0);
        count_event("branch repair");
      end else if (roll < 75) begin
        // After
        point = pick(offset + 1, 16);
        fixed =
            make_block(entry.start, point, 1'b0, `LFE_XFER_NONE, random_target(entry.start, point));
        fixed.hptr = entry.hptr;
        drive.rep_blk = pack(fixed, raw);
        drive.rep_target = fixed.next;
        truncate_copy(index, pack(fixed, raw), end_address(entry.start, hoff_t'(point)), 1'b0);
        count_event("after repair");
      end else if (roll < 90) begin
        // At, at slot 0 when the point is the start
        point = chance(30) ? offset : pick(offset, 15);
        fixed = make_block(entry.start, point, 1'b0, `LFE_XFER_NONE, window + va_t'(2 * point));
        fixed.hptr = entry.hptr;
        drive.rep_blk = pack(fixed, raw);
        drive.rep_target = fixed.next;
        truncate_copy(index, pack(fixed, raw), fixed.next, point == offset);
        count_event("at repair");
      end else begin
        // decode At on a straddling instruction, trained as a fall-through of end 17
        fixed =
            make_block(entry.start, int'(`LFE_HOFF_STRADDLE), 1'b0, `LFE_XFER_NONE, window + 34);
        fixed.hptr = entry.hptr;
        drive.rep_train = 1'b1;
        drive.rep_blk = pack(fixed, raw);
        drive.rep_target = window + 30;
        fixed = make_block(entry.start, 15, 1'b0, `LFE_XFER_NONE, window + 30);
        fixed.hptr = entry.hptr;
        truncate_copy(index, pack(fixed, raw), window + 34, offset == 15);
        count_event("decode at repair");
      end
    endfunction

    // A trained block whose start need not be in the FTQ. It empties the FTQ copy, so its
    // return stack is the committed one, and the checkpoint is read once the cycle's commit
    // is applied.
    function void loose_repair();
      block_t fixed = corrected_block(pool_pick());
      drive.rep_valid      = 1'b1;
      drive.rep_none       = 1'b0;
      drive.rep_snap_valid = 1'b1;
      drive.rep_train      = 1'b1;
      drive.rep_hist_ptr   = random_even_ptr();
      drive.rep_blk        = current_snapshot(pack(fixed, random_bits()), drive.rep_hist_ptr);
      use_current_ras      = 1'b0;
      drive.rep_ras_committed = 1'b1;
      loose_from_ftq       = ftq.size() != 0;
      drive.rep_oldest_ftq = loose_from_ftq;
      if (loose_from_ftq) begin
        loose_ckpt    = ftq[0].raw[`LFE_BLK_RAS_LSB+:`LFE_RAS_CKPT_W];
        drive.rep_ras = ftq[0].ras;
      end
      drive.rep_hist_cnt   = count_t'(pick(0, 1));
      drive.rep_target     = chance(60) ? fixed.next : pool_pick();
      ftq.delete();
      count_event("loose repair");
    endfunction

    // The snapshot is the oldest entry left after a commit in the same cycle, as the FTQ reads
    // it after its commit pointer has moved.
    function void none_repair();
      if (!drive.trn_valid && ftq.size() > 0 && chance(40)) commit_oldest();
      drive_none(pool_pick());
      ftq.delete();
      count_event("no-entry repair");
      if (drive.trn_valid) count_event("no-entry repair with commit");
    endfunction

    task random_cycle(int repair_per_mille);
      choose_stall_mode();
      if (ftq.size() > 0 && chance(stall_mode == StallFill ? 4 : 35)) commit_oldest();
      ready_level = ftq.size() < FtqDepth && !stall_now();
      if (!ready_level) count_event("stall");
      if (chance(1)) begin
        va_t start = pool_pick();
        if (chance(30)) trace_lines.delete(start);
        else trace_lines[start] = random_trace(start);
      end
      if ($urandom_range(999, 0) < repair_per_mille) begin
        int roll = pick(0, 99);
        if (roll < 60 && ftq.size() > 0) named_repair();
        else if (roll < 80) none_repair();
        else loose_repair();
      end
      tick();
      if (wrote) ftq.push_back('{last_write_raw, last_write.fall, last_ras});
    endtask

    task start_random();
      build_pool();
      stall_cycles = 0;
      burst_left   = 0;
      ready_level  = 1'b1;
      do_reset(pick(1, 4));
      repair_none(pool_pick());
    endtask

    task test_random();
      start_random();
      while (cycle < longint'(run_cycles)) random_cycle(pick(20, 160));
    endtask

    task test_reset_traffic();
      start_random();
      for (int round = 0; round < 12; round++) begin
        repeat (pick(200, 1500)) random_cycle(60);
        ready_level = chance(50);
        do_reset(pick(1, 4));
        if (round % 3 == 2) begin
          // idle after reset, then the first repair
          ready_level = 1'b1;
          run(pick(1, 20));
        end else begin
          count_event("repair in the first cycle after reset");
        end
        ready_level = chance(80);
        repair_none(pool_pick());
      end
    endtask

    // MAIN
    task run_test();
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 40000;
      if (!$value$plusargs("test=%s", test_name)) test_name = "random";
      if (!$value$plusargs("limit=%d", cycle_limit)) cycle_limit = 400000;
      trace = $test$plusargs("trace");
      void'($urandom(seed));

      cycle = 0;
      errors = 0;
      in_reset = 1'b0;
      chain_valid = 1'b0;
      ready_level = 1'b0;
      last_write = make_block('0, 0, 1'b0, `LFE_XFER_NONE, '0);
      drive.rst_n = 1'b0;
      drive.ready = 1'b0;
      idle_inputs();

      case (test_name)
        "reset_start": test_reset_start();
        "sequential": test_sequential();
        "taken_stream": test_taken_stream();
        "counter": test_counter();
        "rewrite": test_rewrite();
        "straddle": test_straddle();
        "repaired": test_repaired();
        "replacement": test_replacement();
        "bad_end": test_bad_end();
        "tag": test_tag();
        "stall": test_stall();
        "stall_repair": test_stall_repair();
        "history": test_history();
        "returns": test_returns();
        "trace": test_trace();
        "reset_traffic": test_reset_traffic();
        "random": test_random();
        default: begin
          $display("TEST FAILED npc: unknown test %s", test_name);
          $fatal(1, "lfe_npc_tb unknown test");
        end
      endcase
      run(10);
      check_reached();
      finish();
    endtask

    function new();
      model = new();
    endfunction

  endclass

endpackage

module lfe_npc_tb;
  import lfe_npc_model_pkg::*;
  import lfe_npc_test_pkg::*;

  lfe_npc_env                                env;

  // DUT PORTS
  logic                                      clk = 1'b0;
  logic                                      rst_n = 1'b0;
  logic                                      rep_valid = 1'b0;
  logic                                      rep_none;
  logic                                      rep_snap_valid;
  logic       [               `LFE_VA_W-1:0] rep_target;
  logic                                      rep_train;
  logic       [              `LFE_BLK_W-1:0] rep_blk;
  logic       [        `LFE_GHIST_PTR_W-1:0] rep_hist_ptr;
  logic       [         `LFE_BLK_HCNT_W-1:0] rep_hist_cnt;
  logic       [        `LFE_BLK_HBITS_W-1:0] rep_hist_bits;
  logic       [                         1:0] rep_ras_op;
  logic       [               `LFE_VA_W-1:0] rep_ras_addr;
  logic                                      rep_tc_suppress;
  logic                                      ftq_wr_valid;
  logic                                      ftq_wr_ready = 1'b0;
  logic       [              `LFE_BLK_W-1:0] ftq_wr_blk;
  logic       [               `LFE_VA_W-1:0] ftq_wr_fall;
  logic                                      trn_valid = 1'b0;
  logic       [              `LFE_BLK_W-1:0] trn_blk;
  logic       [               `LFE_VA_W-1:0] trn_fall;
  logic                                      tc_lk_valid;
  logic                                      tc_lk_prio;
  logic       [               `LFE_VA_W-1:0] tc_lk_pc;
  logic                                      tc_lk_ready;
  logic                                      tc_adv;
  logic       [         `LFE_TAGE_SLOTS-1:0] tc_pred;
  trace_t                                    tc;
  logic                                      override_event;
  logic                                      ftq_wr2_valid;
  logic       [              `LFE_BLK_W-1:0] ftq_wr2_blk;
  logic       [               `LFE_VA_W-1:0] ftq_wr2_fall;
  logic                                      tc_lkb_valid;
  logic       [               `LFE_VA_W-1:0] tc_lkb_pc;
  logic                                      tc_advb;
  logic       [         `LFE_TAGE_SLOTS-1:0] tc_p1b_pred;
  logic                                      pair_event;
  logic                                      p1b_override_event;
  logic                                      lk_conflict_event;

  always #5 clk = ~clk;

  lfe_npc u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .pair_disable   (1'b1),
      .rep_valid      (rep_valid),
      .rep_none       (rep_none),
      .rep_snap_valid (rep_snap_valid),
      .rep_target     (rep_target),
      .rep_train      (rep_train),
      .rep_blk        (rep_blk),
      .rep_hist_ptr   (rep_hist_ptr),
      .rep_hist_cnt   (rep_hist_cnt),
      .rep_hist_bits  (rep_hist_bits),
      .rep_ras_op     (rep_ras_op),
      .rep_ras_addr   (rep_ras_addr),
      .rep_tc_suppress(rep_tc_suppress),
      .ftq_wr_valid   (ftq_wr_valid),
      .ftq_wr_ready   (ftq_wr_ready),
      .ftq_wr_blk     (ftq_wr_blk),
      .ftq_wr_fall    (ftq_wr_fall),
      .ftq_wr2_valid  (ftq_wr2_valid),
      .ftq_wr2_ready  (1'b0),
      .ftq_wr2_blk    (ftq_wr2_blk),
      .ftq_wr2_fall   (ftq_wr2_fall),
      .trn_valid      (trn_valid),
      .trn_blk        (trn_blk),
      .trn_fall       (trn_fall),
      .trn2_valid     (1'b0),
      .trn2_blk       ('0),
      .trn2_fall      ('0),
      .tc_lk_valid    (tc_lk_valid),
      .tc_lk_prio     (tc_lk_prio),
      .tc_lk_pc       (tc_lk_pc),
      .tc_lk_ready    (tc_lk_ready),
      .tc_adv         (tc_adv),
      .tc_pred        (tc_pred),
      .tc_hit         (tc.hit),
      .tc_partial     (tc.partial),
      .tc_way         (tc.way),
      .tc_set         (tc.set),
      .tc_len         (tc.len),
      .tc_path        (tc.path),
      .tc_xrec        (tc.xrec),
      .tc_xret        ('0),
      .tc_exit_kind   (tc.exit_kind),
      .tc_exit_taken  (tc.exit_taken),
      .tc_exit_next   (tc.exit_next),
      .tc_exit_fall   (tc.exit_fall),
      .tc_exit_end    (tc.exit_end),
      .tc_lkb_valid   (tc_lkb_valid),
      .tc_lkb_pc      (tc_lkb_pc),
      .tc_advb        (tc_advb),
      .tc_p1b_pred    (tc_p1b_pred),
      .tc_p1b_hit     (1'b0),
      .tc_p1b_partial (1'b0),
      .tc_p1b_way     ('0),
      .tc_p1b_set     ('0),
      .tc_p1b_len     ('0),
      .tc_p1b_path    ('0),
      .tc_p1b_xrec    ('0),
      .tc_p1b_xret    ('0),
      .tc_p1b_exit_kind('0),
      .tc_p1b_exit_taken(1'b0),
      .tc_p1b_exit_next('0),
      .tc_p1b_exit_fall('0),
      .tc_p1b_exit_end('0),
      .override_event (override_event),
      .pair_event     (pair_event),
      .p1b_override_event(p1b_override_event),
      .lk_conflict_event(lk_conflict_event)
  );

  // The model predicts one block per cycle, so the unit runs with pairs off here. Pairs are
  // checked by the predictor testbench and the top-level runs.
  a_no_pair :
  assert property (@(posedge clk) disable iff (!rst_n) !tc_lkb_valid && !ftq_wr2_valid && !pair_event)
  else $error("npc: a pair was issued with pairs off");

  // The trace cache's lookup port is always ready here, so lookups wait only for the
  // predictor units, whose readiness the model takes as it comes.
  assign tc_lk_ready = 1'b1;

  // CYCLE
  always begin
    @(negedge clk);
    env.dut_ras_ckpt = u_dut.ras_ckpt;
    env.dut_p1_ckpt  = u_dut.p1_ras_ckpt_reg;
    env.dut_p1_valid = u_dut.p1_valid_reg;
    env.begin_cycle();
    rst_n           = env.drive.rst_n;
    rep_valid       = env.drive.rep_valid;
    rep_none        = env.drive.rep_none;
    rep_snap_valid  = env.drive.rep_snap_valid;
    rep_target      = env.drive.rep_target;
    rep_train       = env.drive.rep_train;
    rep_blk         = env.drive.rep_blk;
    rep_hist_ptr    = env.drive.rep_hist_ptr;
    rep_hist_cnt    = env.drive.rep_hist_cnt;
    rep_hist_bits   = env.drive.rep_hist_bits;
    rep_ras_op      = env.drive.rep_ras_op;
    rep_ras_addr    = env.drive.rep_ras_addr;
    rep_tc_suppress = env.drive.rep_tc_suppress;
    ftq_wr_ready    = env.drive.ready;
    trn_valid       = env.drive.trn_valid;
    trn_blk         = env.drive.trn_blk;
    trn_fall        = env.drive.trn_fall;
    tc              = env.drive.trace;
    #1;
    env.drive.lk_ready   = u_dut.lk_ready_all;
    env.drive.itt_hit    = u_dut.itt_hit;
    env.drive.itt_target = u_dut.itt_target;
    env.drive.btb_hit    = u_dut.btb_hit;
    env.drive.btb_valid  = u_dut.btb_valid;
    env.drive.btb_end    = u_dut.btb_end;
    env.drive.btb_kind   = u_dut.btb_kind;
    env.drive.btb_target_ok = u_dut.btb_target_ok;
    env.drive.btb_target = u_dut.btb_target;
    env.drive.tage_pred  = u_dut.tage_pred;
    env.obs_valid        = ftq_wr_valid;
    env.obs_blk          = ftq_wr_blk;
    env.obs_fall         = ftq_wr_fall;
    env.obs_lk_valid     = tc_lk_valid;
    env.obs_lk_prio      = tc_lk_prio;
    env.obs_lk_pc        = tc_lk_pc;
    env.obs_adv          = tc_adv;
    env.obs_override     = override_event;
    env.obs_tc_pred      = tc_pred;
    env.obs_tage_pred    = u_dut.tage_pred;
    env.obs_ptr          = u_dut.ghist_ptr_reg;
    env.obs_ring         = u_dut.ghist_ring_reg;
    env.obs_fold         = u_dut.u_hist.fold_reg;
    env.obs_ras_top      = u_dut.u_ras.top_addr;
    env.obs_ras_depth    = int'(u_dut.u_ras.top_depth);
    env.end_cycle();
  end

  always begin
    @(posedge clk);
    #1;
    env.edge_ptr  = u_dut.ghist_ptr_reg;
    env.edge_ring = u_dut.ghist_ring_reg;
    ->env.edge_done;
  end

  // MAIN
  initial begin
    env = new();
    env.run_test();
  end

endmodule
