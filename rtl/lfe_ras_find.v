// Youngest live push in the return-stack buffer to a given stack slot.
module lfe_ras_find #(
    parameter integer ENTRIES = 64,
    parameter integer PUSHES  = 3,
    parameter integer LEN_W   = 2,
    parameter integer SLOT_W  = 5,
    parameter integer ADDR_W  = 63
) (
    input  wire [               SLOT_W-1:0] slot,
    input  wire [              ENTRIES-1:0] live,         // allocated and not committed
    input  wire [              ENTRIES-1:0] below_alloc,  // index below the allocation index
    input  wire [        ENTRIES*LEN_W-1:0] entry_len,
    input  wire [ENTRIES*PUSHES*SLOT_W-1:0] entry_slot,
    input  wire [ENTRIES*PUSHES*ADDR_W-1:0] entry_addr,
    output wire                             found,
    output reg  [               ADDR_W-1:0] addr
);

  // MATCHING PUSHES
  // A later push of the same entry overwrote an earlier one to the same slot.
  reg [ENTRIES-1:0] match;
  reg [ENTRIES*ADDR_W-1:0] entry_pick;
  reg hit;
  integer i;
  integer j;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      match[i] = 1'b0;
      entry_pick[i*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};
      for (j = 0; j < PUSHES; j = j + 1) begin
        hit = (j < entry_len[i*LEN_W+:LEN_W]) && (entry_slot[(i*PUSHES+j)*SLOT_W+:SLOT_W] == slot);
        if (hit) entry_pick[i*ADDR_W+:ADDR_W] = entry_addr[(i*PUSHES+j)*ADDR_W+:ADDR_W];
        match[i] = match[i] || hit;
      end
      match[i] = match[i] && live[i];
    end
  end

  // Entries below the allocation index are younger than those at or above it, because the
  // live range wraps there. The highest match of each range is found in parallel, and the
  // younger range wins when it has one.
  wire    [ENTRIES-1:0] match_young = match & below_alloc;

  // HIGHEST CANDIDATE
  reg     [ENTRIES-1:0] pick_young;
  reg     [ENTRIES-1:0] pick_any;
  reg                   higher_young;
  reg                   higher_any;
  integer               m;

  always @* begin
    higher_young = 1'b0;
    higher_any   = 1'b0;
    for (m = ENTRIES - 1; m >= 0; m = m - 1) begin
      pick_young[m] = match_young[m] && !higher_young;
      pick_any[m]   = match[m] && !higher_any;
      higher_young  = higher_young || match_young[m];
      higher_any    = higher_any || match[m];
    end
  end

  wire [ENTRIES-1:0] pick = higher_young ? pick_young : pick_any;

  // ADDRESS SELECT
  integer k;

  always @* begin
    addr = {ADDR_W{1'b0}};
    for (k = 0; k < ENTRIES; k = k + 1) begin
      addr = addr | ({ADDR_W{pick[k]}} & entry_pick[k*ADDR_W+:ADDR_W]);
    end
  end

  assign found = |match;

endmodule
