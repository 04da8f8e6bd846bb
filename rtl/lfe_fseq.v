// Fetch sequencer: F0 and F1 control, the fetch buffer and trace block delivery.
`include "lfe_defs.vh"

module lfe_fseq (
    input wire clk,
    input wire rst_n,

    // FTQ fetch port
    input  wire                      fetch_valid,
    output wire                      fetch_ready,
    input  wire [`LFE_FTQ_IDX_W-1:0] fetch_idx,
    // The predictor fields of the block go to repair and training, not to fetch.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `LFE_BLK_W-1:0] fetch_blk,
    /* verilator lint_on UNUSEDSIGNAL */

    // entry after the head
    input  wire                      fetch2_valid,
    output wire                      fetch2_ready,
    input  wire [`LFE_FTQ_IDX_W-1:0] fetch2_idx,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `LFE_BLK_W-1:0] fetch2_blk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      pair_disable,

    // P1 write, for the trace bypass
    input  wire                  bpu_wr_valid,
    input  wire                  bpu_wr_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`LFE_BLK_W-1:0] bpu_wr_blk,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                  bpu_wr_take,

    // flushes
    input wire be_flush,
    input wire rep_valid,

    // ITLB lookup
    output wire                  tlb_lk_valid,
    output wire [ `LFE_VA_W-1:0] tlb_lk_va,
    input  wire                  tlb_lk_hit,
    input  wire                  tlb_lk_fault,
    input  wire [`LFE_EXC_W-1:0] tlb_lk_exc,
    // The window offset bits of the PA are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `LFE_PA_W-1:0] tlb_lk_pa,
    /* verilator lint_on UNUSEDSIGNAL */

    // I-cache request and response
    output wire                              ic_req_valid,
    input  wire                              ic_req_ready,
    output wire [`LFE_PA_W-1:`LFE_WIN_OFF_W] ic_req_pa,
    input  wire                              ic_resp_valid,
    input  wire                              ic_resp_hit,
    input  wire                              ic_resp_err,
    input  wire                              ic_resp_fwd,
    input  wire [        `LFE_IC_HALF_W-1:0] ic_resp_data,
    input  wire [         `LFE_IC_SET_W-1:0] ic_resp_set,
    input  wire [         `LFE_IC_WAY_W-1:0] ic_resp_way,
    output wire                              ic_resp_cancel,

    // trace kill broadcast, fences and the chicken bit
    input  wire                     kill_valid,
    input  wire [`LFE_IC_SET_W-1:0] kill_set,
    input  wire [`LFE_IC_WAY_W-1:0] kill_way,
    input  wire                     fence_clear,
    input  wire                     tc_disable,
    output wire                     tc_clear,

    // later stages
    input wire                       f3_valid,
    input wire [`LFE_UOPQ_CNT_W-1:0] uopq_free,

    // trace data read
    output wire                               tc_rd_valid,
    output wire [          `LFE_TC_SET_W-1:0] tc_rd_set,
    output wire [          `LFE_TC_WAY_W-1:0] tc_rd_way,
    output wire [         `LFE_TC_NAME_W-1:0] tc_rd_name,
    output wire                               tc_rd_mark,
    input  wire                               tc_rd_ok,
    input  wire [`LFE_TC_UOPS*`LFE_TCU_W-1:0] tc_rd_uops,

    // second trace data read, on the second copy
    output wire                               tc_rdb_valid,
    output wire [          `LFE_TC_SET_W-1:0] tc_rdb_set,
    output wire [          `LFE_TC_WAY_W-1:0] tc_rdb_way,
    output wire [         `LFE_TC_NAME_W-1:0] tc_rdb_name,
    output wire                               tc_rdb_mark,
    input  wire                               tc_rdb_ok,
    input  wire [`LFE_TC_UOPS*`LFE_TCU_W-1:0] tc_rdb_uops,

    // trace group of up to two blocks to its decoders
    output wire [           `LFE_UOPQ_IN-1:0] trace_pd_valid,
    output wire [`LFE_UOPQ_IN*`LFE_PDI_W-1:0] trace_pd_lane,
    output wire                               trace2_valid,
    output wire [         `LFE_FTQ_IDX_W-1:0] trace2_idx,

    // trace name-mismatch redirect
    output wire                      trc_rdr_valid,
    output wire [`LFE_FTQ_IDX_W-1:0] trc_rdr_idx,

    // a trace block went to the queue since the last decoded group
    output wire fl_gap,

    // fetch buffer head
    output wire                      fb_valid,
    input  wire                      fb_pop,
    output wire [`LFE_FTQ_IDX_W-1:0] fb_ftq_idx,
    output wire [     `LFE_VA_W-1:0] fb_start_pc,
    output wire [   `LFE_HOFF_W-1:0] fb_end_hoff,
    output wire                      fb_taken,
    output wire [   `LFE_XFER_W-1:0] fb_kind,
    output wire [     `LFE_VA_W-1:0] fb_next_pc,
    output wire [     `LFE_VA_W-1:0] fb_win_va,
    output wire                      fb_cont,
    output wire                      fb_last,
    output wire [    `LFE_EXC_W-1:0] fb_exc,
    output wire [`LFE_IC_HALF_W-1:0] fb_data,
    output wire                      fb_src_valid,
    output wire [ `LFE_IC_SET_W-1:0] fb_src_set,
    output wire [ `LFE_IC_WAY_W-1:0] fb_src_way,
    output wire                      fb_unfit,

    // events
    output wire block_event,
    output wire block2_event,
    output wire tc_hit_event,
    output wire tc_hit2_event,
    output wire tc_partial_event,
    output wire tc_partial2_event
);

  localparam integer WIN_W = `LFE_VA_W - `LFE_WIN_OFF_W;  // window number
  localparam integer LANES = `LFE_LANES;
  localparam integer CNT_W = `LFE_UOPQ_CNT_W;
  localparam [CNT_W:0] TRACE_CREDIT = `LFE_TC_UOPS;
  localparam integer FB_DEPTH = 4;
  localparam integer FB_PTR_W = 2;
  localparam integer FB_CNT_W = 3;
  localparam [FB_CNT_W:0] FB_ROOM = FB_DEPTH[FB_CNT_W:0];

  // bundle layout in the fetch buffer
  localparam integer BUN_IDX_LSB = 0;
  localparam integer BUN_START_LSB = BUN_IDX_LSB + `LFE_FTQ_IDX_W;
  localparam integer BUN_END_LSB = BUN_START_LSB + `LFE_VA_W;
  localparam integer BUN_TAKEN_BIT = BUN_END_LSB + `LFE_HOFF_W;
  localparam integer BUN_KIND_LSB = BUN_TAKEN_BIT + 1;
  localparam integer BUN_NEXT_LSB = BUN_KIND_LSB + `LFE_XFER_W;
  localparam integer BUN_WIN_LSB = BUN_NEXT_LSB + `LFE_VA_W;
  localparam integer BUN_CONT_BIT = BUN_WIN_LSB + WIN_W;
  localparam integer BUN_LAST_BIT = BUN_CONT_BIT + 1;
  localparam integer BUN_EXC_LSB = BUN_LAST_BIT + 1;
  localparam integer BUN_SRC_BIT = BUN_EXC_LSB + `LFE_EXC_W;
  localparam integer BUN_SET_LSB = BUN_SRC_BIT + 1;
  localparam integer BUN_WAY_LSB = BUN_SET_LSB + `LFE_IC_SET_W;
  localparam integer BUN_DATA_LSB = BUN_WAY_LSB + `LFE_IC_WAY_W;
  localparam integer BUN_W = BUN_DATA_LSB + `LFE_IC_HALF_W;

  // STATE
  reg stop_reg;  // fault delivered, wait for a flush
  reg stop_next;
  reg cont_reg;  // FTQ head has its first window issued
  reg cont_next;
  reg [WIN_W-1:0] cont_win_reg;
  reg retry_reg;  // F0 re-issues the F1 request
  reg retry_next;

  reg f1_valid_reg;
  reg f1_valid_next;
  reg f1_fault_reg;  // ITLB fault, no I-cache read
  reg [`LFE_EXC_W-1:0] f1_exc_reg;
  reg f1_cont_reg;
  reg f1_last_reg;
  reg [`LFE_FTQ_IDX_W-1:0] f1_idx_reg;
  reg [`LFE_VA_W-1:0] f1_start_reg;
  reg [`LFE_HOFF_W-1:0] f1_end_reg;
  reg f1_taken_reg;
  reg [`LFE_XFER_W-1:0] f1_kind_reg;
  reg [`LFE_VA_W-1:0] f1_next_reg;
  reg [WIN_W-1:0] f1_win_reg;

  reg [BUN_W-1:0] fb_entry_reg[0:FB_DEPTH-1];
  reg [FB_DEPTH-1:0] fb_unfit_reg;
  reg [FB_DEPTH-1:0] fb_unfit_next;
  reg [FB_PTR_W-1:0] fb_wr_ptr_reg;
  reg [FB_PTR_W-1:0] fb_rd_ptr_reg;
  reg [FB_CNT_W-1:0] fb_count_reg;
  reg [FB_CNT_W-1:0] fb_count_next;
  reg f1_unfit_reg;  // F1 lookup was in F0 during a trace clear

  reg tc_disable_last_reg;
  reg trc_pend_reg;  // trace data read last cycle
  reg trc2_pend_reg;  // second read of a pair last cycle
  reg trc_rdr_valid_reg;
  reg [`LFE_FTQ_IDX_W-1:0] trc_rdr_idx_reg;
  reg gap_reg;

  // BLOCK FIELDS
  wire [`LFE_VA_W-1:0] blk_start = fetch_blk[`LFE_BLK_START_LSB+:`LFE_VA_W];
  wire [`LFE_VA_W-1:0] blk_next = fetch_blk[`LFE_BLK_NEXT_LSB+:`LFE_VA_W];
  wire [`LFE_HOFF_W-1:0] blk_end = fetch_blk[`LFE_BLK_END_LSB+:`LFE_HOFF_W];
  wire blk_taken = fetch_blk[`LFE_BLK_TAKEN_BIT];
  wire [`LFE_XFER_W-1:0] blk_kind = fetch_blk[`LFE_BLK_KIND_LSB+:`LFE_XFER_W];
  wire blk_straddle = blk_end == `LFE_HOFF_STRADDLE;
  wire blk_trace = fetch_blk[`LFE_BLK_TRACE_BIT];
  wire [WIN_W-1:0] blk_win = blk_start[`LFE_VA_W-1:`LFE_WIN_OFF_W];

  wire flush = be_flush | rep_valid;

  // F0 REQUEST SELECT
  // The FTQ entry is taken with its first window, because that window's micro-ops can be
  // delivered and named by a redirect while the continuation still waits for a walk. A
  // continuation and a missed request therefore take the block fields from the F1 copy.
  wire f0_held = retry_reg | cont_reg;
  wire [WIN_W-1:0] f0_win = retry_reg ? f1_win_reg : cont_reg ? cont_win_reg : blk_win;
  wire f0_cont = retry_reg ? f1_cont_reg : cont_reg;
  wire f0_last = retry_reg ? f1_last_reg : cont_reg | ~blk_straddle;
  wire [`LFE_FTQ_IDX_W-1:0] f0_idx = f0_held ? f1_idx_reg : fetch_idx;
  wire [`LFE_VA_W-1:0] f0_start = f0_held ? f1_start_reg : blk_start;
  wire [`LFE_HOFF_W-1:0] f0_end = f0_held ? f1_end_reg : blk_end;
  wire f0_taken = f0_held ? f1_taken_reg : blk_taken;
  wire [`LFE_XFER_W-1:0] f0_kind = f0_held ? f1_kind_reg : blk_kind;
  wire [`LFE_VA_W-1:0] f0_next = f0_held ? f1_next_reg : blk_next;

  wire f0_want = ~flush & ~stop_reg & (f0_held | fetch_valid & ~blk_trace);

  // buffer credit
  wire fb_do_pop = fb_pop & fb_valid;
  wire [FB_CNT_W:0] fb_claim = {1'b0, fb_count_reg} + {{FB_CNT_W{1'b0}}, f1_valid_reg};
  wire [FB_CNT_W:0] fb_room = FB_ROOM + {{FB_CNT_W{1'b0}}, fb_do_pop};
  wire f0_credit = fb_claim < fb_room;

  // ITLB and I-cache request
  assign tlb_lk_valid = f0_want;
  assign tlb_lk_va = {f0_win, {`LFE_WIN_OFF_W{1'b0}}};
  assign ic_req_valid = f0_want & f0_credit & tlb_lk_hit;
  assign ic_req_pa = tlb_lk_pa[`LFE_PA_W-1:`LFE_WIN_OFF_W];

  wire f0_fault = f0_want & f0_credit & tlb_lk_fault & ~tlb_lk_hit;
  wire f0_issue = (ic_req_valid & ic_req_ready) | f0_fault;

  // F1 RESULT
  wire f1_lookup = f1_valid_reg & ~f1_fault_reg;
  wire f1_err = f1_lookup & ic_resp_valid & ic_resp_err;
  wire f1_hit = f1_lookup & ic_resp_valid & ic_resp_hit & ~ic_resp_err;
  wire f1_miss = f1_lookup & ~f1_err & ~f1_hit;
  wire f1_done = f1_valid_reg & ~f1_miss;

  // A lookup that F1 does not hold was cancelled in F0, and must not start a fill ahead of the
  // block that fetch retries.
  assign ic_resp_cancel = ~f1_lookup;

  // F0 cancel
  // The I-cache request is sent before the F1 result is known, so a cancelled request is
  // dropped at the F1 register and its response is ignored. While retrying, F0 re-issues the
  // same request every cycle, and the copy in F0 is dropped once F1 resolves.
  wire f0_cancel = retry_reg ? f1_done : f1_miss | f1_err;
  wire f0_take = f0_issue & ~f0_cancel;
  wire ftq_take = f0_take & ~f0_held;

  // TRACE CLEAR
  // fence.i, sfence.vma and a rise of the chicken bit make every group in F0 to F3 unfit.
  always @(posedge clk) begin
    if (!rst_n) tc_disable_last_reg <= 1'b0;
    else tc_disable_last_reg <= tc_disable;
  end

  assign tc_clear = fence_clear | (tc_disable & ~tc_disable_last_reg);

  // TRACE ISSUE
  // A trace block waits until F0 to F2 hold no older window block. F3 may still hold the last
  // group, because the queue writes it one cycle before the trace micro-ops. Each block read
  // claims a full line of queue room until its micro-ops are written.
  localparam [CNT_W:0] CREDIT_NONE = {(CNT_W + 1) {1'b0}};
  wire [CNT_W:0] trc_base = (f3_valid ? TRACE_CREDIT : CREDIT_NONE) +
      (trc_pend_reg ? TRACE_CREDIT : CREDIT_NONE) + (trc2_pend_reg ? TRACE_CREDIT : CREDIT_NONE);
  wire trc_room = {1'b0, uopq_free} >= trc_base + TRACE_CREDIT;
  wire trc_room2 = {1'b0, uopq_free} >= trc_base + TRACE_CREDIT + TRACE_CREDIT;
  wire trc_ready = ~flush & ~stop_reg & ~f0_held & ~f1_valid_reg &
      (fb_count_reg == {FB_CNT_W{1'b0}}) & trc_room;

  // With nothing left to fetch, the block P1 writes now is read in the same cycle.
  wire trc_head = fetch_valid & blk_trace & trc_ready;
  wire trc_bypass = ~fetch_valid & bpu_wr_valid & bpu_wr_ready & bpu_wr_blk[`LFE_BLK_TRACE_BIT] &
      trc_ready;
  wire trc_issue = trc_head | trc_bypass;

  // The entry after the head goes with it when it is a trace block too. It reads the second
  // copy of the data array, so the two reads never meet.
  wire trc_pair = trc_head & fetch2_valid & fetch2_blk[`LFE_BLK_TRACE_BIT] & trc_room2 &
      ~pair_disable;

  assign fetch_ready = ftq_take | trc_head;
  assign fetch2_ready = trc_pair;
  assign bpu_wr_take = trc_bypass;
  assign block_event = ftq_take | trc_issue;
  assign block2_event = trc_pair;

  // FETCH BUFFER WRITE
  wire [`LFE_EXC_W-1:0] push_exc = f1_fault_reg ? f1_exc_reg :
                                   f1_err ? `LFE_EXC_ACCESS : `LFE_EXC_NONE;
  wire push_src = f1_hit & ~ic_resp_fwd;
  wire push_last = f1_last_reg | (push_exc != `LFE_EXC_NONE);
  wire push_kill = kill_valid & (kill_set == ic_resp_set) & (kill_way == ic_resp_way);
  wire push_unfit = push_src & (push_kill | tc_clear | f1_unfit_reg);
  wire [`LFE_IC_HALF_W-1:0] push_data = f1_hit ? ic_resp_data : {`LFE_IC_HALF_W{1'b0}};
  wire fb_push = ~flush & f1_done;

  wire [BUN_W-1:0] push_bundle = {
    push_data,
    ic_resp_way,
    ic_resp_set,
    push_src,
    push_exc,
    push_last,
    f1_cont_reg,
    f1_win_reg,
    f1_next_reg,
    f1_kind_reg,
    f1_taken_reg,
    f1_end_reg,
    f1_start_reg,
    f1_idx_reg
  };

  // held bundles hit by a kill
  wire [FB_DEPTH-1:0] fb_kill_hit;

  genvar entry;
  generate
    for (entry = 0; entry < FB_DEPTH; entry = entry + 1) begin : gen_kill
      localparam [FB_PTR_W-1:0] ENTRY_ID = entry;
      wire [FB_PTR_W-1:0] offset = ENTRY_ID - fb_rd_ptr_reg;
      wire held = {1'b0, offset} < fb_count_reg;
      wire [BUN_W-1:0] bundle = fb_entry_reg[entry];
      assign fb_kill_hit[entry] = held & kill_valid & bundle[BUN_SRC_BIT] &
          (bundle[BUN_SET_LSB+:`LFE_IC_SET_W] == kill_set) &
          (bundle[BUN_WAY_LSB+:`LFE_IC_WAY_W] == kill_way);
    end
  endgenerate

  // NEXT STATE
  always @* begin
    f1_valid_next = ~flush & f0_take;

    retry_next = retry_reg;
    if (flush) retry_next = 1'b0;
    else if (~retry_reg & f1_miss) retry_next = 1'b1;
    else if (retry_reg & f1_done) retry_next = 1'b0;

    cont_next = cont_reg;
    if (flush) cont_next = 1'b0;
    else if (f0_take & ~retry_reg) cont_next = ~cont_reg & blk_straddle & ~f0_fault;

    stop_next = ~flush & (stop_reg | (f0_take & f0_fault) | f1_err);

    fb_count_next = fb_count_reg;
    fb_unfit_next = fb_unfit_reg | fb_kill_hit | {FB_DEPTH{tc_clear}};
    if (flush) begin
      fb_count_next = {FB_CNT_W{1'b0}};
      fb_unfit_next = {FB_DEPTH{1'b0}};
    end else begin
      fb_count_next = fb_count_reg + {{(FB_CNT_W - 1) {1'b0}}, fb_push} -
          {{(FB_CNT_W - 1) {1'b0}}, fb_do_pop};
      if (fb_push) fb_unfit_next[fb_wr_ptr_reg] = push_unfit;
    end
  end

  // CONTROL REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      stop_reg      <= 1'b0;
      cont_reg      <= 1'b0;
      retry_reg     <= 1'b0;
      f1_valid_reg  <= 1'b0;
      f1_fault_reg  <= 1'b0;
      f1_exc_reg    <= `LFE_EXC_NONE;
      f1_cont_reg   <= 1'b0;
      f1_last_reg   <= 1'b0;
      fb_unfit_reg  <= {FB_DEPTH{1'b0}};
      f1_unfit_reg  <= 1'b0;
      fb_wr_ptr_reg <= {FB_PTR_W{1'b0}};
      fb_rd_ptr_reg <= {FB_PTR_W{1'b0}};
      fb_count_reg  <= {FB_CNT_W{1'b0}};
    end else begin
      stop_reg     <= stop_next;
      cont_reg     <= cont_next;
      retry_reg    <= retry_next;
      f1_valid_reg <= f1_valid_next;
      if (f0_take) begin
        f1_fault_reg <= f0_fault;
        f1_exc_reg   <= f0_fault ? tlb_lk_exc : `LFE_EXC_NONE;
        f1_cont_reg  <= f0_cont;
        f1_last_reg  <= f0_last;
      end
      fb_unfit_reg <= fb_unfit_next;
      f1_unfit_reg <= tc_clear;
      fb_count_reg <= fb_count_next;
      if (flush) begin
        fb_wr_ptr_reg <= {FB_PTR_W{1'b0}};
        fb_rd_ptr_reg <= {FB_PTR_W{1'b0}};
      end else begin
        fb_wr_ptr_reg <= fb_wr_ptr_reg + {{(FB_PTR_W - 1) {1'b0}}, fb_push};
        fb_rd_ptr_reg <= fb_rd_ptr_reg + {{(FB_PTR_W - 1) {1'b0}}, fb_do_pop};
      end
    end
  end

  // F1 REQUEST COPY
  always @(posedge clk) begin
    if (f0_take) begin
      f1_idx_reg   <= f0_idx;
      f1_start_reg <= f0_start;
      f1_end_reg   <= f0_end;
      f1_taken_reg <= f0_taken;
      f1_kind_reg  <= f0_kind;
      f1_next_reg  <= f0_next;
      f1_win_reg   <= f0_win;
    end
    if (f0_take & ~retry_reg & ~cont_reg) cont_win_reg <= blk_win + {{(WIN_W - 1) {1'b0}}, 1'b1};
  end

  // FETCH BUFFER STORAGE
  always @(posedge clk) begin
    if (fb_push) fb_entry_reg[fb_wr_ptr_reg] <= push_bundle;
  end

  // HEAD BUNDLE
  wire [BUN_W-1:0] head = fb_entry_reg[fb_rd_ptr_reg];

  assign fb_valid     = fb_count_reg != {FB_CNT_W{1'b0}};
  assign fb_ftq_idx   = head[BUN_IDX_LSB+:`LFE_FTQ_IDX_W];
  assign fb_start_pc  = head[BUN_START_LSB+:`LFE_VA_W];
  assign fb_end_hoff  = head[BUN_END_LSB+:`LFE_HOFF_W];
  assign fb_taken     = head[BUN_TAKEN_BIT];
  assign fb_kind      = head[BUN_KIND_LSB+:`LFE_XFER_W];
  assign fb_next_pc   = head[BUN_NEXT_LSB+:`LFE_VA_W];
  assign fb_win_va    = {head[BUN_WIN_LSB+:WIN_W], {`LFE_WIN_OFF_W{1'b0}}};
  assign fb_cont      = head[BUN_CONT_BIT];
  assign fb_last      = head[BUN_LAST_BIT];
  assign fb_exc       = head[BUN_EXC_LSB+:`LFE_EXC_W];
  assign fb_data      = head[BUN_DATA_LSB+:`LFE_IC_HALF_W];
  assign fb_src_valid = head[BUN_SRC_BIT];
  assign fb_src_set   = head[BUN_SET_LSB+:`LFE_IC_SET_W];
  assign fb_src_way   = head[BUN_WAY_LSB+:`LFE_IC_WAY_W];

  // A kill in this cycle also marks the head, so that a bundle popped in the same cycle is
  // not used for a trace fill.
  assign fb_unfit     = fb_unfit_reg[fb_rd_ptr_reg] | fb_kill_hit[fb_rd_ptr_reg];

  // TRACE READ
  // Read 0 is the head or the P1 write on copy A, read 1 the entry after the head on copy B.
  localparam integer BLK_W = `LFE_BLK_W;
  localparam integer PDI_W = `LFE_PDI_W;
  localparam integer TCU_W = `LFE_TCU_W;
  localparam integer READS = 2;

  wire [`LFE_BLK_W-1:0] trc_blk = fetch_valid ? fetch_blk : bpu_wr_blk;
  wire [READS*BLK_W-1:0] read_blk = {fetch2_blk, trc_blk};
  wire [READS-1:0] read_issue = {trc_pair, trc_issue};
  wire [READS*`LFE_FTQ_IDX_W-1:0] read_idx = {fetch2_idx, fetch_idx};
  wire [READS*`LFE_TC_UOPS*TCU_W-1:0] read_uops = {tc_rdb_uops, tc_rd_uops};

  // per read: set, way, name, mark
  wire [READS*`LFE_TC_SET_W-1:0] read_set;
  wire [READS*`LFE_TC_WAY_W-1:0] read_way;
  wire [READS*`LFE_TC_NAME_W-1:0] read_name;
  wire [READS-1:0] read_mark;

  // per read after the data array: lanes, length, FTQ index, partial hit
  wire [READS*LANES*PDI_W-1:0] read_lane;
  wire [READS*LANES-1:0] read_valid;
  wire [`LFE_TC_LEN_W-1:0] first_len;
  wire [READS*`LFE_FTQ_IDX_W-1:0] read_idx_q;
  wire [READS-1:0] read_partial;

  genvar port;
  genvar rec;
  genvar lane;
  generate
    for (port = 0; port < READS; port = port + 1) begin : gen_read
      wire [BLK_W-1:0] blk = read_blk[port*BLK_W+:BLK_W];
      wire [`LFE_TC_LEN_W-1:0] blk_len = blk[`LFE_BLK_TLEN_LSB+:`LFE_TC_LEN_W];

      assign read_set[port*`LFE_TC_SET_W+:`LFE_TC_SET_W] = blk[`LFE_BLK_TSET_LSB+:`LFE_TC_SET_W];
      assign read_way[port*`LFE_TC_WAY_W+:`LFE_TC_WAY_W] = blk[`LFE_BLK_TWAY_LSB+:`LFE_TC_WAY_W];
      assign read_name[port*`LFE_TC_NAME_W+:`LFE_TC_NAME_W] = {
        blk[`LFE_BLK_TPATH_LSB+:`LFE_TC_PATH_W], blk[`LFE_BLK_START_LSB+1+:`LFE_VA_W-1]
      };
      assign read_mark[port] = blk[`LFE_BLK_TMARK_BIT];

      // taken transfers inside the block, by slot
      wire [LANES-1:0] rec_taken[0:`LFE_XRECS-1];

      for (rec = 0; rec < `LFE_XRECS; rec = rec + 1) begin : gen_rec
        localparam integer REC_LSB = `LFE_BLK_XREC_LSB + rec * `LFE_XREC_W;
        wire rec_valid = blk[REC_LSB+`LFE_XREC_VALID_BIT];
        wire rec_taken_bit = blk[REC_LSB+`LFE_XREC_TAKEN_BIT];
        wire [`LFE_XREC_POS_W-1:0] rec_pos = blk[REC_LSB+`LFE_XREC_POS_LSB+:`LFE_XREC_POS_W];
        genvar slot;
        for (slot = 0; slot < LANES; slot = slot + 1) begin : gen_slot
          localparam [`LFE_XREC_POS_W-1:0] SLOT_POS = slot;
          assign rec_taken[rec][slot] = rec_valid & rec_taken_bit & (rec_pos == SLOT_POS);
        end
      end

      // lanes of the block, its exit and the direction after each lane
      reg [LANES-1:0] lane_valid;
      reg [LANES-1:0] lane_last;
      reg [LANES-1:0] lane_taken;

      always @* begin : lane_masks
        integer index;
        integer slot_index;
        lane_taken = {LANES{1'b0}};
        for (index = 0; index < `LFE_XRECS; index = index + 1) begin
          lane_taken = lane_taken | rec_taken[index];
        end
        for (slot_index = 0; slot_index < LANES; slot_index = slot_index + 1) begin
          lane_valid[slot_index] = slot_index[`LFE_TC_LEN_W-1:0] < blk_len;
          lane_last[slot_index]  = slot_index[`LFE_TC_LEN_W-1:0] + 1'b1 == blk_len;
          if (lane_last[slot_index]) lane_taken[slot_index] = blk[`LFE_BLK_TAKEN_BIT];
        end
      end

      reg [`LFE_FTQ_IDX_W-1:0] idx_reg;
      reg [LANES-1:0] valid_reg;
      reg [LANES-2:0] last_reg;  // the top lane is always an exit
      reg [LANES-1:0] taken_reg;
      reg [`LFE_VA_W-1:0] next_reg;
      reg partial_reg;

      always @(posedge clk) begin
        if (read_issue[port]) begin
          idx_reg     <= read_idx[port*`LFE_FTQ_IDX_W+:`LFE_FTQ_IDX_W];
          valid_reg   <= lane_valid;
          last_reg    <= lane_last[LANES-2:0];
          taken_reg   <= lane_taken;
          next_reg    <= blk[`LFE_BLK_NEXT_LSB+:`LFE_VA_W];
          partial_reg <= blk[`LFE_BLK_TPARTIAL_BIT];
        end
      end

      assign read_valid[port*LANES+:LANES] = valid_reg;

      // the first block's length places the second block's lanes
      if (port == 0) begin : gen_first_len
        reg [`LFE_TC_LEN_W-1:0] len_reg;
        always @(posedge clk) begin
          if (read_issue[0]) len_reg <= blk_len;
        end
        assign first_len = len_reg;
      end
      assign read_idx_q[port*`LFE_FTQ_IDX_W+:`LFE_FTQ_IDX_W] = idx_reg;
      assign read_partial[port] = partial_reg;

      // TRACE MICRO-OPS
      // Every lane but the exit is followed by the next lane, so its predicted target is that
      // lane's PC whether the transfer is taken or not.
      wire [`LFE_TC_UOPS*TCU_W-1:0] uops = read_uops[port*`LFE_TC_UOPS*TCU_W+:`LFE_TC_UOPS*TCU_W];

      for (lane = 0; lane < LANES; lane = lane + 1) begin : gen_lane
        localparam [`LFE_SLOT_W-1:0] SLOT_ID = lane;
        wire [TCU_W-1:0] stored = uops[lane*TCU_W+:TCU_W];
        wire [`LFE_VA_W-1:0] lane_pc = {stored[`LFE_TCU_PC_LSB+:`LFE_VA_W-1], 1'b0};
        wire [`LFE_VA_W-1:0] lane_target;

        if (lane == LANES - 1) begin : gen_exit
          assign lane_target = next_reg;
        end else begin : gen_inner
          wire [`LFE_VA_W-2:0] follower_pc = uops[(lane+1)*TCU_W+`LFE_TCU_PC_LSB+:`LFE_VA_W-1];
          assign lane_target = last_reg[lane] ? next_reg : {follower_pc, 1'b0};
        end

        assign read_lane[(port*LANES+lane)*PDI_W+:PDI_W] = {
          1'b0,
          `LFE_EXC_NONE,
          lane_target,
          taken_reg[lane],
          stored[`LFE_TCU_RVC_BIT],
          stored[`LFE_TCU_INSTR_LSB+:`LFE_INSTR_W],
          SLOT_ID,
          idx_reg,
          lane_pc
        };
      end
    end
  endgenerate

  assign tc_rd_valid  = trc_issue;
  assign tc_rd_set    = read_set[0+:`LFE_TC_SET_W];
  assign tc_rd_way    = read_way[0+:`LFE_TC_WAY_W];
  assign tc_rd_name   = read_name[0+:`LFE_TC_NAME_W];
  assign tc_rd_mark   = read_mark[0];

  assign tc_rdb_valid = trc_pair;
  assign tc_rdb_set   = read_set[`LFE_TC_SET_W+:`LFE_TC_SET_W];
  assign tc_rdb_way   = read_way[`LFE_TC_WAY_W+:`LFE_TC_WAY_W];
  assign tc_rdb_name  = read_name[`LFE_TC_NAME_W+:`LFE_TC_NAME_W];
  assign tc_rdb_mark  = read_mark[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      trc_pend_reg  <= 1'b0;
      trc2_pend_reg <= 1'b0;
    end else begin
      trc_pend_reg  <= trc_issue;
      trc2_pend_reg <= trc_pair;
    end
  end

  // DELIVERY
  // The second block goes only behind the first, because a failed first read restarts
  // prediction at the first block and so squashes the second.
  wire trc_deliver = trc_pend_reg & tc_rd_ok & ~flush;
  wire trc_raise = trc_pend_reg & ~tc_rd_ok & ~flush;
  wire trc2_deliver = trc2_pend_reg & tc_rdb_ok & trc_deliver;
  wire trc2_raise = trc2_pend_reg & ~tc_rdb_ok & trc_deliver;

  // PACKED GROUP
  // The second block's lanes follow the first block's last lane. The first block's length is
  // a register, so only the late read results pass through the lane select.
  localparam integer PACK_W = $clog2(`LFE_UOPQ_IN) + 1;
  localparam integer LANE_W = $clog2(LANES);
  wire [LANES-1:0] first_valid = read_valid[0+:LANES];
  wire [LANES-1:0] second_valid = read_valid[LANES+:LANES];
  wire [LANES*PDI_W-1:0] second_lanes = read_lane[LANES*PDI_W+:LANES*PDI_W];
  reg [`LFE_UOPQ_IN-1:0] pack_valid;
  reg [`LFE_UOPQ_IN*PDI_W-1:0] pack_lane;

  always @* begin : pack_proc
    integer out;
    reg [PACK_W-1:0] out_pos;
    reg [PACK_W-1:0] second;
    for (out = 0; out < `LFE_UOPQ_IN; out = out + 1) begin
      out_pos = out[PACK_W-1:0];
      second  = out_pos - {{(PACK_W - `LFE_TC_LEN_W) {1'b0}}, first_len};
      if (out_pos < {{(PACK_W - `LFE_TC_LEN_W) {1'b0}}, first_len}) begin
        pack_valid[out] = trc_deliver & first_valid[out%LANES];
        pack_lane[out*PDI_W+:PDI_W] = read_lane[(out%LANES)*PDI_W+:PDI_W];
      end else if (second < LANES[PACK_W-1:0]) begin
        pack_valid[out] = trc2_deliver & second_valid[second[LANE_W-1:0]];
        pack_lane[out*PDI_W+:PDI_W] = second_lanes[second[LANE_W-1:0]*PDI_W+:PDI_W];
      end else begin
        pack_valid[out] = 1'b0;
        pack_lane[out*PDI_W+:PDI_W] = {PDI_W{1'b0}};
      end
    end
  end

  assign trace_pd_valid = pack_valid;
  assign trace_pd_lane  = pack_lane;
  assign trace2_valid   = trc2_deliver;
  assign trace2_idx     = read_idx_q[`LFE_FTQ_IDX_W+:`LFE_FTQ_IDX_W];

  // NAME-MISMATCH REDIRECT
  always @(posedge clk) begin
    if (!rst_n) trc_rdr_valid_reg <= 1'b0;
    else trc_rdr_valid_reg <= trc_raise | trc2_raise;
  end

  always @(posedge clk) begin
    if (trc_raise) trc_rdr_idx_reg <= read_idx_q[0+:`LFE_FTQ_IDX_W];
    else if (trc2_raise) trc_rdr_idx_reg <= read_idx_q[`LFE_FTQ_IDX_W+:`LFE_FTQ_IDX_W];
  end

  assign trc_rdr_valid = trc_rdr_valid_reg;
  assign trc_rdr_idx   = trc_rdr_idx_reg;

  // FILL GAP
  always @(posedge clk) begin
    if (!rst_n) gap_reg <= 1'b0;
    else if (trc_deliver) gap_reg <= 1'b1;
    else if (f3_valid) gap_reg <= 1'b0;
  end

  assign fl_gap = gap_reg;

  // EVENTS
  assign tc_hit_event = trc_deliver;
  assign tc_partial_event = trc_deliver & read_partial[0];
  assign tc_hit2_event = trc2_deliver;
  assign tc_partial2_event = trc2_deliver & read_partial[1];

endmodule
