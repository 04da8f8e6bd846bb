// I-cache fill buffers with the AXI4 read master and install selection.
`include "lfe_defs.vh"

module lfe_icache_fill (
    input wire clk,
    input wire rst_n,
    input wire [`LFE_PRIV_W-1:0] priv,

    // F1 lookup and allocation
    input  wire [`LFE_PA_W-1:`LFE_IC_LINE_OFF_W] lk_line,
    input  wire                                  lk_half,
    output wire                                  lk_fwd,        // needed half held
    output wire [            `LFE_IC_HALF_W-1:0] lk_fwd_data,
    output wire                                  lk_err,        // finished in error
    output wire                                  lk_busy,       // a live fill holds the line
    output wire                                  lk_free,       // a buffer is free
    output wire [              `LFE_IC_WAYS-1:0] lk_way_taken,  // victims in the set
    output wire                                  lk_fwd_fresh,  // forwarded from an unused prefetch
    input  wire                                  fwd_take,      // F1 used the forwarded half
    input  wire                                  err_ack,
    input  wire                                  be_flush,

    // prefetch candidate
    input  wire [`LFE_PA_W-1:`LFE_IC_LINE_OFF_W] pf_line,
    output wire                                  pf_held,       // a busy fill holds the line
    output wire [              `LFE_IC_WAYS-1:0] pf_way_taken,
    output wire                                  pf_room,       // two buffers are free

    // allocation
    input wire                                  alloc_valid,
    input wire [`LFE_PA_W-1:`LFE_IC_LINE_OFF_W] alloc_line,
    input wire                                  alloc_half,
    input wire [             `LFE_IC_WAY_W-1:0] alloc_way,
    input wire                                  alloc_prefetch,
    input wire                                  alloc_victim,    // the way holds a valid line

    // coherence
    input wire                                  fencei_fire,
    input wire                                  inval_fire,
    input wire [`LFE_PA_W-1:`LFE_IC_LINE_OFF_W] inval_line,
    input wire                                  probe_kill,
    input wire [             `LFE_IC_SET_W-1:0] probe_set,
    input wire [              `LFE_IC_WAYS-1:0] probe_hits,

    // install
    input  wire                                  inst_hold,
    output wire                                  inst_pending,
    output wire                                  inst_valid,
    output wire [`LFE_PA_W-1:`LFE_IC_LINE_OFF_W] inst_line,
    output wire [             `LFE_IC_WAY_W-1:0] inst_way,
    output wire [          2*`LFE_IC_HALF_W-1:0] inst_data,
    output wire                                  inst_fresh,    // unused prefetch
    output wire                                  inst_kill,     // the install replaces a line

    // AXI4 read master
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [  `LFE_AXI_ID_W-1:0] m_axi_arid,
    output wire [      `LFE_PA_W-1:0] m_axi_araddr,
    output wire [ `LFE_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire [                3:0] m_axi_arcache,
    output wire [                2:0] m_axi_arprot,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [  `LFE_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`LFE_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    // The beats are counted per buffer and RLAST is checked by the bound checker only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                       m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire pf_issue_event,
    output wire demand_issue_event
);

  localparam BUFS = `LFE_IC_FILL_BUFS;
  localparam ID_W = `LFE_AXI_ID_W;
  localparam LINE_LSB = `LFE_IC_LINE_OFF_W;
  localparam LINE_W = `LFE_PA_W - LINE_LSB;
  localparam SET_W = `LFE_IC_SET_W;
  localparam WAYS = `LFE_IC_WAYS;
  localparam WAY_W = `LFE_IC_WAY_W;
  localparam HALF_W = `LFE_IC_HALF_W;
  localparam HALF_OFF_W = `LFE_WIN_OFF_W;

  // AR constants
  localparam [`LFE_AXI_LEN_W-1:0] AR_LEN = 1;
  localparam [3:0] AR_CACHE = 4'b0010;  // normal, non-cacheable, non-bufferable
  localparam AR_PROT_INSTR = 1'b1;
  localparam AR_PROT_NONSECURE = 1'b1;

  // BUFFER STATE
  reg  [         BUFS-1:0] busy_reg;
  reg  [         BUFS-1:0] ar_wait_reg;  // AR not yet in the AR register
  reg  [         BUFS-1:0] stale_reg;
  reg  [         BUFS-1:0] err_reg;
  reg  [         BUFS-1:0] crit_reg;  // half of the first beat
  reg  [         BUFS-1:0] privileged_reg;
  reg  [         BUFS-1:0] prefetch_reg;  // allocated by the prefetcher
  reg  [         BUFS-1:0] fresh_reg;  // prefetched and not yet used by a lookup
  reg  [         BUFS-1:0] victim_reg;  // the claimed way holds a valid line
  reg  [       2*BUFS-1:0] got_reg;  // halves arrived, by PA[5]
  reg  [   BUFS*WAY_W-1:0] way_reg;
  reg  [  BUFS*LINE_W-1:0] line_reg;
  reg  [2*BUFS*HALF_W-1:0] data_reg;

  reg  [         BUFS-1:0] busy_next;
  reg  [         BUFS-1:0] ar_wait_next;
  reg  [         BUFS-1:0] stale_next;
  reg  [         BUFS-1:0] err_next;
  reg  [         BUFS-1:0] crit_next;
  reg  [         BUFS-1:0] privileged_next;
  reg  [         BUFS-1:0] prefetch_next;
  reg  [         BUFS-1:0] fresh_next;
  reg  [         BUFS-1:0] victim_next;
  reg  [       2*BUFS-1:0] got_next;
  reg  [   BUFS*WAY_W-1:0] way_next;
  reg  [  BUFS*LINE_W-1:0] line_next;

  // AR register
  reg                      ar_valid_reg;
  reg  [         ID_W-1:0] ar_id_reg;
  reg  [       LINE_W-1:0] ar_line_reg;
  reg                      ar_half_reg;
  reg                      ar_privileged_reg;
  reg                      ar_prefetch_reg;
  reg                      ar_valid_next;
  reg  [         ID_W-1:0] ar_id_next;
  reg  [       LINE_W-1:0] ar_line_next;
  reg                      ar_half_next;
  reg                      ar_privileged_next;
  reg                      ar_prefetch_next;

  // PER-BUFFER DECODE
  wire [         BUFS-1:0] done;
  wire [         BUFS-1:0] live;
  wire [         BUFS-1:0] lk_match;
  wire [         BUFS-1:0] pf_match;
  wire [         BUFS-1:0] inval_match;
  wire [         BUFS-1:0] inst_cand;
  wire [         BUFS-1:0] beat_here;
  wire [         BUFS-1:0] beat_half;
  wire [         BUFS-1:0] reclaim;
  wire [         BUFS-1:0] victim_cleared;

  genvar buf_index;
  generate
    for (buf_index = 0; buf_index < BUFS; buf_index = buf_index + 1) begin : g_decode
      wire [LINE_W-1:0] line = line_reg[buf_index*LINE_W+:LINE_W];
      wire [1:0] got = got_reg[2*buf_index+:2];

      assign done[buf_index] = &got;
      assign live[buf_index] = busy_reg[buf_index] && !stale_reg[buf_index];
      assign lk_match[buf_index] = live[buf_index] && (line == lk_line);
      assign pf_match[buf_index] = busy_reg[buf_index] && (line == pf_line);
      assign inval_match[buf_index] = busy_reg[buf_index] && (line == inval_line);
      assign beat_here[buf_index] = m_axi_rvalid && (m_axi_rid == buf_index) && busy_reg[buf_index];
      assign victim_cleared[buf_index] = fencei_fire || (probe_kill &&
          (line[SET_W-1:0] == probe_set) && probe_hits[way_reg[buf_index*WAY_W+:WAY_W]]);

      // The WRAP burst returns the critical half first.
      assign beat_half[buf_index] = got[crit_reg[buf_index]] ? !crit_reg[buf_index] :
          crit_reg[buf_index];
    end
  endgenerate

  // LOOKUP
  integer scan_index;
  reg [HALF_W-1:0] fwd_data;
  reg [WAYS-1:0] way_taken;
  reg [WAYS-1:0] pf_taken;
  reg [BUFS-1:0] fwd_hit;
  reg fwd_any;
  reg err_any;

  always @* begin
    fwd_data  = {HALF_W{1'b0}};
    way_taken = {WAYS{1'b0}};
    pf_taken  = {WAYS{1'b0}};
    fwd_hit   = {BUFS{1'b0}};
    fwd_any   = 1'b0;
    err_any   = 1'b0;
    for (scan_index = 0; scan_index < BUFS; scan_index = scan_index + 1) begin
      if (lk_match[scan_index] && got_reg[2*scan_index+lk_half] && !err_reg[scan_index]) begin
        fwd_any = 1'b1;
        fwd_hit[scan_index] = 1'b1;
        fwd_data = fwd_data | data_reg[(2*scan_index+lk_half)*HALF_W+:HALF_W];
      end
      if (lk_match[scan_index] && done[scan_index] && err_reg[scan_index] &&
          !prefetch_reg[scan_index]) begin
        err_any = 1'b1;
      end
      if (live[scan_index] && !err_reg[scan_index] &&
          (line_reg[scan_index*LINE_W+:SET_W] == lk_line[LINE_LSB+:SET_W])) begin
        way_taken[way_reg[scan_index*WAY_W+:WAY_W]] = 1'b1;
      end
      if (live[scan_index] && !err_reg[scan_index] &&
          (line_reg[scan_index*LINE_W+:SET_W] == pf_line[LINE_LSB+:SET_W])) begin
        pf_taken[way_reg[scan_index*WAY_W+:WAY_W]] = 1'b1;
      end
    end
  end

  assign lk_fwd = fwd_any;
  assign lk_fwd_data = fwd_data;
  assign lk_fwd_fresh = |(fwd_hit & fresh_reg);
  assign lk_err = err_any;
  assign lk_busy = |lk_match;
  assign lk_free = !(&busy_reg) || (|reclaim);
  assign lk_way_taken = way_taken;

  // PREFETCH CANDIDATE
  // The prefetcher leaves one buffer to demand misses, and skips a line that any busy buffer
  // holds, a stale one included.
  wire [BUFS-1:0] idle = ~busy_reg;

  assign pf_held = |pf_match;
  assign pf_way_taken = pf_taken;
  assign pf_room = |(idle & (idle - 1'b1));  // clearing the lowest idle bit leaves another

  // FREE BUFFER AND INSTALL CHOICE
  // A finished error fill is taken for a new miss when no buffer is free. Otherwise error fills
  // left behind by wrong-path fetches that are never looked up again could hold every buffer
  // until the next back-end flush.
  assign reclaim = busy_reg & done & err_reg & ~prefetch_reg;

  integer pick_index;
  reg [ID_W-1:0] alloc_id;
  reg [ID_W-1:0] inst_id;
  reg [ID_W-1:0] ar_pick_id;

  always @* begin
    alloc_id   = {ID_W{1'b0}};
    inst_id    = {ID_W{1'b0}};
    ar_pick_id = {ID_W{1'b0}};
    for (pick_index = BUFS - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (reclaim[pick_index]) begin
        alloc_id = pick_index[ID_W-1:0];
      end
    end
    for (pick_index = BUFS - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (!busy_reg[pick_index]) begin
        alloc_id = pick_index[ID_W-1:0];
      end
      if (inst_cand[pick_index]) begin
        inst_id = pick_index[ID_W-1:0];
      end
      if (ar_wait_reg[pick_index]) begin
        ar_pick_id = pick_index[ID_W-1:0];
      end
    end
  end

  assign inst_pending = |inst_cand;
  assign inst_valid = rst_n && inst_pending && !inst_hold;
  assign inst_line = line_reg[inst_id*LINE_W+:LINE_W];
  assign inst_way = way_reg[inst_id*WAY_W+:WAY_W];
  assign inst_data = data_reg[inst_id*2*HALF_W+:2*HALF_W];
  // A forwarded hit in the install cycle is the first use, so the line is installed as used.
  assign inst_fresh = fresh_reg[inst_id] && !(fwd_take && fwd_hit[inst_id]);

  // The kill takes the first candidate as a one-hot, apart from inst_valid and its many readers.
  wire [BUFS-1:0] inst_first = inst_cand & ~(inst_cand - 1'b1);

  assign inst_kill = rst_n && !inst_hold && |(inst_first & victim_reg);

  // AR REGISTER
  // A back-end redirect frees the buffers still waiting for AR, so none of them is loaded then.
  wire ar_open = !ar_valid_reg || m_axi_arready;
  wire ar_from_wait = (|ar_wait_reg) && !be_flush;
  wire ar_from_alloc = alloc_valid && !ar_from_wait;
  wire ar_load = ar_open && (ar_from_wait || alloc_valid);

  always @* begin
    ar_valid_next      = ar_valid_reg;
    ar_id_next         = ar_id_reg;
    ar_line_next       = ar_line_reg;
    ar_half_next       = ar_half_reg;
    ar_privileged_next = ar_privileged_reg;
    ar_prefetch_next   = ar_prefetch_reg;
    if (ar_open) begin
      ar_valid_next = 1'b0;
    end
    if (ar_load && ar_from_wait) begin
      ar_valid_next      = 1'b1;
      ar_id_next         = ar_pick_id;
      ar_line_next       = line_reg[ar_pick_id*LINE_W+:LINE_W];
      ar_half_next       = crit_reg[ar_pick_id];
      ar_privileged_next = privileged_reg[ar_pick_id];
      ar_prefetch_next   = prefetch_reg[ar_pick_id];
    end else if (ar_load) begin
      ar_valid_next      = 1'b1;
      ar_id_next         = alloc_id;
      ar_line_next       = alloc_line;
      ar_half_next       = alloc_half;
      ar_privileged_next = (priv != `LFE_PRIV_U);
      ar_prefetch_next   = alloc_prefetch;
    end
  end

  // BUFFER NEXT STATE
  integer next_index;
  wire beat_err = (m_axi_rresp == `LFE_AXI_RESP_SLVERR) || (m_axi_rresp == `LFE_AXI_RESP_DECERR);

  always @* begin
    busy_next       = busy_reg;
    ar_wait_next    = ar_wait_reg;
    stale_next      = stale_reg;
    err_next        = err_reg;
    crit_next       = crit_reg;
    privileged_next = privileged_reg;
    prefetch_next   = prefetch_reg;
    fresh_next      = fresh_reg;
    victim_next     = victim_reg & ~victim_cleared;
    got_next        = got_reg;
    way_next        = way_reg;
    line_next       = line_reg;

    for (next_index = 0; next_index < BUFS; next_index = next_index + 1) begin
      // R beats
      if (beat_here[next_index]) begin
        got_next[2*next_index+beat_half[next_index]] = 1'b1;
        if (beat_err) begin
          err_next[next_index] = 1'b1;
        end
      end

      // AR taken into the register
      if (ar_load && ar_from_wait && (ar_pick_id == next_index[ID_W-1:0])) begin
        ar_wait_next[next_index] = 1'b0;
      end

      // first use of a prefetched half
      if (fwd_take && fwd_hit[next_index]) begin
        fresh_next[next_index] = 1'b0;
      end

      // fence.i and invalidation
      if (fencei_fire || (inval_fire && inval_match[next_index])) begin
        stale_next[next_index] = 1'b1;
      end

      // release
      if ((inst_valid && (inst_id == next_index[ID_W-1:0])) ||
          (err_ack && lk_match[next_index] && done[next_index] && err_reg[next_index]) ||
          (busy_reg[next_index] && done[next_index] &&
           (stale_reg[next_index] || (be_flush && err_reg[next_index])))) begin
        busy_next[next_index] = 1'b0;
      end

      // A read not yet on AR at a back-end redirect is for a squashed block, and is dropped so
      // that it cannot hold a buffer or the AR channel ahead of the new path.
      if (be_flush && ar_wait_reg[next_index]) begin
        busy_next[next_index] = 1'b0;
        ar_wait_next[next_index] = 1'b0;
      end

      // A prefetch that ended in error is released after its last beat and answers no lookup.
      if (busy_reg[next_index] && done[next_index] && err_reg[next_index] &&
          prefetch_reg[next_index]) begin
        busy_next[next_index] = 1'b0;
      end

      // allocation
      // The victim bit follows the claimed way from here to the install, so the install's kill
      // needs no set mux. A probe or fence.i can clear that way meanwhile, and no other install
      // can set it, because the way stays claimed while this buffer is live.
      if (alloc_valid && (alloc_id == next_index[ID_W-1:0])) begin
        busy_next[next_index] = 1'b1;
        ar_wait_next[next_index] = !ar_from_alloc || !ar_open;
        stale_next[next_index] = fencei_fire || (inval_fire && (inval_line == alloc_line));
        err_next[next_index] = 1'b0;
        crit_next[next_index] = alloc_half;
        privileged_next[next_index] = (priv != `LFE_PRIV_U);
        prefetch_next[next_index] = alloc_prefetch;
        fresh_next[next_index] = alloc_prefetch;
        victim_next[next_index] = alloc_victim && !fencei_fire && !(probe_kill &&
            (alloc_line[LINE_LSB+:SET_W] == probe_set) && probe_hits[alloc_way]);
        got_next[2*next_index+:2] = 2'b00;
        way_next[next_index*WAY_W+:WAY_W] = alloc_way;
        line_next[next_index*LINE_W+:LINE_W] = alloc_line;
      end
    end
  end

  // INSTALL CANDIDATES
  // Registered from the next state, so the install choice and the kill start at flops.
  reg [BUFS-1:0] inst_cand_reg;
  reg [BUFS-1:0] inst_cand_next;
  integer cand_index;

  always @* begin
    for (cand_index = 0; cand_index < BUFS; cand_index = cand_index + 1) begin
      inst_cand_next[cand_index] = busy_next[cand_index] && !stale_next[cand_index] &&
          (&got_next[2*cand_index+:2]) && !err_next[cand_index];
    end
  end

  assign inst_cand = inst_cand_reg;

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg          <= {BUFS{1'b0}};
      ar_wait_reg       <= {BUFS{1'b0}};
      stale_reg         <= {BUFS{1'b0}};
      err_reg           <= {BUFS{1'b0}};
      crit_reg          <= {BUFS{1'b0}};
      privileged_reg    <= {BUFS{1'b0}};
      prefetch_reg      <= {BUFS{1'b0}};
      fresh_reg         <= {BUFS{1'b0}};
      victim_reg        <= {BUFS{1'b0}};
      inst_cand_reg     <= {BUFS{1'b0}};
      got_reg           <= {2 * BUFS{1'b0}};
      way_reg           <= {BUFS * WAY_W{1'b0}};
      line_reg          <= {BUFS * LINE_W{1'b0}};
      ar_valid_reg      <= 1'b0;
      ar_id_reg         <= {ID_W{1'b0}};
      ar_line_reg       <= {LINE_W{1'b0}};
      ar_half_reg       <= 1'b0;
      ar_privileged_reg <= 1'b0;
      ar_prefetch_reg   <= 1'b0;
    end else begin
      busy_reg          <= busy_next;
      ar_wait_reg       <= ar_wait_next;
      stale_reg         <= stale_next;
      err_reg           <= err_next;
      crit_reg          <= crit_next;
      privileged_reg    <= privileged_next;
      prefetch_reg      <= prefetch_next;
      fresh_reg         <= fresh_next;
      victim_reg        <= victim_next;
      inst_cand_reg     <= inst_cand_next;
      got_reg           <= got_next;
      way_reg           <= way_next;
      line_reg          <= line_next;
      ar_valid_reg      <= ar_valid_next;
      ar_id_reg         <= ar_id_next;
      ar_line_reg       <= ar_line_next;
      ar_half_reg       <= ar_half_next;
      ar_privileged_reg <= ar_privileged_next;
      ar_prefetch_reg   <= ar_prefetch_next;
    end
  end

  // Line data is not reset, because a half is used only after its beat has set got_reg.
  integer data_index;

  always @(posedge clk) begin
    for (data_index = 0; data_index < BUFS; data_index = data_index + 1) begin
      if (beat_here[data_index]) begin
        data_reg[(2*data_index+beat_half[data_index])*HALF_W+:HALF_W] <= m_axi_rdata;
      end
    end
  end

  // AXI OUTPUTS
  assign m_axi_arvalid = rst_n && ar_valid_reg;
  assign m_axi_arid = ar_id_reg;
  assign m_axi_araddr = {ar_line_reg, ar_half_reg, {HALF_OFF_W{1'b0}}};
  assign m_axi_arlen = AR_LEN;
  assign m_axi_arsize = `LFE_AXI_SIZE_32B;
  assign m_axi_arburst = `LFE_AXI_BURST_WRAP;
  assign m_axi_arcache = AR_CACHE;
  assign m_axi_arprot = {AR_PROT_INSTR, AR_PROT_NONSECURE, ar_privileged_reg};
  assign m_axi_rready = rst_n;
  assign pf_issue_event = m_axi_arvalid && m_axi_arready && ar_prefetch_reg;
  assign demand_issue_event = m_axi_arvalid && m_axi_arready && !ar_prefetch_reg;

endmodule
