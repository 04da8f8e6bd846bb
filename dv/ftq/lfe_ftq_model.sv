`include "lfe_defs.vh"

package lfe_ftq_model_pkg;

  localparam int Depth = `LFE_FTQ_DEPTH;
  localparam longint unsigned DepthSeq = longint'(Depth);

  typedef logic [`LFE_BLK_W-1:0] blk_t;
  typedef logic [`LFE_VA_W-1:0] va_t;

  typedef struct {
    logic rst_n;
    logic redirect_valid;
    logic [`LFE_RDR_KIND_W-1:0] redirect_kind;
    logic redirect_ftq_valid;
    logic [`LFE_FTQ_IDX_W-1:0] redirect_ftq_idx;
    logic [`LFE_SLOT_W-1:0] redirect_slot;
    va_t redirect_pc;
    logic redirect_rvc;
    logic [`LFE_XFER_W-1:0] redirect_xfer;
    logic redirect_taken;
    va_t redirect_target;
    logic commit_valid;
    logic [`LFE_FTQ_IDX_W-1:0] commit_ftq_idx;
    logic commit_second;
    logic bpu_wr_valid;
    blk_t bpu_wr_blk;
    logic bpu_wr2_valid;
    blk_t bpu_wr2_blk;
    va_t bpu_wr2_fall;
    logic fetch_ready;
    logic fetch2_ready;
    logic pf_ready;
    logic dec_valid;
    logic [`LFE_FTQ_IDX_W-1:0] dec_idx;
    logic [`LFE_SLOT_W-1:0] dec_slot;
    logic dec_at;
    va_t dec_pc;
    va_t dec_target;
    logic [`LFE_HOFF_W-1:0] dec_end_hoff;
    logic dec_taken;
    logic [`LFE_XFER_W-1:0] dec_kind;
    va_t bpu_wr_fall;
    logic bpu_wr_take;
    logic trc_valid;
    logic [`LFE_FTQ_IDX_W-1:0] trc_idx;
    logic [`LFE_TC_LINES-1:0] tc_chg;
  } inputs_t;

  // Expected outputs of one cycle. The rep_* fields past rep_valid and rep_none are compared
  // only where the matching check bit is set.
  typedef struct {
    logic bpu_wr_ready;
    logic bpu_wr2_ready;
    logic fetch_check;
    logic fetch_valid;
    logic [`LFE_FTQ_IDX_W-1:0] fetch_idx;
    blk_t fetch_blk;
    logic fetch2_valid;
    logic [`LFE_FTQ_IDX_W-1:0] fetch2_idx;
    blk_t fetch2_blk;
    logic rep_valid;
    logic rep_none;
    va_t rep_target;
    logic rep_entry;  // rep_hist_cnt, rep_hist_bits, rep_train and the point are defined
    logic rep_snap_valid;
    logic [`LFE_GHIST_PTR_W-1:0] rep_hist_ptr;  // with the snapshot, when rep_snap_valid
    blk_t rep_snap_blk;
    logic [`LFE_BLK_HCNT_W-1:0] rep_hist_cnt;
    logic [`LFE_BLK_HBITS_W-1:0] rep_hist_bits;
    logic [1:0] rep_ras_op;
    va_t rep_ras_addr;
    logic rep_tc_suppress;
    logic [`LFE_FTQ_IDX_W-1:0] rep_idx;
    logic [`LFE_SLOT_W-1:0] rep_slot;
    logic rep_at;
    logic rep_train;
    logic rep_window;  // the named entry is a window block, so rep_blk is compared
    blk_t rep_blk;
    logic rep_from_decode;
    logic rep_from_trace;
  } expect_t;

  typedef struct {
    longint unsigned cycle;
    logic [`LFE_FTQ_IDX_W-1:0] idx;
    blk_t blk;
    va_t fall;
    string corrected_by;  // empty for an entry as the BPU wrote it
    string redirected;  // a redirect at the port or in repair names it in the commit cycle
    longint unsigned seq;
  } training_t;

  // return-stack actions
  localparam logic [1:0] RasNone = 2'd0;
  localparam logic [1:0] RasPush = 2'd1;
  localparam logic [1:0] RasPop = 2'd2;
  localparam logic [1:0] RasPopPush = 2'd3;

  // Position of a block count in the queue.
  function automatic int pos(longint unsigned seq);
    return int'(seq % DepthSeq);
  endfunction

  // BLOCK FIELDS
  function automatic va_t blk_start(blk_t blk);
    return blk[`LFE_BLK_START_LSB+:`LFE_VA_W];
  endfunction

  function automatic va_t blk_next(blk_t blk);
    return blk[`LFE_BLK_NEXT_LSB+:`LFE_VA_W];
  endfunction

  function automatic logic [`LFE_HOFF_W-1:0] blk_end(blk_t blk);
    return blk[`LFE_BLK_END_LSB+:`LFE_HOFF_W];
  endfunction

  function automatic logic blk_taken(blk_t blk);
    return blk[`LFE_BLK_TAKEN_BIT];
  endfunction

  function automatic logic [`LFE_XFER_W-1:0] blk_kind(blk_t blk);
    return blk[`LFE_BLK_KIND_LSB+:`LFE_XFER_W];
  endfunction

  function automatic logic [`LFE_GHIST_PTR_W-1:0] blk_hptr(blk_t blk);
    return blk[`LFE_BLK_HPTR_LSB+:`LFE_GHIST_PTR_W];
  endfunction

  function automatic logic blk_trace(blk_t blk);
    return blk[`LFE_BLK_TRACE_BIT];
  endfunction

  function automatic int blk_tlen(blk_t blk);
    return int'(blk[`LFE_BLK_TLEN_LSB+:`LFE_TC_LEN_W]);
  endfunction

  function automatic logic [`LFE_XREC_W-1:0] blk_xrec(blk_t blk, int r);
    return blk[`LFE_BLK_XREC_LSB+r*`LFE_XREC_W+:`LFE_XREC_W];
  endfunction

  function automatic int xrec_pos(logic [`LFE_XREC_W-1:0] rec);
    return int'(rec[`LFE_XREC_POS_LSB+:`LFE_XREC_POS_W]);
  endfunction

  function automatic logic [1:0] ras_action(logic [`LFE_XFER_W-1:0] kind);
    case (kind)
      `LFE_XFER_CALL, `LFE_XFER_ICALL: return RasPush;
      `LFE_XFER_RET: return RasPop;
      `LFE_XFER_CORET: return RasPopPush;
      default: return RasNone;
    endcase
  endfunction

  // Fields that a repair restores from: history pointer, folded histories and return stack.
  function automatic blk_t snapshot_mask();
    blk_t mask = '0;
    mask[`LFE_BLK_HPTR_LSB+:`LFE_GHIST_PTR_W] = '1;
    mask[`LFE_BLK_FOLD_LSB+:`LFE_FOLD_W]      = '1;
    mask[`LFE_BLK_RAS_LSB+:`LFE_RAS_CKPT_W]   = '1;
    return mask;
  endfunction

  function automatic va_t window_of(va_t pc);
    return {pc[`LFE_VA_W-1:`LFE_WIN_OFF_W], {`LFE_WIN_OFF_W{1'b0}}};
  endfunction

  function automatic blk_t with_exit(blk_t blk, logic [`LFE_HOFF_W-1:0] end_hoff, logic taken,
                                     logic [`LFE_XFER_W-1:0] kind, va_t next_pc);
    blk_t result = blk;
    result[`LFE_BLK_END_LSB+:`LFE_HOFF_W]  = end_hoff;
    result[`LFE_BLK_TAKEN_BIT]             = taken;
    result[`LFE_BLK_KIND_LSB+:`LFE_XFER_W] = kind;
    result[`LFE_BLK_NEXT_LSB+:`LFE_VA_W]   = next_pc;
    return result;
  endfunction

  // A cut keeps the trace records below the new length, or the window records that end at
  // or before the cut, and sets the pairs that the repair reapplies.
  function automatic blk_t with_cut(blk_t blk, int cut_end, int new_len,
                                    logic [`LFE_BLK_HCNT_W-1:0] count,
                                    logic [`LFE_BLK_HBITS_W-1:0] pairs);
    blk_t result = blk;
    for (int r = 0; r < `LFE_XRECS; r++) begin
      logic [`LFE_XREC_W-1:0] rec = blk_xrec(blk, r);
      if (blk_trace(blk) ? xrec_pos(rec) >= new_len : xrec_pos(rec) > cut_end) begin
        result[`LFE_BLK_XREC_LSB+r*`LFE_XREC_W+`LFE_XREC_VALID_BIT] = 1'b0;
      end
    end
    if (blk_trace(blk)) result[`LFE_BLK_TLEN_LSB+:`LFE_TC_LEN_W] = `LFE_TC_LEN_W'(new_len);
    result[`LFE_BLK_HCNT_LSB+:`LFE_BLK_HCNT_W]  = count;
    result[`LFE_BLK_HBITS_LSB+:`LFE_BLK_HBITS_W] = pairs;
    return result;
  endfunction

  // After a decode redirect a window entry keeps only the records that the decoded bytes
  // allow: conditionals, and a record at the new end of predecode's kind.
  function automatic blk_t with_decoded_records(blk_t blk, int new_end, logic at,
                                                logic [`LFE_XFER_W-1:0] kind);
    blk_t result = blk;
    if (blk_trace(blk)) return blk;
    for (int r = 0; r < `LFE_XRECS; r++) begin
      logic [`LFE_XREC_W-1:0] rec = blk_xrec(blk, r);
      logic [`LFE_XFER_W-1:0] rec_kind = rec[`LFE_XREC_KIND_LSB+:`LFE_XFER_W];
      if (rec_kind != `LFE_XFER_COND && (at || rec_kind != kind || xrec_pos(rec) != new_end)) begin
        result[`LFE_BLK_XREC_LSB+r*`LFE_XREC_W+`LFE_XREC_VALID_BIT] = 1'b0;
      end
    end
    return result;
  endfunction

  // A Branch or After that ends the entry at a call, return or co-routine leaves a record of
  // that kind at the exit. A record of the kind already there is kept, and otherwise the first
  // record that is free or sits at the exit becomes one marked not taken.
  function automatic blk_t with_exit_record(blk_t blk, int exit_pos, logic [`LFE_XFER_W-1:0] kind);
    blk_t result = blk;
    logic [`LFE_XREC_W-1:0] rec;
    if (ras_action(kind) == RasNone) return blk;
    for (int r = 0; r < `LFE_XRECS; r++) begin
      rec = blk_xrec(blk, r);
      if (rec[`LFE_XREC_VALID_BIT] && xrec_pos(rec) != exit_pos) continue;
      if (rec[`LFE_XREC_VALID_BIT] && rec[`LFE_XREC_KIND_LSB+:`LFE_XFER_W] == kind) return blk;
      rec = '0;
      rec[`LFE_XREC_VALID_BIT] = 1'b1;
      rec[`LFE_XREC_POS_LSB+:`LFE_XREC_POS_W] = `LFE_XREC_POS_W'(exit_pos);
      rec[`LFE_XREC_KIND_LSB+:`LFE_XFER_W] = kind;
      result[`LFE_BLK_XREC_LSB+r*`LFE_XREC_W+:`LFE_XREC_W] = rec;
      return result;
    end
    return blk;
  endfunction

  // Pairs reapplied by a repair at a slot: a trace entry's kept taken records before the
  // slot, in program order, then the kept redirecting transfer when it is taken.
  function automatic void repair_pairs(blk_t blk, int slot, logic taken,
                                       logic [`LFE_GHIST_BITS-1:0] resolved,
                                       output logic [`LFE_BLK_HCNT_W-1:0] count,
                                       output logic [`LFE_BLK_HBITS_W-1:0] pairs);
    count = '0;
    pairs = '0;
    if (blk_trace(blk)) begin
      for (int r = 0; r < `LFE_XRECS; r++) begin
        logic [`LFE_XREC_W-1:0] rec = blk_xrec(blk, r);
        if (rec[`LFE_XREC_VALID_BIT] && rec[`LFE_XREC_TAKEN_BIT] && xrec_pos(rec) < slot &&
            count != 2'd3) begin
          pairs[2*count+:2] = rec[`LFE_XREC_HBITS_LSB+:`LFE_GHIST_BITS];
          count++;
        end
      end
    end
    if (taken && count != 2'd3) begin
      pairs[2*count+:2] = resolved;
      count++;
    end
  endfunction

  // Fields named for micro-BTB training: start, end, taken, kind and next.
  function automatic blk_t training_mask();
    blk_t mask = '0;
    mask[`LFE_BLK_START_LSB+:`LFE_VA_W]  = '1;
    mask[`LFE_BLK_NEXT_LSB+:`LFE_VA_W]   = '1;
    mask[`LFE_BLK_END_LSB+:`LFE_HOFF_W]  = '1;
    mask[`LFE_BLK_TAKEN_BIT]             = 1'b1;
    mask[`LFE_BLK_KIND_LSB+:`LFE_XFER_W] = '1;
    return mask;
  endfunction

  function automatic logic [`LFE_GHIST_BITS-1:0] history_bits(va_t end_addr, va_t target);
    return end_addr[2:1] ^ end_addr[4:3] ^ target[2:1] ^ target[4:3];
  endfunction

  class lfe_ftq_model;

    blk_t entry[Depth];
    va_t fall[Depth];
    string corrected_by[Depth];

    // Pointers count blocks from reset and never wrap. Index = count mod depth.
    longint unsigned commit_seq;
    longint unsigned fetch_seq;
    longint unsigned bpu_seq;

    // registered back-end redirect
    logic rdr_valid;
    logic rdr_named;
    longint unsigned rdr_seq;
    logic [`LFE_RDR_KIND_W-1:0] rdr_kind;
    logic [`LFE_SLOT_W-1:0] rdr_slot;
    va_t rdr_pc;
    logic rdr_rvc;
    logic [`LFE_XFER_W-1:0] rdr_xfer;
    logic rdr_taken;
    va_t rdr_target;

    training_t training[$];
    longint unsigned cycle;

    // READINGS, SELECTED BY PLUSARG
    // By default a read-out shows its entry as it was before a correction in the commit cycle,
    // and an At cut takes its next PC from the redirect target.
    bit train_corrected = 1'b1;  // read-out shows a same-cycle correction of its entry
    bit at_next_fallthrough = 1'b1;  // At cut sets next_pc to the squashed instruction

    function new();
      cycle = 0;
      reset();
    endfunction

    function void reset();
      commit_seq = 0;
      fetch_seq  = 0;
      bpu_seq    = 0;
      rdr_valid  = 1'b0;
      training.delete();
      foreach (corrected_by[i]) corrected_by[i] = "";
    endfunction

    // QUERIES
    function int unsigned count();
      return int'(bpu_seq - commit_seq);
    endfunction

    function bit full();
      return count() == Depth;
    endfunction

    function bit room_for_two();
      return count() + 2 <= Depth;
    endfunction

    static function logic [`LFE_FTQ_IDX_W-1:0] index_of(longint unsigned seq);
      return `LFE_FTQ_IDX_W'(pos(seq));
    endfunction

    // The live entry with this index, counted from the oldest uncommitted one.
    function longint unsigned seq_of(logic [`LFE_FTQ_IDX_W-1:0] idx);
      return forward(commit_seq, idx);
    endfunction

    // The first block count at or after base whose index is idx.
    static function longint unsigned forward(longint unsigned base, logic [`LFE_FTQ_IDX_W-1:0] idx);
      int distance = (int'(idx) + Depth - pos(base)) % Depth;
      return base + longint'(unsigned'(distance));
    endfunction

    function blk_t entry_at(longint unsigned seq);
      return entry[pos(seq)];
    endfunction

    function logic back_end_repair();
      return rdr_valid;
    endfunction

    function logic decode_repair(inputs_t in);
      return in.dec_valid && !rdr_valid;
    endfunction

    function logic trace_repair(inputs_t in);
      return in.trc_valid && !rdr_valid && !in.dec_valid;
    endfunction

    // CORRECTED BLOCKS
    // A trace entry measures the end from the window of the redirecting instruction itself.
    function blk_t back_end_correction(blk_t blk);
      va_t window = blk_trace(blk) ? window_of(rdr_pc) : window_of(blk_start(blk));
      va_t end_addr = rdr_pc + (rdr_rvc ? 64'd2 : 64'd4);
      logic [`LFE_HOFF_W-1:0] end_hoff;
      logic [`LFE_BLK_HCNT_W-1:0] count;
      logic [`LFE_BLK_HBITS_W-1:0] pairs;
      int slot = int'(rdr_slot);
      if (rdr_kind == `LFE_RDR_AT) begin
        end_hoff = `LFE_HOFF_W'((rdr_pc - window) >> 1);
        repair_pairs(blk, slot, 1'b0, '0, count, pairs);
        return with_cut(with_exit(
                        blk, end_hoff, 1'b0, `LFE_XFER_NONE, at_next_fallthrough ? rdr_pc : rdr_target
                        ), int'(end_hoff), slot, count, pairs);
      end
      end_hoff = `LFE_HOFF_W'((end_addr - window) >> 1);

      // Branch and After alike
      repair_pairs(blk, slot, rdr_taken, history_bits(end_addr, rdr_target), count, pairs);
      return with_exit_record(with_cut(with_exit(blk, end_hoff, rdr_taken, rdr_xfer, rdr_target),
                                       int'(end_hoff), slot + 1, count, pairs),
                              blk_trace(blk) ? slot : int'(end_hoff), rdr_xfer);
    endfunction

    // An At decode redirect cuts the entry before the straddling instruction. Its end_hoff,
    // direction and kind describe the block to train, not the entry.
    function blk_t decode_correction(blk_t blk, inputs_t in);
      va_t window = window_of(blk_start(blk));
      va_t end_addr = window + 64'(in.dec_end_hoff) * 2;
      int at_end = int'((in.dec_pc - window) >> 1);
      logic [`LFE_BLK_HCNT_W-1:0] count;
      logic [`LFE_BLK_HBITS_W-1:0] pairs;
      if (in.dec_at) begin
        return with_decoded_records(
            with_cut(with_exit(blk, `LFE_HOFF_W'(at_end), 1'b0, `LFE_XFER_NONE, in.dec_target),
                     at_end, 0, '0, '0), at_end, 1'b1, `LFE_XFER_NONE);
      end
      repair_pairs(blk, int'(in.dec_slot), in.dec_taken, history_bits(end_addr, in.dec_target),
                   count, pairs);
      return with_exit_record(
          with_decoded_records(
          with_cut(with_exit(blk, in.dec_end_hoff, in.dec_taken, in.dec_kind, in.dec_target),
                   int'(in.dec_end_hoff), 0, count, pairs), int'(in.dec_end_hoff), 1'b0,
          in.dec_kind), blk_trace(blk) ? int'(in.dec_slot) : int'(in.dec_end_hoff), in.dec_kind);
    endfunction

    function blk_t decode_training(blk_t blk, inputs_t in);
      return
          training_block(with_exit(blk, in.dec_end_hoff, in.dec_taken, in.dec_kind, in.dec_target));
    endfunction

    // A not-taken exit trains the sequential next PC.
    function blk_t training_block(blk_t corrected);
      va_t next_pc = blk_next(corrected);
      if (!blk_taken(corrected))
        next_pc = window_of(blk_start(corrected)) + 64'(blk_end(corrected)) * 2;
      return with_exit(
          corrected, blk_end(corrected), blk_taken(corrected), blk_kind(corrected), next_pc
      );
    endfunction

    // EXPECTED OUTPUTS
    function expect_t outputs(inputs_t in);
      expect_t e;
      blk_t named;
      blk_t corrected;
      va_t end_addr;

      e = '{default: '0};
      if (!in.rst_n) return e;

      e.rep_valid     = back_end_repair() || decode_repair(in) || trace_repair(in);
      e.bpu_wr_ready  = !full() && !e.rep_valid;
      e.bpu_wr2_ready = room_for_two() && !e.rep_valid;

      // In a repair cycle the fetch pointer is pulled back to the BPU pointer whatever F0 does,
      // so the fetch port is not compared there.
      e.fetch_check  = !e.rep_valid;
      e.fetch_valid  = fetch_seq != bpu_seq;
      e.fetch_idx    = index_of(fetch_seq);
      e.fetch_blk    = entry_at(fetch_seq);
      e.fetch2_valid = fetch_seq + 1 < bpu_seq;
      e.fetch2_idx   = index_of(fetch_seq + 1);
      e.fetch2_blk   = entry_at(fetch_seq + 1);

      if (back_end_repair()) begin
        e.rep_none   = !rdr_named;
        e.rep_target = rdr_target;
        if (rdr_named) begin
          named            = entry_at(rdr_seq);
          corrected        = back_end_correction(named);
          end_addr         = rdr_pc + (rdr_rvc ? 64'd2 : 64'd4);
          e.rep_entry      = 1'b1;
          e.rep_snap_valid = 1'b1;
          e.rep_hist_ptr   = blk_hptr(named);
          e.rep_snap_blk   = named;
          e.rep_hist_cnt   = corrected[`LFE_BLK_HCNT_LSB+:`LFE_BLK_HCNT_W];
          e.rep_hist_bits  = corrected[`LFE_BLK_HBITS_LSB+:`LFE_BLK_HBITS_W];
          e.rep_idx        = index_of(rdr_seq);
          e.rep_slot       = rdr_slot;
          e.rep_at         = rdr_kind == `LFE_RDR_AT;
          // the undefined kind 3 is a Branch
          e.rep_train      = rdr_kind != `LFE_RDR_AT && rdr_kind != `LFE_RDR_AFTER;
          e.rep_window     = !blk_trace(named);
          e.rep_blk        = training_block(corrected);
          e.rep_ras_op     = rdr_kind != `LFE_RDR_AT ? ras_action(rdr_xfer) : RasNone;
          e.rep_ras_addr   = end_addr;
        end else begin
          // the snapshot of the oldest uncommitted entry, when one is left
          e.rep_snap_valid = count() != 0;
          e.rep_hist_ptr   = blk_hptr(entry_at(commit_seq));
          e.rep_snap_blk   = entry_at(commit_seq);
        end
      end else if (decode_repair(in)) begin
        named             = entry_at(seq_of(in.dec_idx));
        corrected         = decode_correction(named, in);
        end_addr          = window_of(blk_start(named)) + 64'(in.dec_end_hoff) * 2;
        e.rep_from_decode = 1'b1;
        e.rep_target      = in.dec_target;
        e.rep_entry       = 1'b1;
        e.rep_snap_valid  = 1'b1;
        e.rep_hist_ptr    = blk_hptr(named);
        e.rep_snap_blk    = named;
        e.rep_hist_cnt    = corrected[`LFE_BLK_HCNT_LSB+:`LFE_BLK_HCNT_W];
        e.rep_hist_bits   = corrected[`LFE_BLK_HBITS_LSB+:`LFE_BLK_HBITS_W];
        e.rep_idx         = in.dec_idx;
        e.rep_slot        = in.dec_slot;
        e.rep_at          = in.dec_at;
        e.rep_train       = 1'b1;
        e.rep_window      = 1'b1;
        e.rep_blk         = decode_training(named, in);
        e.rep_ras_op      = in.dec_at ? RasNone : ras_action(in.dec_kind);
        e.rep_ras_addr    = end_addr;
      end else if (trace_repair(in)) begin
        named             = entry_at(seq_of(in.trc_idx));
        e.rep_from_trace  = 1'b1;
        e.rep_target      = blk_start(named);
        e.rep_tc_suppress = 1'b1;
        e.rep_entry       = 1'b1;
        e.rep_snap_valid  = 1'b1;
        e.rep_hist_ptr    = blk_hptr(named);
        e.rep_snap_blk    = named;
        e.rep_idx         = in.trc_idx;
        e.rep_slot        = '0;
        e.rep_at          = 1'b1;
      end
      return e;
    endfunction

    function string correction_name(inputs_t in);
      if (trace_repair(in)) return "trace mismatch";
      if (!back_end_repair()) return in.dec_at ? "decode At" : "decode Branch";
      case (rdr_kind)
        `LFE_RDR_BRANCH: return "back-end Branch";
        `LFE_RDR_AFTER: return "back-end After";
        default: return "back-end At";
      endcase
    endfunction

    // CLOCK EDGE
    function void step(inputs_t in);
      longint unsigned named_seq;
      longint unsigned new_bpu;
      logic repair;
      logic remove;
      logic write_open;
      logic write2_open;
      logic take;
      logic take2;
      int commits;
      string redirected;

      if (!in.rst_n) begin
        reset();
        cycle++;
        return;
      end

      repair     = back_end_repair() || decode_repair(in) || trace_repair(in);
      write_open = !full() && !repair;
      write2_open = room_for_two() && !repair;
      take       = !repair && in.fetch_ready && fetch_seq != bpu_seq;
      take2      = take && in.fetch2_ready && fetch_seq + 1 < bpu_seq;
      if (back_end_repair()) named_seq = rdr_seq;
      else if (decode_repair(in)) named_seq = seq_of(in.dec_idx);
      else if (trace_repair(in)) named_seq = seq_of(in.trc_idx);

      // marks on unfetched trace entries, by the pointers at the start of the cycle
      for (longint unsigned seq = fetch_seq; seq < bpu_seq; seq++) begin
        if (names_changed(entry_at(seq), in.tc_chg)) entry[pos(seq)][`LFE_BLK_TMARK_BIT] = 1'b1;
      end

      // commit first, the second entry only with the first
      commits = !in.commit_valid ? 0 : (in.commit_second ? 2 : 1);
      for (int c = 0; c < commits; c++) begin
        redirected = "";
        if (repair && named_seq == commit_seq) redirected = "in repair";
        else if (in.redirect_valid && in.redirect_ftq_valid && forward(
                commit_seq - longint'(c), in.redirect_ftq_idx
            ) == commit_seq) begin
          redirected = "at the port";
        end
        training.push_back('{cycle, index_of(commit_seq), entry_at(commit_seq), fall[pos(commit_seq)],
                           corrected_by[pos(commit_seq)], redirected, commit_seq});
        commit_seq++;
      end

      // truncation and rewrite
      if (back_end_repair() && !rdr_named) begin
        truncate(commit_seq);
      end else if (repair) begin
        if (back_end_repair()) remove = rdr_kind == `LFE_RDR_AT && rdr_slot == '0;
        else if (decode_repair(in)) remove = in.dec_at && in.dec_slot == '0;
        else remove = 1'b1;
        new_bpu = remove ? named_seq : named_seq + 1;
        if (!remove) begin
          // the named instruction's end address becomes the fall-through
          if (back_end_repair()) begin
            entry[pos(named_seq)] = back_end_correction(entry_at(named_seq));
            fall[pos(named_seq)]  = rdr_pc + (rdr_rvc ? 64'd2 : 64'd4);
          end else begin
            entry[pos(named_seq)] = decode_correction(entry_at(named_seq), in);
            fall[pos(named_seq)]  = window_of(blk_start(entry_at(named_seq))) +
                                    64'(in.dec_end_hoff) * 2;
          end
          corrected_by[pos(named_seq)] = correction_name(in);
          if (train_corrected) refresh_training(named_seq);
        end
        truncate(new_bpu < commit_seq ? commit_seq : new_bpu);
      end

      // BPU write and fetch take, both closed in a repair cycle
      if (write_open && in.bpu_wr_valid) begin
        entry[pos(bpu_seq)] = in.bpu_wr_blk;
        if (names_changed(in.bpu_wr_blk, in.tc_chg)) entry[pos(bpu_seq)][`LFE_BLK_TMARK_BIT] = 1'b1;
        fall[pos(bpu_seq)]         = {in.bpu_wr_fall[`LFE_VA_W-1:1], 1'b0};
        corrected_by[pos(bpu_seq)] = "";
        // a bypass take fetches the entry as it is written
        if (in.bpu_wr_take && fetch_seq == bpu_seq) fetch_seq++;
        bpu_seq++;
        if (write2_open && in.bpu_wr2_valid) begin
          entry[pos(bpu_seq)] = in.bpu_wr2_blk;
          if (names_changed(in.bpu_wr2_blk, in.tc_chg)) begin
            entry[pos(bpu_seq)][`LFE_BLK_TMARK_BIT] = 1'b1;
          end
          fall[pos(bpu_seq)]         = {in.bpu_wr2_fall[`LFE_VA_W-1:1], 1'b0};
          corrected_by[pos(bpu_seq)] = "";
          bpu_seq++;
        end
      end
      if (take) fetch_seq++;
      if (take2) fetch_seq++;

      // register the back-end redirect, naming by the pointers at the start of this cycle
      rdr_valid = in.redirect_valid;
      if (in.redirect_valid) begin
        rdr_named  = in.redirect_ftq_valid;
        rdr_seq    = forward(commit_seq - longint'(commits), in.redirect_ftq_idx);
        rdr_kind   = in.redirect_kind;
        rdr_slot   = in.redirect_slot;
        rdr_pc     = in.redirect_pc;
        rdr_rvc    = in.redirect_rvc;
        rdr_xfer   = in.redirect_xfer;
        rdr_taken  = in.redirect_taken;
        rdr_target = in.redirect_target;
      end
      cycle++;
    endfunction

    // Under the corrected reading, a read-out still waiting for its check follows the
    // correction of its entry.
    function void refresh_training(longint unsigned seq);
      foreach (training[i]) begin
        if (training[i].seq == seq && training[i].redirected != "") begin
          training[i].blk          = entry_at(seq);
          training[i].fall         = fall[pos(seq)];
          training[i].corrected_by = corrected_by[pos(seq)];
        end
      end
    endfunction

    static function logic names_changed(blk_t blk, logic [`LFE_TC_LINES-1:0] chg);
      logic [`LFE_TC_LINE_W-1:0] line = {
        blk[`LFE_BLK_TSET_LSB+:`LFE_TC_SET_W], blk[`LFE_BLK_TWAY_LSB+:`LFE_TC_WAY_W]
      };
      return blk_trace(blk) && chg[line];
    endfunction

    function void truncate(longint unsigned new_bpu);
      bpu_seq = new_bpu;
      if (fetch_seq > bpu_seq) fetch_seq = bpu_seq;
    endfunction

  endclass

endpackage
