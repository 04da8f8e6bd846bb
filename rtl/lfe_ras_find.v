// Youngest live return-stack buffer entry that wrote a given stack slot.
module lfe_ras_find #(
    parameter integer ENTRIES = 64,
    parameter integer SLOT_W  = 5,
    parameter integer ADDR_W  = 63
) (
    input  wire [        SLOT_W-1:0] slot,
    input  wire [       ENTRIES-1:0] live,         // allocated and not committed
    input  wire [       ENTRIES-1:0] below_alloc,  // index below the allocation index
    input  wire [ENTRIES*SLOT_W-1:0] entry_slot,
    input  wire [ENTRIES*ADDR_W-1:0] entry_addr,
    output wire                      found,
    output reg  [        ADDR_W-1:0] addr
);

  // MATCHING ENTRIES
  // Entries below the allocation index are younger than those at or above it, because the
  // live range wraps there.
  reg [ENTRIES-1:0] match;
  integer i;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      match[i] = live[i] && (entry_slot[i*SLOT_W+:SLOT_W] == slot);
    end
  end

  wire    [ENTRIES-1:0] match_young = match & below_alloc;
  wire    [ENTRIES-1:0] candidates = (|match_young) ? match_young : match;

  // HIGHEST CANDIDATE
  reg     [ENTRIES-1:0] pick;
  reg                   higher;
  integer               j;

  always @* begin
    higher = 1'b0;
    for (j = ENTRIES - 1; j >= 0; j = j - 1) begin
      pick[j] = candidates[j] && !higher;
      higher  = higher || candidates[j];
    end
  end

  // ADDRESS SELECT
  integer k;

  always @* begin
    addr = {ADDR_W{1'b0}};
    for (k = 0; k < ENTRIES; k = k + 1) begin
      addr = addr | ({ADDR_W{pick[k]}} & entry_addr[k*ADDR_W+:ADDR_W]);
    end
  end

  assign found = |match;

endmodule
