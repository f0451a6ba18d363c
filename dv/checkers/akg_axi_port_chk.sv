// AXI port checker
`include "akg_defs.vh"

module akg_axi_port_chk #(
    parameter WAYS = 16,
    parameter SETS = 2048,
    parameter MSHRS = 32,
    parameter WBUFS = 16,
    parameter PARTS = 4,
    parameter READS = 64,
    parameter WRITES = 32,
    // The testbench's own limit for the traffic that its tests send: 64 line ops of 24 cycles and
    // 256 beats, rounded up. It is far below the Progress figure, which also covers narrow reads
    // of many IDs and younger ops passing the oldest, so legal traffic outside the tests can
    // exceed it.
    // Cycles in which memory owes an answer or an agent holds off R or B are not counted.
    parameter OLDEST_BOUND = 2048
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [ `AKG_SID_W-1:0] s_axi_awid,
    input wire [`AKG_ADDR_W-1:0] s_axi_awaddr,
    input wire [            7:0] s_axi_awlen,
    input wire [            2:0] s_axi_awsize,
    input wire [            1:0] s_axi_awburst,
    input wire                   s_axi_awvalid,
    input wire                   s_axi_awready,
    input wire [           31:0] s_axi_wstrb,
    input wire                   s_axi_wlast,
    input wire                   s_axi_wvalid,
    input wire                   s_axi_wready,
    input wire [ `AKG_SID_W-1:0] s_axi_bid,
    input wire [            1:0] s_axi_bresp,
    input wire                   s_axi_bvalid,
    input wire                   s_axi_bready,
    input wire [ `AKG_SID_W-1:0] s_axi_arid,
    input wire [`AKG_ADDR_W-1:0] s_axi_araddr,
    input wire [            7:0] s_axi_arlen,
    input wire [            2:0] s_axi_arsize,
    input wire [            1:0] s_axi_arburst,
    input wire                   s_axi_arvalid,
    input wire                   s_axi_arready,
    input wire [ `AKG_SID_W-1:0] s_axi_rid,
    input wire [`AKG_BEAT_W-1:0] s_axi_rdata,
    input wire [            1:0] s_axi_rresp,
    input wire                   s_axi_rlast,
    input wire                   s_axi_rvalid,
    input wire                   s_axi_rready,
    input wire [ `AKG_MID_W-1:0] m_axi_arid,
    input wire [`AKG_ADDR_W-1:0] m_axi_araddr,
    input wire [            7:0] m_axi_arlen,
    input wire [            2:0] m_axi_arsize,
    input wire [            1:0] m_axi_arburst,
    input wire                   m_axi_arlock,
    input wire [            3:0] m_axi_arcache,
    input wire [            2:0] m_axi_arprot,
    input wire [            3:0] m_axi_arqos,
    input wire                   m_axi_arvalid,
    input wire                   m_axi_arready,
    input wire [ `AKG_MID_W-1:0] m_axi_rid,
    input wire [            1:0] m_axi_rresp,
    input wire                   m_axi_rlast,
    input wire                   m_axi_rvalid,
    input wire                   m_axi_rready,
    input wire [ `AKG_MID_W-1:0] m_axi_awid,
    input wire [`AKG_ADDR_W-1:0] m_axi_awaddr,
    input wire [            7:0] m_axi_awlen,
    input wire [            2:0] m_axi_awsize,
    input wire [            1:0] m_axi_awburst,
    input wire                   m_axi_awlock,
    input wire [            3:0] m_axi_awcache,
    input wire [            2:0] m_axi_awprot,
    input wire [            3:0] m_axi_awqos,
    input wire                   m_axi_awuser,
    input wire                   m_axi_awvalid,
    input wire                   m_axi_awready,
    input wire [`AKG_BEAT_W-1:0] m_axi_wdata,
    input wire [           31:0] m_axi_wstrb,
    input wire                   m_axi_wlast,
    input wire                   m_axi_wvalid,
    input wire                   m_axi_wready,
    input wire [ `AKG_MID_W-1:0] m_axi_bid,
    input wire [            1:0] m_axi_bresp,
    input wire                   m_axi_bvalid,
    input wire                   m_axi_bready
);

  localparam IDS = 1 << `AKG_SID_W;
  localparam MIDS = 1 << `AKG_MID_W;
  localparam ID_DEPTH = 64;
  localparam AW_DEPTH = 64;
  localparam TABLE = 128;
  localparam SLOT_W = 7;
  localparam INIT_CYCLES = SETS * WAYS;
  // The Progress figure, the larger of a read's and a write's bound: 415,711 cycles large and
  // 577,655 small
  localparam SLOT_BEATS = (PARTS < 4) ? 256 : 64;
  localparam WBUFS_CAP = (WBUFS < 24) ? WBUFS : 24;
  localparam DEFER_WAIT = 315 + WBUFS_CAP;
  localparam ENTRY_WAIT = (DEFER_WAIT + 5 * WBUFS + 28 > 20 * WBUFS + 145) ?
      DEFER_WAIT + 5 * WBUFS + 28 : 20 * WBUFS + 145;
  localparam READ_BOUND = (5 * (63 * 147 + 68 * MSHRS + 238 + WBUFS) + 2) / 3 + 28 * MSHRS +
      147 * ENTRY_WAIT + 815 + WBUFS + 1958 * SLOT_BEATS;
  localparam WRITE_BOUND = (5 * (63 * 659 + 68 * MSHRS + 238 + WBUFS) + 2) / 3 + 28 * MSHRS +
      659 * ENTRY_WAIT + 512 * (SLOT_BEATS + 3) + 495 + 20 * WBUFS + WBUFS_CAP;
  localparam PROGRESS_BOUND = (READ_BOUND > WRITE_BOUND) ? READ_BOUND : WRITE_BOUND;
  localparam AGE_LIMIT = OLDEST_BOUND > PROGRESS_BOUND ? OLDEST_BOUND : PROGRESS_BOUND;

  // Handshakes
  wire s_ar_hs = s_axi_arvalid && s_axi_arready;
  wire s_aw_hs = s_axi_awvalid && s_axi_awready;
  wire s_w_hs = s_axi_wvalid && s_axi_wready;
  wire s_wlast_hs = s_w_hs && s_axi_wlast;
  wire s_r_hs = s_axi_rvalid && s_axi_rready;
  wire s_rlast_hs = s_r_hs && s_axi_rlast;
  wire s_b_hs = s_axi_bvalid && s_axi_bready;
  wire m_ar_hs = m_axi_arvalid && m_axi_arready;
  wire m_aw_hs = m_axi_awvalid && m_axi_awready;
  wire m_w_hs = m_axi_wvalid && m_axi_wready;
  wire m_rlast_hs = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire m_b_hs = m_axi_bvalid && m_axi_bready;

  // Subordinate side state
  reg [7:0] rd_len_mem[0:IDS*ID_DEPTH-1];
  reg [5:0] rd_head_reg[0:IDS-1];
  reg [5:0] rd_tail_reg[0:IDS-1];
  reg [6:0] rd_count_reg[0:IDS-1];
  reg [7:0] rd_beat_reg[0:IDS-1];
  reg [6:0] b_owed_reg[0:IDS-1];
  reg [`AKG_SID_W-1:0] aw_id_mem[0:AW_DEPTH-1];
  reg [5:0] aw_head_reg;
  reg [5:0] aw_tail_reg;
  reg [6:0] aw_count_reg;
  reg [7:0] rd_total_reg;
  reg [7:0] wr_total_reg;
  reg [31:0] init_count_reg;

  // Manager side state
  reg [MIDS-1:0] m_rd_busy_reg;
  reg [MIDS-1:0] m_wr_busy_reg;
  reg [`AKG_LINE_W-1:0] m_rd_line_reg[0:MIDS-1];
  reg [`AKG_LINE_W-1:0] m_wr_line_reg[0:MIDS-1];
  reg m_w_second_reg;
  reg [31:0] m_aw_count_reg;
  reg [31:0] m_w_count_reg;
  reg [`AKG_LINE_W-1:0] last_b_line_reg;
  reg [3:0] last_b_age_reg;

  // Request table for the progress bound
  reg [TABLE-1:0] req_valid_reg;
  reg [TABLE-1:0] req_write_reg;
  reg [`AKG_SID_W-1:0] req_id_reg[0:TABLE-1];
  reg [31:0] req_seq_reg[0:TABLE-1];
  reg [31:0] next_seq_reg;
  reg [31:0] oldest_seq_reg;
  reg oldest_any_reg;
  reg [31:0] oldest_age_reg;

  // Decode the current beats against the tracked state
  reg r_known;
  reg r_last_expected;
  reg b_known;
  reg [`AKG_SID_W-1:0] wlast_id;
  reg ar_conflict_write;
  reg ar_conflict_read;
  reg aw_conflict_write;
  reg m_rd_id_free;
  reg m_wr_id_free;

  always @* begin
    r_known = rd_count_reg[s_axi_rid] != 0;
    r_last_expected = rd_beat_reg[s_axi_rid] == rd_len_mem[{s_axi_rid, rd_head_reg[s_axi_rid]}];
    b_known = b_owed_reg[s_axi_bid] != 0;
    wlast_id = aw_count_reg != 0 ? aw_id_mem[aw_head_reg] : s_axi_awid;
    m_rd_id_free = !m_rd_busy_reg[m_axi_arid] || (m_rlast_hs && m_axi_rid == m_axi_arid);
    m_wr_id_free = !m_wr_busy_reg[m_axi_awid] || (m_b_hs && m_axi_bid == m_axi_awid);
    ar_conflict_write = m_axi_awvalid && m_axi_awaddr[`AKG_ADDR_W-1:6] == m_axi_araddr[`AKG_ADDR_W-1:6];
    ar_conflict_read = 1'b0;
    aw_conflict_write = 1'b0;
    for (int i = 0; i < MIDS; i++) begin
      if (m_wr_busy_reg[i] && m_wr_line_reg[i] == m_axi_araddr[`AKG_ADDR_W-1:6] &&
          !(m_b_hs && m_axi_bid == `AKG_MID_W'(i)))
        ar_conflict_write = 1'b1;
      if (m_rd_busy_reg[i] && m_rd_line_reg[i] == m_axi_araddr[`AKG_ADDR_W-1:6] &&
          !(m_rlast_hs && m_axi_rid == `AKG_MID_W'(i)))
        ar_conflict_read = 1'b1;
      if (m_wr_busy_reg[i] && m_wr_line_reg[i] == m_axi_awaddr[`AKG_ADDR_W-1:6] &&
          !(m_b_hs && m_axi_bid == `AKG_MID_W'(i)))
        aw_conflict_write = 1'b1;
    end
  end

  // Track reads and writes on s_axi
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        rd_head_reg[i] <= 6'd0;
        rd_tail_reg[i] <= 6'd0;
        rd_count_reg[i] <= 7'd0;
        rd_beat_reg[i] <= 8'd0;
        b_owed_reg[i] <= 7'd0;
      end
      aw_head_reg <= 6'd0;
      aw_tail_reg <= 6'd0;
      aw_count_reg <= 7'd0;
      rd_total_reg <= 8'd0;
      wr_total_reg <= 8'd0;
    end else begin
      if (s_ar_hs) begin
        rd_len_mem[{s_axi_arid, rd_tail_reg[s_axi_arid]}] <= s_axi_arlen;
        rd_tail_reg[s_axi_arid] <= rd_tail_reg[s_axi_arid] + 6'd1;
      end
      if (s_r_hs && r_known) begin
        if (s_axi_rlast) begin
          rd_head_reg[s_axi_rid] <= rd_head_reg[s_axi_rid] + 6'd1;
          rd_beat_reg[s_axi_rid] <= 8'd0;
        end else begin
          rd_beat_reg[s_axi_rid] <= rd_beat_reg[s_axi_rid] + 8'd1;
        end
      end
      if (s_ar_hs && !(s_rlast_hs && r_known && s_axi_rid == s_axi_arid))
        rd_count_reg[s_axi_arid] <= rd_count_reg[s_axi_arid] + 7'd1;
      if (s_rlast_hs && r_known && !(s_ar_hs && s_axi_rid == s_axi_arid))
        rd_count_reg[s_axi_rid] <= rd_count_reg[s_axi_rid] - 7'd1;

      if (s_aw_hs) begin
        aw_id_mem[aw_tail_reg] <= s_axi_awid;
        aw_tail_reg <= aw_tail_reg + 6'd1;
      end
      if (s_wlast_hs && (aw_count_reg != 0 || s_aw_hs)) aw_head_reg <= aw_head_reg + 6'd1;
      aw_count_reg <= aw_count_reg + {6'd0, s_aw_hs} -
          {6'd0, s_wlast_hs && (aw_count_reg != 0 || s_aw_hs)};
      if (s_wlast_hs && !(s_b_hs && b_known && s_axi_bid == wlast_id))
        b_owed_reg[wlast_id] <= b_owed_reg[wlast_id] + 7'd1;
      if (s_b_hs && b_known && !(s_wlast_hs && s_axi_bid == wlast_id))
        b_owed_reg[s_axi_bid] <= b_owed_reg[s_axi_bid] - 7'd1;

      rd_total_reg <= rd_total_reg + {7'd0, s_ar_hs} - {7'd0, s_rlast_hs && r_known};
      wr_total_reg <= wr_total_reg + {7'd0, s_aw_hs} - {7'd0, s_b_hs && b_known};
    end
  end

  // Count cycles since reset for the initialization walk
  always @(posedge clk) begin
    if (!rst_n) init_count_reg <= 32'd0;
    else if (init_count_reg != 32'hffff_ffff) init_count_reg <= init_count_reg + 32'd1;
  end

  // Track fetches and write-backs on m_axi
  always @(posedge clk) begin
    if (!rst_n) begin
      m_rd_busy_reg <= {MIDS{1'b0}};
      m_wr_busy_reg <= {MIDS{1'b0}};
      m_w_second_reg <= 1'b0;
      m_aw_count_reg <= 32'd0;
      m_w_count_reg <= 32'd0;
      last_b_age_reg <= 4'hf;
    end else begin
      if (m_rlast_hs) m_rd_busy_reg[m_axi_rid] <= 1'b0;
      if (m_ar_hs) begin
        m_rd_busy_reg[m_axi_arid] <= 1'b1;
        m_rd_line_reg[m_axi_arid] <= m_axi_araddr[`AKG_ADDR_W-1:6];
      end
      if (m_b_hs) m_wr_busy_reg[m_axi_bid] <= 1'b0;
      if (m_aw_hs) begin
        m_wr_busy_reg[m_axi_awid] <= 1'b1;
        m_wr_line_reg[m_axi_awid] <= m_axi_awaddr[`AKG_ADDR_W-1:6];
      end
      if (m_w_hs) m_w_second_reg <= !m_w_second_reg;
      m_aw_count_reg <= m_aw_count_reg + {31'd0, m_aw_hs};
      m_w_count_reg <= m_w_count_reg + {31'd0, m_w_hs && m_axi_wlast};

      // Remember the line of the last write-back answer
      if (m_b_hs) begin
        last_b_line_reg <= m_wr_line_reg[m_axi_bid];
        last_b_age_reg <= 4'd0;
      end else if (last_b_age_reg != 4'hf) begin
        last_b_age_reg <= last_b_age_reg + 4'd1;
      end
    end
  end

  // Lead of W bursts over AWs and of AWs over W bursts
  wire signed [31:0] m_w_lead = m_w_count_reg - m_aw_count_reg;

  // Oldest request and its own slice time
  reg [31:0] oldest_seq;
  reg oldest_any;
  reg [SLOT_W-1:0] free_slot;
  reg free_any;
  reg [SLOT_W-1:0] r_slot;
  reg [SLOT_W-1:0] b_slot;
  reg r_slot_any;
  reg b_slot_any;
  wire memory_owes = (m_rd_busy_reg != 0) || (m_wr_busy_reg != 0);
  wire memory_stalls = (m_axi_arvalid && !m_axi_arready) || (m_axi_awvalid && !m_axi_awready) ||
      (m_axi_wvalid && !m_axi_wready);
  wire agent_stalls = (s_axi_rvalid && !s_axi_rready) || (s_axi_bvalid && !s_axi_bready);
  wire slice_time = !memory_owes && !memory_stalls && !agent_stalls;

  always @* begin
    oldest_seq = 32'd0;
    oldest_any = 1'b0;
    free_slot = '0;
    free_any = 1'b0;
    r_slot = '0;
    b_slot = '0;
    r_slot_any = 1'b0;
    b_slot_any = 1'b0;
    for (int i = TABLE - 1; i >= 0; i--) begin
      if (!req_valid_reg[i]) begin
        free_slot = SLOT_W'(i);
        free_any = 1'b1;
      end
    end
    for (int i = 0; i < TABLE; i++) begin
      if (req_valid_reg[i]) begin
        if (!oldest_any || req_seq_reg[i] < oldest_seq) oldest_seq = req_seq_reg[i];
        oldest_any = 1'b1;
        if (!req_write_reg[i] && req_id_reg[i] == s_axi_rid &&
            (!r_slot_any || req_seq_reg[i] < req_seq_reg[r_slot])) begin
          r_slot = SLOT_W'(i);
          r_slot_any = 1'b1;
        end
        if (req_write_reg[i] && req_id_reg[i] == s_axi_bid &&
            (!b_slot_any || req_seq_reg[i] < req_seq_reg[b_slot])) begin
          b_slot = SLOT_W'(i);
          b_slot_any = 1'b1;
        end
      end
    end
  end

  // A read and a write can finish their handshakes in one cycle, which takes two rows
  wire table_two_entries = s_ar_hs && s_wlast_hs;
  reg [SLOT_W-1:0] second_slot;
  reg second_any;
  always @* begin
    second_slot = '0;
    second_any = 1'b0;
    for (int i = TABLE - 1; i >= 0; i--) begin
      if (!req_valid_reg[i] && SLOT_W'(i) != free_slot) begin
        second_slot = SLOT_W'(i);
        second_any = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= {TABLE{1'b0}};
      next_seq_reg <= 32'd0;
      oldest_seq_reg <= 32'd0;
      oldest_any_reg <= 1'b0;
      oldest_age_reg <= 32'd0;
    end else begin
      // Retire completed requests
      if (s_rlast_hs && r_slot_any) req_valid_reg[r_slot] <= 1'b0;
      if (s_b_hs && b_slot_any) req_valid_reg[b_slot] <= 1'b0;

      // Enter reads at AR and writes at WLAST, in issue order
      if (free_any && (s_ar_hs || s_wlast_hs)) begin
        req_valid_reg[free_slot] <= 1'b1;
        req_write_reg[free_slot] <= !s_ar_hs;
        req_id_reg[free_slot] <= s_ar_hs ? s_axi_arid : wlast_id;
        req_seq_reg[free_slot] <= next_seq_reg;
      end
      if (table_two_entries && second_any) begin
        req_valid_reg[second_slot] <= 1'b1;
        req_write_reg[second_slot] <= 1'b1;
        req_id_reg[second_slot] <= wlast_id;
        req_seq_reg[second_slot] <= next_seq_reg + 32'd1;
      end
      next_seq_reg <= next_seq_reg + {31'd0, s_ar_hs} + {31'd0, s_wlast_hs};

      // Restart the age whenever another request becomes the oldest, and stop it past both bounds
      oldest_seq_reg <= oldest_seq;
      oldest_any_reg <= oldest_any;
      if (!oldest_any || !oldest_any_reg || oldest_seq != oldest_seq_reg) oldest_age_reg <= 32'd0;
      else if (slice_time && oldest_age_reg <= AGE_LIMIT) oldest_age_reg <= oldest_age_reg + 32'd1;
    end
  end

  // Reset is synchronous: outputs are defined from the second edge with rst_n low, and
  // registered outputs follow rst_n high one edge after release.
  // Reset: every VALID and READY output low
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |->
      !s_axi_awready && !s_axi_wready && !s_axi_bvalid && !s_axi_arready && !s_axi_rvalid &&
      !m_axi_arvalid && !m_axi_rready && !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready)
  else
    $error(
        "in reset: s_axi awready %b wready %b bvalid %b arready %b rvalid %b, m_axi arvalid %b rready %b awvalid %b wvalid %b bready %b",
        $sampled(s_axi_awready), $sampled(s_axi_wready), $sampled(s_axi_bvalid),
        $sampled(s_axi_arready), $sampled(s_axi_rvalid), $sampled(m_axi_arvalid),
        $sampled(m_axi_rready), $sampled(m_axi_awvalid), $sampled(m_axi_wvalid),
        $sampled(m_axi_bready));

  // Initialization: no request taken before the walk over every row ends
  // The last walk cycle is allowed because the ready may be decoded from the final row address.
  a_init_closed :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      init_count_reg < INIT_CYCLES - 1 |-> !s_axi_arready && !s_axi_awready && !s_axi_wready);

  // Subordinate: responses held until taken
  a_s_r_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(s_axi_rid) &&
      $stable(s_axi_rresp) && $stable(s_axi_rlast));

  // Data of an error beat is undefined and may be unknown, so only OKAY beats hold their data
  a_s_r_data_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      s_axi_rvalid && !s_axi_rready && s_axi_rresp == `AKG_RESP_OKAY |=> $stable(s_axi_rdata));

  a_s_b_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(s_axi_bid) && $stable(s_axi_bresp));

  // Subordinate: responses only for accepted requests
  a_s_r_accepted :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) s_axi_rvalid |-> r_known);

  a_s_r_last :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      s_axi_rvalid && r_known |-> s_axi_rlast == r_last_expected);

  a_s_b_accepted :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) s_axi_bvalid |-> b_known);

  a_s_no_exokay :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (!s_axi_rvalid || s_axi_rresp != `AKG_RESP_EXOKAY) &&
      (!s_axi_bvalid || s_axi_bresp != `AKG_RESP_EXOKAY));

  // Subordinate: W beats never ahead of their AW
  a_s_w_after_aw :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      s_w_hs |-> aw_count_reg != 0 || s_aw_hs);

  // Subordinate: tracker limits
  a_s_read_limit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rd_total_reg <= READS);

  a_s_write_limit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) wr_total_reg <= WRITES);

  // Manager: requests held until accepted
  a_m_ar_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_arid) &&
      $stable(m_axi_araddr) && $stable(m_axi_arlen) && $stable(m_axi_arsize) &&
      $stable(m_axi_arburst) && $stable(m_axi_arlock) && $stable(m_axi_arcache) &&
      $stable(m_axi_arprot) && $stable(m_axi_arqos));

  a_m_aw_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awid) &&
      $stable(m_axi_awaddr) && $stable(m_axi_awlen) && $stable(m_axi_awsize) &&
      $stable(m_axi_awburst) && $stable(m_axi_awlock) && $stable(m_axi_awcache) &&
      $stable(m_axi_awprot) && $stable(m_axi_awqos) && $stable(m_axi_awuser));

  a_m_w_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata) &&
      $stable(m_axi_wstrb) && $stable(m_axi_wlast));

  // Manager: fixed burst shape, line aligned
  a_m_ar_shape :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_axi_arvalid |-> m_axi_arlen == 8'd1 && m_axi_arsize == 3'd5 &&
      m_axi_arburst == `AKG_BURST_INCR && !m_axi_arlock && m_axi_arcache == 4'b0011 &&
      m_axi_arprot == 3'd0 && m_axi_arqos == 4'd0 && m_axi_araddr[5:0] == 6'd0);

  a_m_aw_shape :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_axi_awvalid |-> m_axi_awlen == 8'd1 && m_axi_awsize == 3'd5 &&
      m_axi_awburst == `AKG_BURST_INCR && !m_axi_awlock && m_axi_awcache == 4'b0011 &&
      m_axi_awprot == 3'd0 && m_axi_awqos == 4'd0 && m_axi_awaddr[5:0] == 6'd0);

  a_m_w_last :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_axi_wvalid |-> m_axi_wlast == m_w_second_reg);

  // Manager: IDs name an MSHR or a write-back entry and are never reused while outstanding
  a_m_ar_id_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_axi_arvalid |-> m_axi_arid < MSHRS);

  a_m_aw_id_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_axi_awvalid |-> m_axi_awid < WBUFS);

  a_m_ar_id_unique :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_axi_arvalid |-> m_rd_id_free);

  a_m_aw_id_unique :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_axi_awvalid |-> m_wr_id_free);

  // Manager: a line in at most one fetch or write-back, and no fetch past its write-back
  a_m_ar_after_aw :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_axi_arvalid |-> !ar_conflict_write);

  a_m_ar_line_unique :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_axi_arvalid |-> !ar_conflict_read);

  a_m_aw_line_unique :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_axi_awvalid |-> !aw_conflict_write);

  // Manager: W bursts pair with AWs in order, so their lead is bounded by the entries
  a_m_w_lead :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_w_lead <= WBUFS && m_w_lead >= -WBUFS);

  // Manager: response channels always open
  a_m_ready :
  assert property (@(posedge clk) rst_n ##1 rst_n |-> m_axi_rready && m_axi_bready);

  // Progress: the oldest request completes within the bound once memory has answered
  // The age saturates past the bounds so that a hang is reported once by each
  a_progress :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) oldest_age_reg != OLDEST_BOUND)
  else $error("request %0d open for %0d cycles with memory idle", oldest_seq_reg, OLDEST_BOUND);

  a_progress_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) oldest_age_reg != PROGRESS_BOUND)
  else $error("request %0d open for %0d cycles once memory had answered", oldest_seq_reg, PROGRESS_BOUND);

  a_table_room :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (s_ar_hs || s_wlast_hs) |-> free_any && (!table_two_entries || second_any));

  // Cover burst type, size and alignment on AR and AW
  genvar t, s, a;
  generate
    for (t = 0; t < 3; t++) begin : g_type
      for (s = 0; s < 6; s++) begin : g_size
        for (a = 0; a < 2; a++) begin : g_align
          if (s > 0 || a == 0) begin : g_point
            c_ar_shape :
            cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
                s_ar_hs && s_axi_arburst == t && s_axi_arsize == s &&
                ((s_axi_araddr[4:0] & ((5'd1 << s) - 5'd1)) != 5'd0) == a);

            c_aw_shape :
            cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
                s_aw_hs && s_axi_awburst == t && s_axi_awsize == s &&
                ((s_axi_awaddr[4:0] & ((5'd1 << s) - 5'd1)) != 5'd0) == a);
          end
        end
      end
    end
  endgenerate

  // Count burst shapes, because some simulators merge the cover points of a generate loop
  int unsigned shape_count[2][3][6][2];
  always @(posedge clk) begin
    if (rst_n === 1'b1 && s_ar_hs && s_axi_arburst < 2'd3 && s_axi_arsize < 3'd6)
      shape_count[0][s_axi_arburst][s_axi_arsize][(s_axi_araddr[4:0]&((5'd1<<s_axi_arsize)-5'd1))!=0]++;
    if (rst_n === 1'b1 && s_aw_hs && s_axi_awburst < 2'd3 && s_axi_awsize < 3'd6)
      shape_count[1][s_axi_awburst][s_axi_awsize][(s_axi_awaddr[4:0]&((5'd1<<s_axi_awsize)-5'd1))!=0]++;
  end

  // Report the burst shapes never seen
  final begin
    int unsigned seen;
    int unsigned total;
    string missing;
    seen = 0;
    total = 0;
    missing = "";
    for (int c = 0; c < 2; c++)
      for (int kind = 0; kind < 3; kind++)
        for (int z = 0; z < 6; z++)
          for (int u = 0; u < 2; u++)
            if (z > 0 || u == 0) begin
              total++;
              if (shape_count[c][kind][z][u] != 0) seen++;
              else missing = {missing, $sformatf(" %s/%s/%0d/%s", c == 0 ? "AR" : "AW",
                                                 kind == 0 ? "FIXED" : (kind == 1 ? "INCR" : "WRAP"), 1 << z,
                                                 u == 0 ? "aligned" : "unaligned")};
            end
    $display("port cover: %0d of %0d burst shapes seen%s%s", seen, total, missing == "" ? "" : ", missing",
             missing);
  end

  // Cover bursts that span lines and the longest burst
  c_ar_multi_line :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      s_ar_hs && s_axi_arburst == `AKG_BURST_INCR && s_axi_arsize == 3'd5 && s_axi_arlen >= 8'd2);
  c_ar_256_beats :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) s_ar_hs && s_axi_arlen == 8'd255);
  c_aw_256_beats :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) s_aw_hs && s_axi_awlen == 8'd255);
  c_w_partial :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      s_w_hs && s_axi_wstrb != 32'hffff_ffff && s_axi_wstrb != 32'd0);
  c_w_empty :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) s_w_hs && s_axi_wstrb == 32'd0);

  // Cover backpressure and error responses
  c_r_backpressure :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      s_axi_rvalid && !s_axi_rready ##1 s_axi_rvalid && !s_axi_rready ##1 s_r_hs);
  c_b_backpressure :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      s_axi_bvalid && !s_axi_bready ##1 s_axi_bvalid && !s_axi_bready ##1 s_b_hs);
  c_r_interleave :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      s_r_hs && !s_axi_rlast ##1 s_r_hs && $changed(s_axi_rid));
  c_r_slverr :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      s_r_hs && s_axi_rresp == `AKG_RESP_SLVERR);
  c_r_decerr :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      s_r_hs && s_axi_rresp == `AKG_RESP_DECERR);
  c_b_slverr :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      s_b_hs && s_axi_bresp == `AKG_RESP_SLVERR);
  c_b_decerr :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      s_b_hs && s_axi_bresp == `AKG_RESP_DECERR);

  // Cover full trackers
  c_reads_full :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rd_total_reg == READS && s_axi_arvalid && !s_axi_arready);
  c_writes_full :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      wr_total_reg == WRITES && s_axi_awvalid && !s_axi_awready);
  c_mshrs_busy :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) $countones(m_rd_busy_reg) == MSHRS);
  c_wbufs_busy :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) $countones(m_wr_busy_reg) == WBUFS);

  // Cover manager-side events
  c_m_fetch_error :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_rlast_hs && m_axi_rresp != `AKG_RESP_OKAY);
  c_m_write_error :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_b_hs && m_axi_bresp != `AKG_RESP_OKAY);
  c_m_poison :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) m_aw_hs && m_axi_awuser);
  c_m_partial_write :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_w_hs && m_axi_wstrb != 32'hffff_ffff);
  c_m_w_before_aw :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) m_w_lead > 0);
  c_m_refetch_after_b :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_ar_hs && last_b_age_reg < 4'd8 && m_axi_araddr[`AKG_ADDR_W-1:6] == last_b_line_reg);

  // Cover reset in mid-traffic and a request in the first cycle after reset
  c_reset_reads :
  cover property (@(posedge clk) rst_n && rd_total_reg != 0 ##1 !rst_n);
  c_reset_writes :
  cover property (@(posedge clk) rst_n && wr_total_reg != 0 ##1 !rst_n);
  c_reset_memory :
  cover property (@(posedge clk) rst_n && memory_owes ##1 !rst_n);
  c_request_after_reset :
  cover property (@(posedge clk) !rst_n ##1 rst_n && (s_axi_arvalid || s_axi_awvalid));

  // Cover the progress watch at work
  c_progress_long :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) oldest_age_reg == OLDEST_BOUND / 8);

endmodule
