// F2 predecode: instruction boundaries, RVC expansion, prediction check and the F2/F3 register.
`include "lfe_defs.vh"

module lfe_predecode (
    input wire clk,
    input wire rst_n,

    // flushes
    input wire be_flush,
    input wire rep_valid,

    // fetch buffer head
    input  wire                      fb_valid,
    output wire                      fb_pop,
    input  wire [`LFE_FTQ_IDX_W-1:0] fb_ftq_idx,
    input  wire [     `LFE_VA_W-1:0] fb_start_pc,
    input  wire [   `LFE_HOFF_W-1:0] fb_end_hoff,
    input  wire                      fb_taken,
    input  wire [   `LFE_XFER_W-1:0] fb_kind,
    input  wire [     `LFE_VA_W-1:0] fb_next_pc,
    // Every address is formed from the block start, whose window is the first window of the
    // block, and a continuation is always the next window.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `LFE_VA_W-1:0] fb_win_va,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      fb_cont,
    input  wire                      fb_last,
    input  wire [    `LFE_EXC_W-1:0] fb_exc,
    input  wire [`LFE_IC_HALF_W-1:0] fb_data,
    input  wire                      fb_src_valid,
    input  wire [ `LFE_IC_SET_W-1:0] fb_src_set,
    input  wire [ `LFE_IC_WAY_W-1:0] fb_src_way,
    input  wire                      fb_unfit,

    // trace kill broadcast and trace clear
    input wire                     kill_valid,
    input wire [`LFE_IC_SET_W-1:0] kill_set,
    input wire [`LFE_IC_WAY_W-1:0] kill_way,
    input wire                     tc_clear,

    // queue credit
    input wire [`LFE_UOPQ_CNT_W-1:0] uopq_free,

    // group to F3
    output wire [           `LFE_LANES-1:0] pd_valid,
    output wire [`LFE_LANES*`LFE_PDI_W-1:0] pd_lane,
    output wire                             pd_src_valid,
    output wire [        `LFE_IC_SET_W-1:0] pd_src_set,
    output wire [        `LFE_IC_WAY_W-1:0] pd_src_way,
    output wire                             pd_unfit,

    // decode redirect
    output wire                      dec_rdr_valid,
    output wire [`LFE_FTQ_IDX_W-1:0] dec_rdr_idx,
    output wire [   `LFE_SLOT_W-1:0] dec_rdr_slot,
    output wire                      dec_rdr_at,
    output wire [     `LFE_VA_W-1:0] dec_rdr_pc,
    output wire [     `LFE_VA_W-1:0] dec_rdr_target,
    output wire [   `LFE_HOFF_W-1:0] dec_rdr_end_hoff,
    output wire                      dec_rdr_taken,
    output wire [   `LFE_XFER_W-1:0] dec_rdr_kind
);

  localparam integer HALVES = `LFE_WIN_HALVES;
  localparam integer HALF_W = `LFE_INSTR_W / 2;
  localparam integer POS_W = `LFE_WIN_OFF_W - 1;  // halfword position in the window
  localparam integer LANES = `LFE_LANES;
  localparam integer LANE_W = 3;
  localparam integer WIN_W = `LFE_VA_W - `LFE_WIN_OFF_W;  // window number
  localparam integer NEAR_W = 21;  // reach of jal, which covers branches
  localparam integer FAR_W = `LFE_VA_W - NEAR_W;
  localparam [POS_W-1:0] LAST_POS = {POS_W{1'b1}};
  localparam [`LFE_WIN_OFF_W-1:0] STRADDLE_END = 2;  // straddler end in the next window
  localparam integer GROUP_ENTRIES = 2 * LANES;  // groups in F2 and F3
  localparam [`LFE_UOPQ_CNT_W-1:0] GROUP_CREDIT = GROUP_ENTRIES[`LFE_UOPQ_CNT_W-1:0];

  localparam [6:0] OPC_BRANCH = 7'b1100011;
  localparam [6:0] OPC_JALR = 7'b1100111;
  localparam [6:0] OPC_JAL = 7'b1101111;
  localparam [4:0] X1 = 5'd1;
  localparam [4:0] X5 = 5'd5;

  // far-bit adjustment of a direct target
  localparam [1:0] FAR_SAME = 2'd0;
  localparam [1:0] FAR_UP = 2'd1;
  localparam [1:0] FAR_DOWN = 2'd2;

  // TRANSFER KIND
  // Only opcode, rd, funct3 and rs1 are needed.
  function [`LFE_XFER_W-1:0] transfer_kind;
    input [19:0] instr;
    reg rd_link;
    reg rs1_link;
    begin
      rd_link = (instr[11:7] == X1) || (instr[11:7] == X5);
      rs1_link = (instr[19:15] == X1) || (instr[19:15] == X5);
      transfer_kind = `LFE_XFER_NONE;
      case (instr[6:0])
        OPC_JAL: transfer_kind = rd_link ? `LFE_XFER_CALL : `LFE_XFER_JAL;
        OPC_JALR: begin
          if (instr[14:12] != 3'b000) transfer_kind = `LFE_XFER_NONE;
          else if (rd_link && rs1_link)
            transfer_kind = (instr[11:7] == instr[19:15]) ? `LFE_XFER_ICALL : `LFE_XFER_CORET;
          else if (rd_link) transfer_kind = `LFE_XFER_ICALL;
          else if (rs1_link) transfer_kind = `LFE_XFER_RET;
          else transfer_kind = `LFE_XFER_JALR;
        end
        OPC_BRANCH: if (instr[14:13] != 2'b01) transfer_kind = `LFE_XFER_COND;
        default: transfer_kind = `LFE_XFER_NONE;
      endcase
    end
  endfunction

  // SUM CHECK
  // Tests a + b == c from the carry that each bit of c needs, so the predecode check compares a
  // target without waiting for its carry chain.
  function sum_equal;
    input [`LFE_VA_W-1:0] a;
    input [`LFE_VA_W-1:0] b;
    input [`LFE_VA_W-1:0] c;
    reg [`LFE_VA_W-1:0] carry;
    begin
      carry = {
        (a[`LFE_VA_W-2:0] & b[`LFE_VA_W-2:0]) | ((a[`LFE_VA_W-2:0] ^ b[`LFE_VA_W-2:0]) &
                                                 ~c[`LFE_VA_W-2:0]),
        1'b0
      };
      sum_equal = (a ^ b ^ c) == carry;
    end
  endfunction

  // STATE
  reg phase_reg;  // second half of a block over eight instructions
  reg phase_next;
  reg drop_reg;  // decode redirect raised, drop until repair
  reg drop_next;

  reg carry_valid_reg;  // lower half of a straddling instruction
  reg carry_valid_next;
  reg [HALF_W-1:0] carry_half_reg;
  reg [`LFE_SLOT_W-1:0] carry_slot_reg;
  reg [`LFE_FTQ_IDX_W-1:0] carry_idx_reg;
  reg carry_src_valid_reg;
  reg [`LFE_IC_SET_W-1:0] carry_src_set_reg;
  reg [`LFE_IC_WAY_W-1:0] carry_src_way_reg;
  reg carry_unfit_reg;

  reg [`LFE_LANES-1:0] pd_valid_reg;
  reg [`LFE_LANES-1:0] pd_valid_next;
  reg [`LFE_PDI_W-1:0] pd_lane_reg[0:LANES-1];
  reg pd_src_valid_reg;
  reg [`LFE_IC_SET_W-1:0] pd_src_set_reg;
  reg [`LFE_IC_WAY_W-1:0] pd_src_way_reg;
  reg pd_unfit_reg;

  reg rdr_valid_reg;
  reg [`LFE_FTQ_IDX_W-1:0] rdr_idx_reg;
  reg [`LFE_SLOT_W-1:0] rdr_slot_reg;
  reg rdr_at_reg;
  reg [`LFE_VA_W-1:0] rdr_pc_reg;
  reg [`LFE_VA_W-1:0] rdr_target_reg;
  reg [`LFE_HOFF_W-1:0] rdr_end_hoff_reg;
  reg rdr_taken_reg;
  reg [`LFE_XFER_W-1:0] rdr_kind_reg;

  wire flush = be_flush | rep_valid;

  // WINDOW ADDRESSES
  // A continuation carries the start of its block, so its straddler sits at position 15 of the
  // window before it.
  wire [WIN_W-1:0] win = fb_start_pc[`LFE_VA_W-1:`LFE_WIN_OFF_W];
  wire [WIN_W-1:0] win_next = win + {{(WIN_W - 1) {1'b0}}, 1'b1};
  wire [FAR_W-1:0] far = fb_start_pc[`LFE_VA_W-1:NEAR_W];
  wire [FAR_W-1:0] far_up = far + {{(FAR_W - 1) {1'b0}}, 1'b1};
  wire [FAR_W-1:0] far_down = far - {{(FAR_W - 1) {1'b0}}, 1'b1};

  wire [POS_W-1:0] first_pos = fb_cont ? LAST_POS : fb_start_pc[`LFE_WIN_OFF_W-1:1];
  wire [HALVES-1:0] first_onehot = {{(HALVES - 1) {1'b0}}, 1'b1} << first_pos;
  wire [HALVES-1:0] beyond_first = {{(HALVES - 1) {1'b1}}, 1'b0} << first_pos;

  // PER-POSITION DECODE
  // Every halfword is treated as a possible instruction start. The chain below picks the real
  // starts, so expansion and target adders work in parallel with it.
  wire [HALVES-1:0] pos_rvc;
  wire [`LFE_INSTR_W-1:0] pos_instr[0:HALVES-1];
  wire [`LFE_HOFF_W-1:0] pos_end[0:HALVES-1];
  wire [`LFE_XFER_W-1:0] pos_kind[0:HALVES-1];
  wire [NEAR_W-1:0] pos_near[0:HALVES-1];
  wire [1:0] pos_far[0:HALVES-1];
  wire [HALVES-1:0] pos_jump_ok;  // direct target equals fb_next_pc
  wire [HALVES-1:0] pos_fall_ok;  // fall-through equals fb_next_pc

  genvar pos;
  generate
    for (pos = 0; pos < HALVES; pos = pos + 1) begin : gen_pos
      localparam [POS_W-1:0] POS_ID = pos;
      wire [      HALF_W-1:0] half = fb_data[pos*HALF_W+:HALF_W];
      wire [`LFE_INSTR_W-1:0] expanded;
      wire [      HALF_W-1:0] upper;
      wire                    compressed;

      lfe_rvc_expand u_rvc (
          .instr   (half),
          .expanded(expanded)
      );

      if (pos == HALVES - 1) begin : gen_straddle
        assign upper = fb_data[HALF_W-1:0];
        assign compressed = (half[1:0] != 2'b11) & ~fb_cont;
        assign pos_instr[pos] = fb_cont ? {upper, carry_half_reg} : expanded;
      end else begin : gen_inside
        assign upper = fb_data[(pos+1)*HALF_W+:HALF_W];
        assign compressed = half[1:0] != 2'b11;
        assign pos_instr[pos] = compressed ? expanded : {upper, half};
      end

      assign pos_rvc[pos]  = compressed;
      assign pos_end[pos]  = {1'b0, POS_ID} + (compressed ? 5'd1 : 5'd2);
      assign pos_kind[pos] = transfer_kind(pos_instr[pos][19:0]);

      // low target bits and the carry into the far bits
      wire [`LFE_INSTR_W-1:7] word = pos_instr[pos][`LFE_INSTR_W-1:7];
      wire jump_format = pos_instr[pos][3];
      wire [      NEAR_W-1:0] offset = jump_format ?
          {word[31], word[19:12], word[20], word[30:21], 1'b0} :
          {{8{word[31]}}, word[31], word[7], word[30:25], word[11:8], 1'b0};
      wire [NEAR_W-1:0] base = {fb_start_pc[NEAR_W-1:`LFE_WIN_OFF_W], POS_ID, 1'b0};
      wire [NEAR_W:0] sum = {1'b0, base} + {1'b0, offset};

      assign pos_near[pos] = sum[NEAR_W-1:0];
      assign pos_far[pos] = (sum[NEAR_W] == offset[NEAR_W-1]) ? FAR_SAME :
          sum[NEAR_W] ? FAR_UP : FAR_DOWN;

      wire [`LFE_VA_W-1:0] window_base = {win, {`LFE_WIN_OFF_W{1'b0}}};
      wire [`LFE_VA_W-1:0] start_pc = {win, POS_ID, 1'b0};
      wire [`LFE_VA_W-1:0] jump_offset = {{FAR_W{offset[NEAR_W-1]}}, offset};
      wire [`LFE_VA_W-1:0] end_offset = {
        {(`LFE_VA_W - `LFE_HOFF_W - 1) {1'b0}}, pos_end[pos], 1'b0
      };

      assign pos_jump_ok[pos] = sum_equal(start_pc, jump_offset, fb_next_pc);
      assign pos_fall_ok[pos] = sum_equal(window_base, end_offset, fb_next_pc);
    end
  endgenerate

  // INSTRUCTION STARTS AND SLOTS
  reg [HALVES-1:0] pos_start;
  reg [ POS_W-1:0] pos_rel   [0:HALVES-1];  // slot of a start within this bundle
  reg [   POS_W:0] start_count;

  always @* begin : starts
    integer h;
    pos_start[0] = first_onehot[0];
    for (h = 1; h < HALVES; h = h + 1) begin
      pos_start[h] = first_onehot[h] | (beyond_first[h] & (~pos_start[h-1] | pos_rvc[h-1]));
    end

    start_count = {(POS_W + 1) {1'b0}};
    for (h = 0; h < HALVES; h = h + 1) begin
      pos_rel[h]  = start_count[POS_W-1:0];
      start_count = start_count + {{POS_W{1'b0}}, pos_start[h]};
    end
  end

  // REAL BLOCK END
  // The block ends at its first jal, or at the predicted exit when the instruction ending there
  // is a transfer of the predicted kind, or at the last instruction of the window.
  reg [HALVES-1:0] pos_full;
  reg [HALVES-1:0] pos_jal;
  reg [HALVES-1:0] pos_pred;
  reg [HALVES-1:0] pos_last;
  reg [HALVES-1:0] upto_end;
  reg              end_seen;

  always @* begin : exits
    integer h;
    // Only a 32-bit instruction at position 15 of a first window is cut off.
    pos_full = pos_start;
    pos_full[HALVES-1] = pos_start[HALVES-1] & (pos_rvc[HALVES-1] | fb_cont);

    for (h = 0; h < HALVES; h = h + 1) begin
      pos_jal[h] = pos_full[h] & ((pos_kind[h] == `LFE_XFER_JAL) | (pos_kind[h] == `LFE_XFER_CALL));
      pos_pred[h] = pos_full[h] & (pos_end[h] == fb_end_hoff) & (pos_kind[h] == fb_kind) &
          (fb_kind != `LFE_XFER_NONE);
      pos_last[h] = pos_start[h] & pos_end[h][`LFE_HOFF_W-1];
    end
  end

  // Without a hit the block ends at the one instruction that reaches the window end, which is
  // the straddler when there is one.
  wire [HALVES-1:0] pos_hit = pos_jal | pos_pred;
  wire              hit_any = |pos_hit;
  wire [HALVES-1:0] first_hit = pos_hit & (~pos_hit + {{(HALVES - 1) {1'b0}}, 1'b1});
  wire [HALVES-1:0] end_sel = hit_any ? first_hit : pos_last;
  wire              end_straddle = ~hit_any & pos_start[HALVES-1] & ~pos_full[HALVES-1];

  always @* begin : block_mask
    integer h;
    end_seen = 1'b0;
    for (h = HALVES - 1; h >= 0; h = h - 1) begin
      end_seen = end_seen | end_sel[h];
      upto_end[h] = end_seen;
    end
  end

  wire [     HALVES-1:0] in_block = pos_full & upto_end;

  // fields of the last instruction
  reg  [      POS_W-1:0] end_pos;
  reg  [      POS_W-1:0] end_rel;
  reg  [`LFE_HOFF_W-1:0] end_hoff;
  reg  [`LFE_XFER_W-1:0] end_kind;
  reg  [     NEAR_W-1:0] end_near;
  reg  [            1:0] end_far;
  reg                    end_jal;
  reg                    end_pred;
  reg                    end_jump_ok;
  reg                    end_fall_ok;

  always @* begin : last_fields
    integer h;
    end_pos = {POS_W{1'b0}};
    end_rel = {POS_W{1'b0}};
    end_hoff = {`LFE_HOFF_W{1'b0}};
    end_kind = `LFE_XFER_NONE;
    end_near = {NEAR_W{1'b0}};
    end_far = FAR_SAME;
    end_jal = 1'b0;
    end_pred = 1'b0;
    end_jump_ok = 1'b0;
    end_fall_ok = 1'b0;
    for (h = 0; h < HALVES; h = h + 1) begin
      if (end_sel[h]) begin
        end_pos = end_pos | h[POS_W-1:0];
        end_rel = end_rel | pos_rel[h];
        end_hoff = end_hoff | pos_end[h];
        end_kind = end_kind | pos_kind[h];
        end_near = end_near | pos_near[h];
        end_far = end_far | pos_far[h];
        end_jal = end_jal | pos_jal[h];
        end_pred = end_pred | pos_pred[h];
        end_jump_ok = end_jump_ok | pos_jump_ok[h];
        end_fall_ok = end_fall_ok | pos_fall_ok[h];
      end
    end
  end

  // REAL EXIT
  // Kinds JALR to CORET share bit 2, and they keep the predicted target.
  wire end_indirect = end_kind[2];
  wire [`LFE_XFER_W-1:0] real_kind = (end_jal | end_pred) ? end_kind : `LFE_XFER_NONE;
  wire real_taken = end_jal | end_pred & (end_indirect | fb_taken);
  wire [`LFE_VA_W-1:0] fall_through = {
    end_hoff[`LFE_HOFF_W-1] ? win_next : win, end_hoff[POS_W-1:0], 1'b0
  };
  wire [      FAR_W-1:0] direct_far = (end_far == FAR_UP) ? far_up :
                                      (end_far == FAR_DOWN) ? far_down : far;
  wire [  `LFE_VA_W-1:0] real_target = ~real_taken ? fall_through :
                                        end_indirect ? fb_next_pc : {direct_far, end_near};

  // real_target == fb_next_pc, formed without the target adders
  wire target_ok = ~real_taken ? end_fall_ok : (end_indirect | end_jump_ok);
  wire mismatch = (end_hoff != fb_end_hoff) | (real_taken != fb_taken) | (real_kind != fb_kind) |
      ~target_ok;

  // BUNDLE CONTROL
  wire exc_mode = fb_exc != `LFE_EXC_NONE;
  wire carry_match = carry_valid_reg & (carry_idx_reg == fb_ftq_idx);
  wire cont_ok = ~fb_cont | carry_match;
  reg [HALVES-1:0] pos_rel_high;

  always @* begin : second_half
    integer h;
    for (h = 0; h < HALVES; h = h + 1) pos_rel_high[h] = pos_rel[h][POS_W-1];
  end

  wire needs_two = |(in_block & pos_rel_high);
  wire last_cycle = phase_reg | ~needs_two;
  wire bundle_done = exc_mode | fb_cont | last_cycle;

  wire [LANES-1:0] lane_valid;
  wire [LANES-1:0] group_mask = ~cont_ok ? {LANES{1'b0}} :
                                exc_mode ? {{(LANES - 1) {1'b0}}, 1'b1} : lane_valid;
  wire emit_any = |group_mask;
  wire credit_ok = uopq_free >= GROUP_CREDIT;
  wire advance = fb_valid & (drop_reg | ~emit_any | credit_ok);
  wire work = advance & ~drop_reg;
  wire emit = work & emit_any;

  assign fb_pop = advance & (drop_reg | bundle_done);

  wire raise = work & cont_ok & ~exc_mode & bundle_done & (end_straddle ? fb_last : mismatch);
  wire carry_load = work & ~exc_mode & ~fb_cont & last_cycle & end_straddle & ~fb_last;

  // LANES
  wire [`LFE_PDI_W-1:0] lane_pdi[0:LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : gen_lane
      localparam [LANE_W-1:0] LANE_ID = lane;
      wire [       POS_W-1:0] lane_rel = {phase_reg, LANE_ID};
      reg                     sel_any;
      reg  [       POS_W-1:0] sel_pos;
      reg  [`LFE_INSTR_W-1:0] sel_instr;
      reg                     sel_rvc;
      reg  [ `LFE_HOFF_W-1:0] sel_end;
      reg                     sel_last;

      always @* begin : select
        integer p;
        sel_any   = 1'b0;
        sel_pos   = {POS_W{1'b0}};
        sel_instr = {`LFE_INSTR_W{1'b0}};
        sel_rvc   = 1'b0;
        sel_end   = {`LFE_HOFF_W{1'b0}};
        sel_last  = 1'b0;
        for (p = 0; p < HALVES; p = p + 1) begin
          if (in_block[p] && (pos_rel[p] == lane_rel)) begin
            sel_any   = 1'b1;
            sel_pos   = sel_pos | p[POS_W-1:0];
            sel_instr = sel_instr | pos_instr[p];
            sel_rvc   = sel_rvc | pos_rvc[p];
            sel_end   = sel_end | pos_end[p];
            sel_last  = sel_last | end_sel[p];
          end
        end
      end

      assign lane_valid[lane] = sel_any;

      wire [`LFE_VA_W-1:0] lane_next = {
        sel_end[`LFE_HOFF_W-1] ? win_next : win, sel_end[POS_W-1:0], 1'b0
      };
      wire [`LFE_SLOT_W-1:0] lane_slot = fb_cont ? carry_slot_reg : lane_rel;

      wire [`LFE_PDI_W-1:0] normal_pdi = {
        1'b0,
        `LFE_EXC_NONE,
        sel_last ? real_target : lane_next,
        sel_last & real_taken,
        sel_rvc,
        sel_instr,
        lane_slot,
        fb_ftq_idx,
        win,
        sel_pos,
        1'b0
      };

      if (lane == 0) begin : gen_fault
        // A fault lane has no bytes. A fault on a continuation belongs to the straddler's
        // upper half, whose length is known, so it points past the full instruction.
        wire [`LFE_VA_W-1:0] fault_pc = fb_cont ? {win, LAST_POS, 1'b0} : fb_start_pc;
        wire [`LFE_VA_W-1:0] fault_next = fb_cont ? {win_next, STRADDLE_END} : fb_start_pc;
        wire [`LFE_PDI_W-1:0] fault_pdi = {
          fb_cont,
          fb_exc,
          fault_next,
          1'b0,
          1'b0,
          {`LFE_INSTR_W{1'b0}},
          fb_cont ? carry_slot_reg : {`LFE_SLOT_W{1'b0}},
          fb_ftq_idx,
          fault_pc
        };
        assign lane_pdi[lane] = exc_mode ? fault_pdi : normal_pdi;
      end else begin : gen_plain
        assign lane_pdi[lane] = normal_pdi;
      end
    end
  endgenerate

  // GROUP SIDEBAND
  // A straddler whose halves come from two installed lines can record only one, so it is
  // marked unfit.
  wire carry_kill = kill_valid & carry_valid_reg & carry_src_valid_reg &
      (carry_src_set_reg == kill_set) & (carry_src_way_reg == kill_way);
  wire carry_split = carry_src_valid_reg & fb_src_valid &
      ((carry_src_set_reg != fb_src_set) | (carry_src_way_reg != fb_src_way));
  wire group_src_valid = fb_cont ? fb_src_valid & carry_src_valid_reg : fb_src_valid;
  wire group_unfit = tc_clear | (fb_cont ? fb_unfit | carry_unfit_reg | carry_kill | carry_split :
      fb_unfit);

  // NEXT STATE
  always @* begin
    pd_valid_next = emit ? group_mask : {LANES{1'b0}};

    phase_next = phase_reg;
    if (flush) phase_next = 1'b0;
    else if (work & ~bundle_done) phase_next = 1'b1;
    else if (fb_pop) phase_next = 1'b0;

    drop_next = drop_reg;
    if (be_flush) drop_next = 1'b0;
    else if (raise) drop_next = 1'b1;
    else if (rep_valid) drop_next = 1'b0;

    carry_valid_next = carry_valid_reg;
    if (flush) carry_valid_next = 1'b0;
    else if (carry_load) carry_valid_next = 1'b1;
    else if (advance & fb_cont) carry_valid_next = 1'b0;
  end

  // CONTROL REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg        <= 1'b0;
      drop_reg         <= 1'b0;
      carry_valid_reg  <= 1'b0;
      pd_valid_reg     <= {LANES{1'b0}};
      pd_src_valid_reg <= 1'b0;
      pd_unfit_reg     <= 1'b0;
      rdr_valid_reg    <= 1'b0;
    end else begin
      phase_reg       <= phase_next;
      drop_reg        <= drop_next;
      carry_valid_reg <= carry_valid_next;
      pd_valid_reg    <= be_flush ? {LANES{1'b0}} : pd_valid_next;
      if (emit) begin
        pd_src_valid_reg <= group_src_valid;
        pd_unfit_reg     <= group_unfit;
      end
      rdr_valid_reg <= ~be_flush & raise;
    end
  end

  // CARRY
  always @(posedge clk) begin
    if (carry_load) begin
      carry_half_reg      <= fb_data[`LFE_IC_HALF_W-1-:HALF_W];
      carry_slot_reg      <= pos_rel[HALVES-1];
      carry_idx_reg       <= fb_ftq_idx;
      carry_src_valid_reg <= fb_src_valid;
      carry_src_set_reg   <= fb_src_set;
      carry_src_way_reg   <= fb_src_way;
      carry_unfit_reg     <= fb_unfit | tc_clear;
    end else if (carry_kill | tc_clear) begin
      carry_unfit_reg <= 1'b1;
    end
  end

  // GROUP AND REDIRECT PAYLOAD
  always @(posedge clk) begin : payload
    integer l;
    if (emit) begin
      for (l = 0; l < LANES; l = l + 1) pd_lane_reg[l] <= lane_pdi[l];
      pd_src_set_reg <= fb_src_set;
      pd_src_way_reg <= fb_src_way;
    end
    // The redirect fields are read only with dec_rdr_valid, so they load with every bundle
    // rather than behind raise, which comes late from the target compare.
    if (fb_valid) begin
      rdr_idx_reg      <= fb_ftq_idx;
      rdr_slot_reg     <= fb_cont ? carry_slot_reg : end_rel;
      rdr_at_reg       <= end_straddle;
      rdr_pc_reg       <= {win, end_pos, 1'b0};
      rdr_target_reg   <= end_straddle ? {win, end_pos, 1'b0} : real_target;
      rdr_end_hoff_reg <= end_hoff;
      rdr_taken_reg    <= real_taken;
      rdr_kind_reg     <= real_kind;
    end
  end

  // OUTPUTS
  // The kill and the trace clear also reach the group in F3, which the queue writes at the end
  // of this cycle.
  wire pd_kill = kill_valid & pd_src_valid_reg & (pd_src_set_reg == kill_set) &
      (pd_src_way_reg == kill_way);

  assign pd_valid     = pd_valid_reg;
  assign pd_src_valid = pd_src_valid_reg;
  assign pd_src_set   = pd_src_set_reg;
  assign pd_src_way   = pd_src_way_reg;
  assign pd_unfit     = pd_unfit_reg | pd_kill | tc_clear;

  genvar out_lane;
  generate
    for (out_lane = 0; out_lane < LANES; out_lane = out_lane + 1) begin : gen_out
      assign pd_lane[out_lane*`LFE_PDI_W+:`LFE_PDI_W] = pd_lane_reg[out_lane];
    end
  endgenerate

  assign dec_rdr_valid    = rdr_valid_reg;
  assign dec_rdr_idx      = rdr_idx_reg;
  assign dec_rdr_slot     = rdr_slot_reg;
  assign dec_rdr_at       = rdr_at_reg;
  assign dec_rdr_pc       = rdr_pc_reg;
  assign dec_rdr_target   = rdr_target_reg;
  assign dec_rdr_end_hoff = rdr_end_hoff_reg;
  assign dec_rdr_taken    = rdr_taken_reg;
  assign dec_rdr_kind     = rdr_kind_reg;

endmodule
