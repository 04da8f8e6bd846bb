// Control register, hart ID and performance counters behind the register port.
`include "lfe_defs.vh"

module lfe_regs #(
    parameter UOP_COUNT_W = 4,  // 0 to LFE_LANES
    parameter LOW_W       = 32  // counter bits below the registered carry
) (
    input wire clk,
    input wire rst_n,

    input wire [`LFE_HART_ID_W-1:0] hart_id,

    // REGISTER PORT
    input  wire                       s_reg_valid,
    output wire                       s_reg_ready,
    input  wire                       s_reg_write,
    input  wire [`LFE_REG_ADDR_W-1:0] s_reg_addr,
    // CTRL has two writable bits.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `LFE_XLEN-1:0] s_reg_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       m_reg_rvalid,
    output wire [      `LFE_XLEN-1:0] m_reg_rdata,

    output wire tc_disable,
    output wire pair_disable,

    // EVENTS
    input wire [UOP_COUNT_W-1:0] uop_count,
    input wire                   block_event,
    input wire                   block2_event,
    input wire                   redirect_event,
    input wire                   dredirect_event,
    input wire                   ic_miss_event,
    input wire                   itlb_miss_event,
    input wire                   tc_hit_event,
    input wire                   tc_hit2_event,
    input wire                   override_event,
    input wire                   ic_access_event,
    input wire                   pf_issue_event,
    input wire                   pf_useful_event,
    input wire                   itlb_lk_miss_event,
    input wire                   tc_partial_event,
    input wire                   tc_partial2_event,
    input wire                   tc_fill_event,
    input wire                   tc_drop_event,
    input wire                   tc_kill_event,
    input wire                   uopq_empty_event,
    input wire                   rename_stall_event,
    input wire                   pair_event,
    input wire                   p1b_override_event,
    input wire                   lk_conflict_event,
    input wire                   rd_conflict_event
);

  localparam DATA_W = `LFE_XLEN;
  localparam COUNT_W = 64;

  // A request is taken in every cycle outside reset because the response needs no arbitration.
  assign s_reg_ready = rst_n;

  wire reg_accept = s_reg_valid && s_reg_ready;
  wire reg_write = reg_accept && s_reg_write;
  wire reg_read = reg_accept && !s_reg_write;

  // CONTROL
  reg  tc_disable_reg;
  reg  pair_disable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tc_disable_reg   <= 1'b0;
      pair_disable_reg <= 1'b0;
    end else if (reg_write && (s_reg_addr == `LFE_REG_CTRL)) begin
      tc_disable_reg   <= s_reg_wdata[`LFE_CTRL_TC_DISABLE];
      pair_disable_reg <= s_reg_wdata[`LFE_CTRL_PAIR_DISABLE];
    end
  end

  assign tc_disable   = tc_disable_reg;
  assign pair_disable = pair_disable_reg;

  // EVENT STAGE
  // Every event is registered before it counts, so no port or unit path reaches a counter. The
  // read value adds the registered event back in, so software sees no lag.
  localparam COUNTERS = 23;
  localparam STEP_W = UOP_COUNT_W;
  localparam HIGH_W = COUNT_W - LOW_W;

  // the fetch pipeline takes and delivers up to two blocks per cycle
  wire [1:0] block_step = {1'b0, block_event} + {1'b0, block2_event};
  wire [1:0] hit_step = {1'b0, tc_hit_event} + {1'b0, tc_hit2_event};
  wire [1:0] partial_step = {1'b0, tc_partial_event} + {1'b0, tc_partial2_event};

  wire [COUNTERS*STEP_W-1:0] step = {
    {{(STEP_W - 1) {1'b0}}, rd_conflict_event},
    {{(STEP_W - 1) {1'b0}}, lk_conflict_event},
    {{(STEP_W - 1) {1'b0}}, p1b_override_event},
    {{(STEP_W - 1) {1'b0}}, pair_event},
    {{(STEP_W - 1) {1'b0}}, rename_stall_event},
    {{(STEP_W - 1) {1'b0}}, uopq_empty_event},
    {{(STEP_W - 1) {1'b0}}, tc_kill_event},
    {{(STEP_W - 1) {1'b0}}, tc_drop_event},
    {{(STEP_W - 1) {1'b0}}, tc_fill_event},
    {{(STEP_W - 2) {1'b0}}, partial_step},
    {{(STEP_W - 1) {1'b0}}, itlb_lk_miss_event},
    {{(STEP_W - 1) {1'b0}}, pf_useful_event},
    {{(STEP_W - 1) {1'b0}}, pf_issue_event},
    {{(STEP_W - 1) {1'b0}}, ic_access_event},
    {{(STEP_W - 1) {1'b0}}, override_event},
    {{(STEP_W - 2) {1'b0}}, hit_step},
    {{(STEP_W - 1) {1'b0}}, itlb_miss_event},
    {{(STEP_W - 1) {1'b0}}, ic_miss_event},
    {{(STEP_W - 1) {1'b0}}, dredirect_event},
    {{(STEP_W - 1) {1'b0}}, redirect_event},
    {{(STEP_W - 2) {1'b0}}, block_step},
    uop_count,
    {{(STEP_W - 1) {1'b0}}, 1'b1}
  };

  reg [COUNTERS*STEP_W-1:0] step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= {(COUNTERS * STEP_W) {1'b0}};
    end else begin
      step_reg <= step;
    end
  end

  // COUNTERS
  // Counter n sits at offset CYCLES + 8n. The low half carries into the high half through a
  // registered flag that marks its upper bits all ones, so no carry runs over half a counter.
  wire [COUNTERS*COUNT_W-1:0] count_value;

  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      reg [LOW_W-1:0] low_reg;
      reg low_ones_reg;  // low_reg[LOW_W-1:STEP_W] all ones
      reg [HIGH_W-1:0] high_reg;

      wire [STEP_W-1:0] step_now = step_reg[counter*STEP_W+:STEP_W];
      wire [STEP_W:0] low_part = {1'b0, low_reg[STEP_W-1:0]} + {1'b0, step_now};
      wire carry = low_ones_reg & low_part[STEP_W];
      wire [LOW_W-1:0] low_next = {
        low_reg[LOW_W-1:STEP_W] + {{(LOW_W - STEP_W - 1) {1'b0}}, low_part[STEP_W]},
        low_part[STEP_W-1:0]
      };
      wire [HIGH_W-1:0] high_inc = high_reg + 1'b1;
      wire [HIGH_W-1:0] high_next = carry ? high_inc : high_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          low_reg      <= {LOW_W{1'b0}};
          low_ones_reg <= 1'b0;
          high_reg     <= {HIGH_W{1'b0}};
        end else begin
          low_reg      <= low_next;
          low_ones_reg <= &low_next[LOW_W-1:STEP_W];
          high_reg     <= high_next;
        end
      end

      assign count_value[counter*COUNT_W+:COUNT_W] = {high_next, low_next};
    end
  endgenerate

  // READ DATA
  localparam [`LFE_REG_ADDR_W-1:0] COUNTER_BASE = `LFE_REG_CYCLES;

  reg [DATA_W-1:0] read_mux;
  always @(*) begin : read_proc
    integer index;
    case (s_reg_addr)
      `LFE_REG_CTRL:    read_mux = {{(DATA_W - 2) {1'b0}}, pair_disable_reg, tc_disable_reg};
      `LFE_REG_HART_ID: read_mux = {{(DATA_W - `LFE_HART_ID_W) {1'b0}}, hart_id};
      default:          read_mux = {DATA_W{1'b0}};
    endcase
    for (index = 0; index < COUNTERS; index = index + 1) begin
      if (s_reg_addr == COUNTER_BASE + {index[`LFE_REG_ADDR_W-4:0], 3'b000}) begin
        read_mux = count_value[index*COUNT_W+:COUNT_W];
      end
    end
  end

  reg rvalid_reg;
  reg [DATA_W-1:0] rdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid_reg <= 1'b0;
      rdata_reg  <= {DATA_W{1'b0}};
    end else begin
      rvalid_reg <= reg_accept;
      rdata_reg  <= reg_read ? read_mux : {DATA_W{1'b0}};
    end
  end

  assign m_reg_rvalid = rst_n && rvalid_reg;
  assign m_reg_rdata  = rdata_reg;

endmodule
