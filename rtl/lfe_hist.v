// Folded global histories of the six tagged TAGE tables.
`include "lfe_defs.vh"

module lfe_hist (
    input wire clk,
    input wire rst_n,

    // history ring, read for the bits that leave each table's history
    input wire [`LFE_GHIST_LEN-1:0] ring,

    // update: the block's pairs applied to a base state (repair or advance)
    input wire                        upd_valid,
    input wire [`LFE_GHIST_PTR_W-1:0] base_ptr,
    input wire [     `LFE_FOLD_W-1:0] base_fold,
    input wire [ `LFE_BLK_HCNT_W-1:0] upd_count,
    input wire [`LFE_BLK_HBITS_W-1:0] upd_bits,

    // pair: both blocks' pairs applied to the same base, picked over the update late
    input wire                        pair_look,   // the lookup folds take the pair
    input wire                        pair_valid,  // the state takes the pair
    input wire [ `LFE_BLK_HCNT_W-1:0] pair_count,
    input wire [`LFE_BLK_HBITS_W-1:0] pair_bits,

    // override: the P1 block's final pairs applied to its start, wins over upd_valid
    input wire                        ovr_load,   // a block enters P1 at this edge
    input wire [`LFE_GHIST_PTR_W-1:0] ovr_start,  // its history pointer
    input wire                        ovr_valid,
    input wire [     `LFE_FOLD_W-1:0] ovr_fold,
    input wire [ `LFE_BLK_HCNT_W-1:0] ovr_count,
    input wire [`LFE_BLK_HBITS_W-1:0] ovr_bits,

    // P1B override: the second block's final pairs applied to its start, wins over both
    input wire                        ovrb_load,   // a block enters P1B at this edge
    input wire [`LFE_GHIST_PTR_W-1:0] ovrb_start,
    input wire                        ovrb_valid,
    input wire [     `LFE_FOLD_W-1:0] ovrb_fold,
    input wire [ `LFE_BLK_HCNT_W-1:0] ovrb_count,
    input wire [`LFE_BLK_HBITS_W-1:0] ovrb_bits,

    output wire [`LFE_FOLD_W-1:0] fold,        // current
    output wire [`LFE_FOLD_W-1:0] fold_first,  // after the update alone, for a pair's B
    output wire [`LFE_FOLD_W-1:0] fold_next    // after this cycle's update
);

  // WIDTHS
  localparam integer HPTR_W = `LFE_GHIST_PTR_W;
  localparam integer FOLD_W = `LFE_FOLD_W;
  localparam integer TABLE_W = `LFE_FOLD_TABLE_W;
  localparam integer IDX_W = `LFE_FOLD_IDX_W;
  localparam integer TAGA_W = `LFE_FOLD_TAGA_W;
  localparam integer TAGB_W = `LFE_FOLD_TAGB_W;
  localparam integer BITS_W = `LFE_BLK_HBITS_W;
  localparam integer TABLES = `LFE_TAGE_TABLES;
  localparam [3:0] IDX_WIDTH = IDX_W[3:0];
  localparam [3:0] TAGA_WIDTH = TAGA_W[3:0];
  localparam [3:0] TAGB_WIDTH = TAGB_W[3:0];

  // fold positions inside a table's field
  localparam integer IDX_LSB = 0;
  localparam integer TAGA_LSB = IDX_LSB + IDX_W;
  localparam integer TAGB_LSB = TAGA_LSB + TAGA_W;

  function integer hist_length;
    input integer table_index;
    begin
      case (table_index)
        0: hist_length = `LFE_TAGE_HLEN_0;
        1: hist_length = `LFE_TAGE_HLEN_1;
        2: hist_length = `LFE_TAGE_HLEN_2;
        3: hist_length = `LFE_TAGE_HLEN_3;
        4: hist_length = `LFE_TAGE_HLEN_4;
        default: hist_length = `LFE_TAGE_HLEN_5;
      endcase
    end
  endfunction

  `include "lfe_fold.vh"

  // CANDIDATES
  // The overrides' pairs settle late in the cycle, so every update is formed in parallel and
  // the overrides pick their results just before the lookup hashes. A pair is also picked
  // late, because it waits for the units' lookup ready. The update and the pair share a base.
  localparam integer CANDS = 4;

  reg [FOLD_W-1:0] fold_reg;
  wire [CANDS*FOLD_W-1:0] cand_fold = {ovrb_fold, ovr_fold, base_fold, base_fold};
  wire [CANDS*`LFE_BLK_HCNT_W-1:0] cand_count = {ovrb_count, ovr_count, pair_count, upd_count};
  wire [CANDS*BITS_W-1:0] cand_bits = {ovrb_bits, ovr_bits, pair_bits, upd_bits};
  wire [CANDS*FOLD_W-1:0] advanced;

  // LEAVING BITS
  // The bits leaving a table's history are the ones written LENGTH bits before each new bit,
  // read from the ring behind the start pointer. The ring is long enough that repair never
  // finds them overwritten. The override's bits are read when its block enters P1 and held,
  // to keep the ring select off the override path. No write reaches them while the block
  // waits in P1, because every write lands at or ahead of its pointer.
  genvar c;
  genvar t;
  wire [CANDS*TABLES*BITS_W-1:0] cand_leaving;
  wire [TABLES*BITS_W-1:0] base_leaving;
  reg [TABLES*BITS_W-1:0] ovr_leaving_reg;
  reg [TABLES*BITS_W-1:0] ovrb_leaving_reg;
  wire [TABLES*BITS_W-1:0] load_leaving;
  wire [TABLES*BITS_W-1:0] loadb_leaving;

  generate
    for (t = 0; t < TABLES; t = t + 1) begin : g_leave
      localparam integer LENGTH = hist_length(t);
      localparam [HPTR_W-1:0] LENGTH_PTR = LENGTH[HPTR_W-1:0];

      wire [HPTR_W-1:0] base_oldest = base_ptr - LENGTH_PTR;
      wire [HPTR_W-1:0] load_oldest = ovr_start - LENGTH_PTR;
      wire [HPTR_W-1:0] loadb_oldest = ovrb_start - LENGTH_PTR;
      genvar b;

      for (b = 0; b < BITS_W; b = b + 1) begin : g_bit
        localparam [HPTR_W-1:0] STEP = b;
        wire [HPTR_W-1:0] base_index = base_oldest + STEP;
        wire [HPTR_W-1:0] load_index = load_oldest + STEP;
        wire [HPTR_W-1:0] loadb_index = loadb_oldest + STEP;

        assign base_leaving[t*BITS_W+b]  = ring[base_index];
        assign load_leaving[t*BITS_W+b]  = ring[load_index];
        assign loadb_leaving[t*BITS_W+b] = ring[loadb_index];
      end
    end
  endgenerate

  // The held bits are read only with an override, which needs a block in its stage, so they
  // are not reset. The second block's bits are read when it enters P1B, at least a cycle after
  // the pair's advance has written the first block's pairs into the ring.
  always @(posedge clk) begin
    if (ovr_load) ovr_leaving_reg <= load_leaving;
    if (ovrb_load) ovrb_leaving_reg <= loadb_leaving;
  end

  assign cand_leaving = {ovrb_leaving_reg, ovr_leaving_reg, base_leaving, base_leaving};

  // PER TABLE
  generate
    for (c = 0; c < CANDS; c = c + 1) begin : g_cand
      wire [`LFE_BLK_HCNT_W-1:0] count = cand_count[c*`LFE_BLK_HCNT_W+:`LFE_BLK_HCNT_W];
      wire [BITS_W-1:0] bits = cand_bits[c*BITS_W+:BITS_W];

      for (t = 0; t < TABLES; t = t + 1) begin : g_table
        localparam integer LENGTH = hist_length(t);
        localparam integer IDX_OUT_INT = LENGTH % IDX_W;
        localparam integer TAGA_OUT_INT = LENGTH % TAGA_W;
        localparam integer TAGB_OUT_INT = LENGTH % TAGB_W;
        localparam [3:0] IDX_OUT = IDX_OUT_INT[3:0];
        localparam [3:0] TAGA_OUT = TAGA_OUT_INT[3:0];
        localparam [3:0] TAGB_OUT = TAGB_OUT_INT[3:0];
        localparam integer FIELD = c * FOLD_W + t * TABLE_W;

        wire [BITS_W-1:0] leaving = cand_leaving[(c*TABLES+t)*BITS_W+:BITS_W];
        reg [IDX_W-1:0] idx_fold;
        reg [IDX_W-1:0] taga_fold;
        reg [IDX_W-1:0] tagb_fold;
        integer b;

        always @* begin
          idx_fold  = cand_fold[FIELD+IDX_LSB+:IDX_W];
          taga_fold = {{(IDX_W - TAGA_W) {1'b0}}, cand_fold[FIELD+TAGA_LSB+:TAGA_W]};
          tagb_fold = {{(IDX_W - TAGB_W) {1'b0}}, cand_fold[FIELD+TAGB_LSB+:TAGB_W]};
          for (b = 0; b < BITS_W; b = b + 1) begin
            if (b < 2 * count) begin
              idx_fold  = fold_bit(idx_fold, IDX_WIDTH, IDX_OUT, bits[b], leaving[b]);
              taga_fold = fold_bit(taga_fold, TAGA_WIDTH, TAGA_OUT, bits[b], leaving[b]);
              tagb_fold = fold_bit(tagb_fold, TAGB_WIDTH, TAGB_OUT, bits[b], leaving[b]);
            end
          end
        end

        assign advanced[FIELD+IDX_LSB+:IDX_W]   = idx_fold;
        assign advanced[FIELD+TAGA_LSB+:TAGA_W] = taga_fold[TAGA_W-1:0];
        assign advanced[FIELD+TAGB_LSB+:TAGB_W] = tagb_fold[TAGB_W-1:0];
      end
    end
  endgenerate

  // The lookup folds pick the pair before the units' lookup ready is known, because a lookup
  // that a unit refuses is not issued anyway. The state waits for the ready.
  wire [FOLD_W-1:0] looked = pair_look ? advanced[FOLD_W+:FOLD_W] : advanced[0+:FOLD_W];
  wire [FOLD_W-1:0] updated = pair_valid ? advanced[FOLD_W+:FOLD_W] : advanced[0+:FOLD_W];
  wire [FOLD_W-1:0] overridden = ovrb_valid ? advanced[3*FOLD_W+:FOLD_W] : advanced[2*FOLD_W+:FOLD_W];
  wire any_override = ovrb_valid || ovr_valid;

  assign fold_next = any_override ? overridden : (upd_valid ? looked : fold_reg);
  assign fold_first = advanced[0+:FOLD_W];
  assign fold = fold_reg;

  // An empty history folds to zero.
  always @(posedge clk) begin
    if (!rst_n) fold_reg <= {FOLD_W{1'b0}};
    else if (any_override) fold_reg <= overridden;
    else if (upd_valid) fold_reg <= updated;
  end

endmodule
