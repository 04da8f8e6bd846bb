// Trace-line writer: a read-modify-write of the tag set, then one data-array write.
`include "lfe_defs.vh"
`include "lfe_tcache_desc.vh"

module lfe_tcache_write (
    input wire clk,
    input wire rst_n,

    // clears and kills of this cycle
    input wire                     tc_disable,
    input wire                     clear_now,
    input wire                     kill_valid,
    input wire [`LFE_IC_SET_W-1:0] kill_set,
    input wire [`LFE_IC_WAY_W-1:0] kill_way,

    // fill line
    input  wire                  wr_valid,
    output wire                  wr_ready,
    input  wire [`LFE_TFL_W-1:0] wr_line,
    output wire                  wr_abort,

    // tag/descriptor writes, beside the lookup
    input  wire                      lk_prio,
    input  wire                      tag_hold,
    output wire                      tag_we,
    output wire [ `LFE_TC_SET_W-1:0] tag_set,
    output wire [ `LFE_TC_WAY_W-1:0] tag_way,
    output wire [  `LFE_TC_WAYS-1:0] tag_partner,
    output wire [    `LFE_TCD_W-1:0] tag_wdata,
    output wire [`LFE_TC_HASH_W-1:0] tag_hash,
    output wire [`LFE_TC_PATH_W-1:0] tag_path,

    // state of the set being written
    input wire [              `LFE_TC_WAYS-1:0] set_valid,
    input wire [              `LFE_TC_WAYS-1:0] set_young,
    input wire [            `LFE_TC_PLRU_W-1:0] set_plru,
    input wire [`LFE_TC_WAYS*`LFE_TC_HASH_W-1:0] set_hash,
    input wire [`LFE_TC_WAYS*`LFE_TC_PATH_W-1:0] set_path,

    // data port, where fetch reads win
    input  wire                                  rd_valid,
    output wire                                  data_we,
    output wire                                  data_commit,
    output wire [            `LFE_TC_LINE_W-1:0] data_line,
    output wire [                `LFE_TCW_W-1:0] data_wdata,
    output wire [`LFE_TC_SRCS*`LFE_TC_SRC_W-1:0] data_src
);

  // WIDTHS
  localparam integer WAYS = `LFE_TC_WAYS;
  localparam integer WAY_W = `LFE_TC_WAY_W;
  localparam integer SET_W = `LFE_TC_SET_W;
  localparam integer TAG_W = `LFE_TC_TAG_W;
  localparam integer CTX_W = `LFE_CTX_W;
  localparam integer PATH_W = `LFE_TC_PATH_W;
  localparam integer LEN_W = `LFE_TC_LEN_W;
  localparam integer SLOT_W = `LFE_TC_SLOT_W;
  localparam integer XFER_W = `LFE_XFER_W;
  localparam integer HBITS_W = `LFE_GHIST_BITS;
  localparam integer PC_W = `LFE_VA_W - 1;
  localparam integer RECS = `LFE_XRECS;
  localparam integer TXR_W = `LFE_TXR_W;
  localparam integer TCR_W = `LFE_TCR_W;
  localparam integer SRCS = `LFE_TC_SRCS;
  localparam integer SRC_W = `LFE_TC_SRC_W;
  localparam integer IC_SET_W = `LFE_IC_SET_W;
  localparam integer DESC_W = `LFE_TCD_W;
  localparam integer NAME_W = `LFE_TC_NAME_W;
  localparam integer UOPS_W = `LFE_TC_UOPS * `LFE_TCU_W;

  localparam integer HASH_W = `LFE_TC_HASH_W;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_WRITE = 2'd1;  // way chosen and its tag RAM written
  localparam [1:0] ST_DATA = 2'd2;  // data write waits for a cycle without a fetch read

  localparam [2:0] TERM_NONE = 3'd3;
  localparam [LEN_W-1:0] LEN_ONE = {{(LEN_W - 1) {1'b0}}, 1'b1};

  // STATE
  reg  [           1:0] state_reg;
  reg  [`LFE_TFL_W-1:0] line_reg;
  reg  [     WAY_W-1:0] way_reg;
  reg  [     SET_W-1:0] set_reg;
  reg  [    HASH_W-1:0] hash_reg;

  wire                  idle = (state_reg == ST_IDLE);

  // SOURCE KILLS
  function src_killed;
    input [SRCS*SRC_W-1:0] srcs;
    input [IC_SET_W-1:0] set;
    input [`LFE_IC_WAY_W-1:0] way;
    integer src_index;
    begin
      src_killed = 1'b0;
      for (src_index = 0; src_index < SRCS; src_index = src_index + 1) begin
        if (srcs[src_index*SRC_W] && (srcs[src_index*SRC_W+1+:IC_SET_W] == set) &&
            (srcs[src_index*SRC_W+1+IC_SET_W+:`LFE_IC_WAY_W] == way)) begin
          src_killed = 1'b1;
        end
      end
    end
  endfunction

  wire [SRCS*SRC_W-1:0] line_src = line_reg[`LFE_TFL_SRC_LSB+:SRCS*SRC_W];
  wire in_killed = kill_valid && src_killed(
      wr_line[`LFE_TFL_SRC_LSB+:SRCS*SRC_W], kill_set, kill_way
  );
  wire own_killed = kill_valid && src_killed(line_src, kill_set, kill_way);

  // ACCEPT
  // A line that arrives while the chicken bit is set, or in a cycle that clears or kills
  // it, is taken and dropped, so the fill queue drains.
  assign wr_ready = rst_n && (idle || tc_disable);
  wire take = wr_valid && wr_ready && idle && !tc_disable && !clear_now && !in_killed;
  wire cancel = !idle && (clear_now || own_killed);

  assign wr_abort = cancel;

  // LINE FIELDS
  wire [PATH_W-1:0] path = line_reg[`LFE_TFL_NAME_LSB+PC_W+:PATH_W];
  wire [ CTX_W-1:0] ctx = line_reg[`LFE_TFL_CTX_LSB+:CTX_W];
  wire [ LEN_W-1:0] len = line_reg[`LFE_TFL_LEN_LSB+:LEN_W];
  wire [  PC_W-1:0] next = line_reg[`LFE_TFL_NEXT_LSB+:PC_W];
  wire [ TAG_W-1:0] tag = line_reg[`LFE_TFL_NAME_LSB+SET_W+:TAG_W];

  // The set index and the start fold are formed from the offered line and loaded with it,
  // because the way choice that follows them ends in the FTQ's stale marks.
  wire [  PC_W-1:0] offer_start = wr_line[`LFE_TFL_NAME_LSB+:PC_W];
  wire [ CTX_W-1:0] offer_ctx = wr_line[`LFE_TFL_CTX_LSB+:CTX_W];
  wire [ SET_W-1:0] offer_set = offer_start[SET_W-1:0] ^ offer_start[2*SET_W-1:SET_W];

  assign tag_set = set_reg;

  // DESCRIPTOR
  reg     [      RECS-1:0] rec_valid;
  reg     [      RECS-1:0] rec_taken;
  reg     [    SLOT_W-1:0] rec_slot  [0:RECS-1];
  reg     [      PC_W-1:0] rec_target[0:RECS-1];
  reg     [      PC_W-1:0] rec_fall  [0:RECS-1];
  reg     [           3:0] rec_end   [0:RECS-1];
  reg     [RECS*TCR_W-1:0] rec_bits;
  reg     [           2:0] term;
  integer                  rec_index;

  always @* begin
    term = TERM_NONE;
    for (rec_index = 0; rec_index < RECS; rec_index = rec_index + 1) begin
      rec_valid[rec_index] = line_reg[`LFE_TFL_XR_LSB+rec_index*TXR_W+`LFE_TXR_VALID_BIT];
      rec_taken[rec_index] = line_reg[`LFE_TFL_XR_LSB+rec_index*TXR_W+`LFE_TXR_TAKEN_BIT];
      rec_slot[rec_index] = line_reg[`LFE_TFL_XR_LSB+rec_index*TXR_W+`LFE_TXR_SLOT_LSB+:SLOT_W];
      rec_target[rec_index] = line_reg[`LFE_TFL_XR_LSB+rec_index*TXR_W+`LFE_TXR_TARGET_LSB+:PC_W];
      rec_fall[rec_index] = line_reg[`LFE_TFL_XR_LSB+rec_index*TXR_W+`LFE_TXR_FALL_LSB+:PC_W];
      rec_end[rec_index] = line_reg[`LFE_TFL_XR_LSB+rec_index*TXR_W+`LFE_TXR_END_LSB+:4];
      rec_bits[rec_index*TCR_W+`LFE_TCR_VALID_BIT] = rec_valid[rec_index];
      rec_bits[rec_index*TCR_W+`LFE_TCR_SLOT_LSB+:SLOT_W] = rec_slot[rec_index];
      rec_bits[rec_index*TCR_W+`LFE_TCR_KIND_LSB+:XFER_W] =
          line_reg[`LFE_TFL_XR_LSB+rec_index*TXR_W+`LFE_TXR_KIND_LSB+:XFER_W];
      rec_bits[rec_index*TCR_W+`LFE_TCR_TAKEN_BIT] = rec_taken[rec_index];
      rec_bits[rec_index*TCR_W+`LFE_TCR_HBITS_LSB+:HBITS_W] =
          line_reg[`LFE_TFL_XR_LSB+rec_index*TXR_W+`LFE_TXR_HBITS_LSB+:HBITS_W];
      if (rec_valid[rec_index] && ({1'b0, rec_slot[rec_index]} + LEN_ONE == len)) begin
        term = rec_index[2:0];
      end
    end
  end

  // The exit record is the one on the last micro-op. Every record before it is embedded, and
  // an embedded branch stores the address of its other direction. An embedded call stores its
  // return address in a field that no branch of the line needs: record 0's in ALT1, and
  // record 1's in ALT0 after a call in record 0, else in ALT1. A call or jal taken as
  // unconditional has its fall-through as the other direction.
  reg [PC_W-1:0] exit_fall;
  reg [PC_W-1:0] exit_target;
  reg [3:0] exit_end;

  always @* begin
    case (term)
      3'd0: begin
        exit_fall   = rec_fall[0];
        exit_target = rec_target[0];
        exit_end    = rec_end[0];
      end
      3'd1: begin
        exit_fall   = rec_fall[1];
        exit_target = rec_target[1];
        exit_end    = rec_end[1];
      end
      3'd2: begin
        exit_fall   = rec_fall[2];
        exit_target = rec_target[2];
        exit_end    = rec_end[2];
      end
      default: begin
        exit_fall   = next;
        exit_target = {PC_W{1'b0}};
        exit_end    = 4'd0;
      end
    endcase
  end
  wire [PC_W-1:0] alt_0 = rec_taken[0] ? rec_fall[0] : rec_target[0];
  wire [PC_W-1:0] alt_1 = rec_taken[1] ? rec_fall[1] : rec_target[1];
  wire first_call = (line_reg[`LFE_TFL_XR_LSB+`LFE_TXR_KIND_LSB+:XFER_W] == `LFE_XFER_CALL);
  wire first_cond = (line_reg[`LFE_TFL_XR_LSB+`LFE_TXR_KIND_LSB+:XFER_W] == `LFE_XFER_COND);
  wire first_embedded = rec_valid[0] && first_cond && (term != 3'd0);
  wire c0_rec = !first_embedded;
  wire [LEN_W-1:0] len_1 = {1'b0, rec_slot[1]} + LEN_ONE;
  wire [LEN_W-1:0] len_0 = c0_rec ? len_1 : {1'b0, rec_slot[0]} + LEN_ONE;

  reg [DESC_W-1:0] desc;

  always @* begin
    desc = {DESC_W{1'b0}};
    desc[`LFE_TCD_TAG_LSB+:TAG_W] = tag;
    desc[`LFE_TCD_CTX_LSB+:CTX_W] = ctx;
    desc[`LFE_TCD_PATH_LSB+:PATH_W] = path;
    desc[`LFE_TCD_LEN_LSB+:LEN_W] = len;
    desc[`LFE_TCD_REC_LSB+:RECS*TCR_W] = rec_bits;
    desc[`LFE_TCD_END_LSB+:4] = exit_end;
    desc[`LFE_TCD_FALL_LSB+:PC_W] = exit_fall;
    desc[`LFE_TCD_TARGET_LSB+:PC_W] = exit_target;
    desc[`LFE_TCD_ALT0_LSB+:PC_W] = c0_rec ? alt_1 : alt_0;
    desc[`LFE_TCD_ALT1_LSB+:PC_W] = first_call ? alt_0 : alt_1;
    desc[`LFE_TCD_TERM_LSB+:2] = term[1:0];
    desc[`LFE_TCD_C0REC_BIT] = c0_rec;
    desc[`LFE_TCD_LEN0_LSB+:LEN_W] = len_0;
    desc[`LFE_TCD_LEN1_LSB+:LEN_W] = len_1;
  end

  // WAY CHOICE
  // The older of two lines with the same start and context, then an invalid way, then the
  // tree's victim. A single line with the same start is kept by taking the other way of the
  // victim's pair instead. Starts are compared through a fold of tag and context kept in flops
  // for every line, so the writer never reads the array. Two starts that fold alike are
  // treated as one start, which changes the victim or drops a line of the same path.
  function [HASH_W-1:0] start_fold;
    input [TAG_W-1:0] fold_tag;
    input [CTX_W-1:0] fold_ctx;
    reg [10*HASH_W-1:0] bits;
    integer part;
    begin
      bits = {{(10 * HASH_W - TAG_W - CTX_W) {1'b0}}, fold_ctx, fold_tag};
      start_fold = {HASH_W{1'b0}};
      for (part = 0; part < 10; part = part + 1) begin
        start_fold = start_fold ^ bits[part*HASH_W+:HASH_W];
      end
    end
  endfunction

  wire [HASH_W-1:0] offer_hash = start_fold(offer_start[PC_W-1:SET_W], offer_ctx);
  wire [HASH_W-1:0] line_hash = hash_reg;

  reg [WAYS-1:0] start_match;
  reg [WAYS-1:0] name_match;
  reg [WAY_W-1:0] old_way;
  reg [WAY_W-1:0] pair_way;
  reg [WAY_W-1:0] free_way;
  reg name_any;
  reg old_any;
  reg pair_any;
  reg pair_two;
  reg free_any;
  integer way_index;

  always @* begin
    old_way  = {WAY_W{1'b0}};
    pair_way = {WAY_W{1'b0}};
    free_way = {WAY_W{1'b0}};
    name_any = 1'b0;
    old_any  = 1'b0;
    pair_any = 1'b0;
    pair_two = 1'b0;
    free_any = 1'b0;
    for (way_index = WAYS - 1; way_index >= 0; way_index = way_index - 1) begin
      start_match[way_index] = set_valid[way_index] &&
          (set_hash[way_index*HASH_W+:HASH_W] == line_hash);
      name_match[way_index] = start_match[way_index] &&
          (set_path[way_index*PATH_W+:PATH_W] == path);
      if (name_match[way_index]) begin
        name_any = 1'b1;
      end
      if (start_match[way_index] && !set_young[way_index]) begin
        old_any = 1'b1;
        old_way = way_index[WAY_W-1:0];
      end
      if (start_match[way_index]) begin
        pair_two = pair_any;
        pair_any = 1'b1;
        pair_way = way_index[WAY_W-1:0];
      end
      if (!set_valid[way_index]) begin
        free_any = 1'b1;
        free_way = way_index[WAY_W-1:0];
      end
    end
  end

  // Tree bits point at the victim: bit 0 picks the half, bits 1 and 2 the pair inside the
  // lower and upper half, bits 3 to 6 the way inside pairs 0 to 3.
  wire tree_half = set_plru[0];
  wire tree_pair = tree_half ? set_plru[2] : set_plru[1];
  wire [1:0] pair_index = {tree_half, tree_pair};
  wire [WAY_W-1:0] tree_way = {pair_index, set_plru[3+pair_index]};
  wire [WAY_W-1:0] victim_way = {pair_index, set_plru[3+pair_index] ^ start_match[tree_way]};

  reg [WAY_W-1:0] way_choice;

  always @* begin
    if (pair_two) way_choice = old_any ? old_way : pair_way;
    else if (free_any) way_choice = free_way;
    else way_choice = victim_way;
  end

  assign tag_way = way_choice;
  assign tag_partner = start_match & ~({{(WAYS - 1) {1'b0}}, 1'b1} << way_choice);
  assign tag_hash = line_hash;
  assign tag_path = path;

  // TAG PORT
  // Each way has its own tag RAM, so a write needs no read and goes ahead beside a lookup,
  // which then does not see the written way. The write keeps off a prioritised lookup and a
  // write hold. A line whose name the set already holds is dropped instead of rewritten,
  // because the rewrite would clear a line in use and mark every FTQ entry that names it.
  // lk_prio comes only with lk_valid and settles long before it, so the port test reads
  // lk_prio alone. This keeps P1's late lookup decision off the change vector.
  wire tag_go = (state_reg == ST_WRITE) && !tag_hold && !lk_prio;

  assign tag_we = tag_go && !name_any;
  assign tag_wdata = desc;

  // DATA PORT
  // A data write in a kill cycle sets no valid bit. It is repeated unless the kill names one
  // of the line's own sources.
  assign data_we = (state_reg == ST_DATA) && !rd_valid;
  assign data_commit = data_we && !kill_valid && !clear_now;
  assign data_line = {tag_set, way_reg};
  assign data_src = line_src;

  generate
    if (`LFE_TCW_W > `LFE_TCW_USED_W) begin : g_data_pad
      assign data_wdata[`LFE_TCW_W-1:`LFE_TCW_USED_W] = {(`LFE_TCW_W - `LFE_TCW_USED_W) {1'b0}};
    end
  endgenerate
  assign data_wdata[`LFE_TCW_UOP_LSB+:UOPS_W]  = line_reg[`LFE_TFL_UOP_LSB+:UOPS_W];
  assign data_wdata[`LFE_TCW_NAME_LSB+:NAME_W] = line_reg[`LFE_TFL_NAME_LSB+:NAME_W];

  // SEQUENCE
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: if (take) state_reg <= ST_WRITE;
        ST_WRITE: begin
          if (cancel) state_reg <= ST_IDLE;
          else if (tag_we) state_reg <= ST_DATA;
          else if (tag_go) state_reg <= ST_IDLE;
        end
        default: begin
          if (cancel || data_commit) state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // The line register loads the offered line in every idle cycle, to keep the ports and the
  // reset off the enable of its wide register. It is read only while a write is in progress
  // and takes no reset.
  always @(posedge clk) begin
    if (idle) begin
      line_reg <= wr_line;
      set_reg  <= offer_set;
      hash_reg <= offer_hash;
    end
    if (tag_we) begin
      way_reg <= way_choice;
    end
  end

endmodule
