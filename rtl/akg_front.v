// AXI front end
`include "akg_defs.vh"

module akg_front #(
    parameter PARTS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [`AKG_SID_W-1:0] s_axi_awid,
    input wire [`AKG_ADDR_W-1:0] s_axi_awaddr,
    input wire [7:0] s_axi_awlen,
    input wire [2:0] s_axi_awsize,
    input wire [1:0] s_axi_awburst,
    input wire s_axi_awlock,
    input wire [3:0] s_axi_awcache,
    input wire [2:0] s_axi_awprot,
    input wire [3:0] s_axi_awqos,
    input wire [4:0] s_axi_awuser,
    input wire s_axi_awvalid,
    output wire s_axi_awready,
    input wire [`AKG_BEAT_W-1:0] s_axi_wdata,
    input wire [31:0] s_axi_wstrb,
    input wire s_axi_wlast,
    input wire s_axi_wvalid,
    output wire s_axi_wready,
    output wire [`AKG_SID_W-1:0] s_axi_bid,
    output wire [1:0] s_axi_bresp,
    output wire s_axi_bvalid,
    input wire s_axi_bready,
    input wire [`AKG_SID_W-1:0] s_axi_arid,
    input wire [`AKG_ADDR_W-1:0] s_axi_araddr,
    input wire [7:0] s_axi_arlen,
    input wire [2:0] s_axi_arsize,
    input wire [1:0] s_axi_arburst,
    input wire s_axi_arlock,
    input wire [3:0] s_axi_arcache,
    input wire [2:0] s_axi_arprot,
    input wire [3:0] s_axi_arqos,
    input wire [1:0] s_axi_aruser,
    input wire s_axi_arvalid,
    output wire s_axi_arready,
    output wire [`AKG_SID_W-1:0] s_axi_rid,
    output wire [`AKG_BEAT_W-1:0] s_axi_rdata,
    output wire [1:0] s_axi_rresp,
    output wire s_axi_rlast,
    output wire s_axi_rvalid,
    input wire s_axi_rready,
    output wire fe_op_valid,
    output wire [`AKG_QID_W-1:0] fe_op_qid,
    output wire fe_op_write,
    output wire [`AKG_LINE_W-1:0] fe_op_line,
    output wire [`AKG_PART_W-1:0] fe_op_part,
    output wire [`AKG_PART_W-1:0] fe_op_alloc_part,
    output wire fe_op_stash,
    output wire [`AKG_SLOT_W-1:0] fe_op_slot,
    output wire [1:0] fe_op_half,
    output wire [1:0] fe_op_half_full,
    output wire [`AKG_QDEPTH-1:0] fe_kill,
    input wire tp_op_ready,
    input wire tp_cmt_valid,
    input wire [`AKG_QID_W-1:0] tp_cmt_qid,
    input wire tp_cmt_replay,
    input wire tp_cmt_park,
    input wire tp_unpark,
    input wire init_done,
    input wire dt_ret_valid,
    input wire dt_ret_write,
    input wire [`AKG_SLOT_W-1:0] dt_ret_slot,
    input wire [3:0] dt_ret_resp,
    input wire [`AKG_LINE_BITS-1:0] dt_ret_data,
    input wire dt_wdb_rd_valid,
    input wire [`AKG_SLOT_W-1:0] dt_wdb_rd_slot,
    output wire [`AKG_LINE_BITS-1:0] fe_wdb_rd_data,
    output wire [63:0] fe_wdb_rd_strb,
    output wire [1:0] fe_wdb_rd_ue,
    output wire fe_err_valid,
    output wire [`AKG_ERR_W-1:0] fe_err_code,
    output wire [`AKG_ADDR_W-1:0] fe_err_addr,
    output wire fe_rdb_err_valid,
    output wire [`AKG_ERR_W-1:0] fe_rdb_err_code,
    output wire [`AKG_ADDR_W-1:0] fe_rdb_err_addr,
    output wire fe_wdb_err_valid,
    output wire [`AKG_ERR_W-1:0] fe_wdb_err_code,
    output wire [`AKG_ADDR_W-1:0] fe_wdb_err_addr
);

  localparam SID_W = `AKG_SID_W;
  localparam ADDR_W = `AKG_ADDR_W;
  localparam BEAT_W = `AKG_BEAT_W;
  localparam SLOT_W = `AKG_SLOT_W;
  localparam QID_W = `AKG_QID_W;
  localparam LINE_W = `AKG_LINE_W;
  localparam PART_W = `AKG_PART_W;
  localparam RD_BURSTS = 64;
  localparam WR_BURSTS = 32;
  // Channel widths with burst geometry
  localparam AR_GEOM_W = 1 + 7 + 6 + 3 + 5 + 1 + 6 + 3;
  localparam AW_GEOM_W = 1 + 3 + 9;
  localparam AR_W = SID_W + ADDR_W + 8 + 2 + 2 + AR_GEOM_W;
  localparam AW_W = SID_W + ADDR_W + 8 + 2 + 5 + AW_GEOM_W;
  localparam W_W = BEAT_W + 32 + 1;

  // Accept and ignore lock, cache, protection and QoS
  // Exclusive accesses are served as normal ones and answered OKAY.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_attrs = &{1'b0, s_axi_awlock, s_axi_awcache, s_axi_awprot, s_axi_awqos, s_axi_arlock,
                        s_axi_arcache, s_axi_arprot, s_axi_arqos};
  /* verilator lint_on UNUSEDSIGNAL */

  // Count bursts against the trackers
  reg [6:0] rd_count_reg;
  reg [5:0] wr_count_reg;
  reg [5:0] w_open_reg;

  wire ar_hs = s_axi_arvalid && s_axi_arready;
  wire aw_hs = s_axi_awvalid && s_axi_awready;
  wire w_last_hs = s_axi_wvalid && s_axi_wready && s_axi_wlast;
  wire rd_done;
  wire wr_done = s_axi_bvalid && s_axi_bready;

  wire [6:0] rd_count_next = rd_count_reg + {6'd0, ar_hs} - {6'd0, rd_done};
  wire [5:0] wr_count_next = wr_count_reg + {5'd0, aw_hs} - {5'd0, wr_done};
  wire [5:0] w_open_next = w_open_reg + {5'd0, aw_hs} - {5'd0, w_last_hs};

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_count_reg <= 7'd0;
      wr_count_reg <= 6'd0;
      w_open_reg   <= 6'd0;
    end else begin
      rd_count_reg <= rd_count_next;
      wr_count_reg <= wr_count_next;
      w_open_reg   <= w_open_next;
    end
  end

  // Size bursts at the ports
  // The geometry is computed before the skid registers so that the first op of a burst
  // leaves the skid register with its checks and counts already known.
  wire ar_in_bad;
  wire [6:0] ar_in_extra_ops;
  wire [5:0] ar_in_end_off;
  wire [2:0] ar_in_size;
  wire [4:0] ar_in_bytes_mask;
  wire ar_in_wrap_small;
  wire [8:0] ar_in_region_mask;
  wire [2:0] ar_in_line_mask;

  akg_front_geom u_ar_geom (
      .addr(s_axi_araddr[11:0]),
      .len(s_axi_arlen),
      .size(s_axi_arsize),
      .burst(s_axi_arburst),
      .bad(ar_in_bad),
      .extra_ops(ar_in_extra_ops),
      .end_off(ar_in_end_off),
      .size_eff(ar_in_size),
      .bytes_mask(ar_in_bytes_mask),
      .wrap_small(ar_in_wrap_small),
      .region_mask(ar_in_region_mask),
      .line_mask(ar_in_line_mask)
  );

  wire aw_in_bad;
  wire [2:0] aw_in_size;
  wire [8:0] aw_in_region_mask;

  // Leave out AW geometry that writes do not use
  /* verilator lint_off UNUSEDSIGNAL */
  wire [6:0] aw_in_extra_ops;
  wire [5:0] aw_in_end_off;
  wire [4:0] aw_in_bytes_mask;
  wire aw_in_wrap_small;
  wire [2:0] aw_in_line_mask;
  wire unused_aw_geom = &{1'b0, aw_in_extra_ops, aw_in_end_off, aw_in_bytes_mask, aw_in_wrap_small,
                          aw_in_line_mask, ar_in_region_mask[8:6]};
  /* verilator lint_on UNUSEDSIGNAL */

  akg_front_geom u_aw_geom (
      .addr(s_axi_awaddr[11:0]),
      .len(s_axi_awlen),
      .size(s_axi_awsize),
      .burst(s_axi_awburst),
      .bad(aw_in_bad),
      .extra_ops(aw_in_extra_ops),
      .end_off(aw_in_end_off),
      .size_eff(aw_in_size),
      .bytes_mask(aw_in_bytes_mask),
      .wrap_small(aw_in_wrap_small),
      .region_mask(aw_in_region_mask),
      .line_mask(aw_in_line_mask)
  );

  // Register AR, AW and W
  // W opens only for bursts whose AW has been accepted.
  wire ar_valid;
  wire [AR_W-1:0] ar_data;
  wire ar_pop;
  wire aw_valid;
  wire [AW_W-1:0] aw_data;
  wire aw_pop;
  wire w_valid;
  wire [W_W-1:0] w_data;
  wire w_pop;

  akg_front_skid #(
      .WIDTH(AR_W)
  ) u_ar_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_enable(init_done && (rd_count_next < RD_BURSTS)),
      .in_valid(s_axi_arvalid),
      .in_data({
        s_axi_arid,
        s_axi_araddr,
        s_axi_arlen,
        s_axi_arburst,
        s_axi_aruser,
        ar_in_bad,
        ar_in_extra_ops,
        ar_in_end_off,
        ar_in_size,
        ar_in_bytes_mask,
        ar_in_wrap_small,
        ar_in_region_mask[5:0],
        ar_in_line_mask
      }),
      .in_ready(s_axi_arready),
      .out_valid(ar_valid),
      .out_data(ar_data),
      .out_ready(ar_pop)
  );

  akg_front_skid #(
      .WIDTH(AW_W)
  ) u_aw_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_enable(init_done && (wr_count_next < WR_BURSTS)),
      .in_valid(s_axi_awvalid),
      .in_data({
        s_axi_awid,
        s_axi_awaddr,
        s_axi_awlen,
        s_axi_awburst,
        s_axi_awuser,
        aw_in_bad,
        aw_in_size,
        aw_in_region_mask
      }),
      .in_ready(s_axi_awready),
      .out_valid(aw_valid),
      .out_data(aw_data),
      .out_ready(aw_pop)
  );

  akg_front_skid #(
      .WIDTH(W_W)
  ) u_w_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_enable(init_done && (w_open_next != 6'd0)),
      .in_valid(s_axi_wvalid),
      .in_data({s_axi_wdata, s_axi_wstrb, s_axi_wlast}),
      .in_ready(s_axi_wready),
      .out_valid(w_valid),
      .out_data(w_data),
      .out_ready(w_pop)
  );

  wire [SID_W-1:0] ar_id;
  wire [ADDR_W-1:0] ar_addr;
  wire [7:0] ar_len;
  wire [1:0] ar_burst;
  wire [1:0] ar_user;
  wire ar_geom_bad;
  wire [6:0] ar_geom_extra_ops;
  wire [5:0] ar_geom_end_off;
  wire [2:0] ar_geom_size;
  wire [4:0] ar_geom_bytes_mask;
  wire ar_geom_wrap_small;
  wire [5:0] ar_geom_region_mask;
  wire [2:0] ar_geom_line_mask;
  assign {ar_id, ar_addr, ar_len, ar_burst, ar_user, ar_geom_bad, ar_geom_extra_ops,
          ar_geom_end_off, ar_geom_size, ar_geom_bytes_mask, ar_geom_wrap_small,
          ar_geom_region_mask, ar_geom_line_mask} = ar_data;

  wire [SID_W-1:0] aw_id;
  wire [ADDR_W-1:0] aw_addr;
  wire [7:0] aw_len;
  wire [1:0] aw_burst;
  wire [4:0] aw_user;
  wire aw_geom_bad;
  wire [2:0] aw_geom_size;
  wire [8:0] aw_geom_region_mask;
  assign {aw_id, aw_addr, aw_len, aw_burst, aw_user, aw_geom_bad, aw_geom_size,
          aw_geom_region_mask} = aw_data;

  wire [BEAT_W-1:0] w_beat;
  wire [31:0] w_strb;
  wire w_last;
  assign {w_beat, w_strb, w_last} = w_data;

  // Split reads
  wire rs_req;
  wire [LINE_W-1:0] rs_line;
  wire [PART_W-1:0] rs_part;
  wire [1:0] rs_half;
  wire rs_grant;
  wire rdb_slot_valid;
  wire [SLOT_W-1:0] rdb_slot;
  wire enq_ready;
  wire [QID_W-1:0] enq_qid;
  wire sd_wr_valid;
  wire [SLOT_W-1:0] sd_wr_slot;
  wire [SID_W-1:0] sd_wr_id;
  wire [5:0] sd_wr_off;
  wire [2:0] sd_wr_size;
  wire [5:0] sd_wr_mask;
  wire [7:0] sd_wr_beats;
  wire sd_wr_last;
  wire sd_fix_valid;
  wire [SLOT_W-1:0] sd_fix_slot;
  wire [7:0] sd_fix_beats;
  wire kill_valid;
  wire [QID_W-1:0] kill_qid;
  wire rd_err_valid;
  wire [ADDR_W-1:0] rd_err_addr;
  wire rd_err_ready;
  wire rs_revisit_valid;
  wire [LINE_W-1:0] rs_revisit_line;

  akg_front_rsplit #(
      .PARTS(PARTS)
  ) u_rsplit (
      .clk(clk),
      .rst_n(rst_n),
      .ar_valid(ar_valid),
      .ar_id(ar_id),
      .ar_addr(ar_addr),
      .ar_len(ar_len),
      .ar_burst(ar_burst),
      .ar_user(ar_user),
      .ar_geom_bad(ar_geom_bad),
      .ar_geom_extra_ops(ar_geom_extra_ops),
      .ar_geom_end_off(ar_geom_end_off),
      .ar_geom_size(ar_geom_size),
      .ar_geom_bytes_mask(ar_geom_bytes_mask),
      .ar_geom_wrap_small(ar_geom_wrap_small),
      .ar_geom_region_mask(ar_geom_region_mask),
      .ar_geom_line_mask(ar_geom_line_mask),
      .ar_pop(ar_pop),
      .slot_valid(rdb_slot_valid),
      .slot_idx(rdb_slot),
      .req_valid(rs_req),
      .req_line(rs_line),
      .req_part(rs_part),
      .req_half(rs_half),
      .grant(rs_grant),
      .grant_qid(enq_qid),
      .sd_wr_valid(sd_wr_valid),
      .sd_wr_slot(sd_wr_slot),
      .sd_wr_id(sd_wr_id),
      .sd_wr_off(sd_wr_off),
      .sd_wr_size(sd_wr_size),
      .sd_wr_mask(sd_wr_mask),
      .sd_wr_beats(sd_wr_beats),
      .sd_wr_last(sd_wr_last),
      .sd_fix_valid(sd_fix_valid),
      .sd_fix_slot(sd_fix_slot),
      .sd_fix_beats(sd_fix_beats),
      .kill_valid(kill_valid),
      .kill_qid(kill_qid),
      .revisit_valid(rs_revisit_valid),
      .revisit_line(rs_revisit_line),
      .err_valid(rd_err_valid),
      .err_addr(rd_err_addr),
      .err_ready(rd_err_ready)
  );

  // Assemble writes
  wire ws_req;
  wire [LINE_W-1:0] ws_line;
  wire [PART_W-1:0] ws_part;
  wire [PART_W-1:0] ws_alloc_part;
  wire ws_stash;
  wire [SLOT_W-1:0] ws_slot;
  wire [1:0] ws_half;
  wire [1:0] ws_half_full;
  wire ws_grant;
  wire wr_err_valid;
  wire [ADDR_W-1:0] wr_err_addr;
  wire wr_err_ready;

  akg_front_write #(
      .PARTS(PARTS)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .aw_valid(aw_valid),
      .aw_id(aw_id),
      .aw_addr(aw_addr),
      .aw_len(aw_len),
      .aw_burst(aw_burst),
      .aw_user(aw_user),
      .aw_geom_bad(aw_geom_bad),
      .aw_geom_size(aw_geom_size),
      .aw_geom_region_mask(aw_geom_region_mask),
      .aw_pop(aw_pop),
      .w_valid(w_valid),
      .w_data(w_beat),
      .w_strb(w_strb),
      .w_last(w_last),
      .w_pop(w_pop),
      .req_valid(ws_req),
      .req_line(ws_line),
      .req_part(ws_part),
      .req_alloc_part(ws_alloc_part),
      .req_stash(ws_stash),
      .req_slot(ws_slot),
      .req_half(ws_half),
      .req_half_full(ws_half_full),
      .grant(ws_grant),
      .ret_valid(dt_ret_valid && dt_ret_write),
      .ret_slot(dt_ret_slot),
      .ret_resp(dt_ret_resp[1:0]),
      .dt_wdb_rd_valid(dt_wdb_rd_valid),
      .dt_wdb_rd_slot(dt_wdb_rd_slot),
      .fe_wdb_rd_data(fe_wdb_rd_data),
      .fe_wdb_rd_strb(fe_wdb_rd_strb),
      .fe_wdb_rd_ue(fe_wdb_rd_ue),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .err_valid(wr_err_valid),
      .err_addr(wr_err_addr),
      .err_ready(wr_err_ready),
      .wdb_err_valid(fe_wdb_err_valid),
      .wdb_err_code(fe_wdb_err_code),
      .wdb_err_addr(fe_wdb_err_addr)
  );

  // Share the issue queue between reads and writes
  // Take turns when both ask, so a long read burst cannot hold writes back. A write to the first
  // line of a WRAP read that comes back to that line waits for the read's last op.
  reg  prefer_write_reg;
  wire ws_hold = rs_revisit_valid && (ws_line == rs_revisit_line);

  assign rs_grant = enq_ready && rs_req && (!ws_req || !prefer_write_reg || ws_hold);
  assign ws_grant = enq_ready && ws_req && !ws_hold && (!rs_req || prefer_write_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      prefer_write_reg <= 1'b0;
    end else begin
      if (rs_grant && ws_req) prefer_write_reg <= 1'b1;
      else if (ws_grant && rs_req) prefer_write_reg <= 1'b0;
    end
  end

  wire cmt_valid;
  wire cmt_write;
  wire cmt_killed;
  wire [SLOT_W-1:0] cmt_slot;

  akg_front_iq u_iq (
      .clk(clk),
      .rst_n(rst_n),
      .enq_valid(rs_grant || ws_grant),
      .enq_write(ws_grant),
      .enq_line(ws_grant ? ws_line : rs_line),
      .enq_part(ws_grant ? ws_part : rs_part),
      .enq_alloc_part(ws_grant ? ws_alloc_part : rs_part),
      .enq_stash(ws_grant && ws_stash),
      .enq_slot(ws_grant ? ws_slot : rdb_slot),
      .enq_half(ws_grant ? ws_half : rs_half),
      .enq_half_full(ws_grant ? ws_half_full : 2'b00),
      .enq_ready(enq_ready),
      .enq_qid(enq_qid),
      .kill_valid(kill_valid),
      .kill_qid(kill_qid),
      .fe_op_valid(fe_op_valid),
      .fe_op_qid(fe_op_qid),
      .fe_op_write(fe_op_write),
      .fe_op_line(fe_op_line),
      .fe_op_part(fe_op_part),
      .fe_op_alloc_part(fe_op_alloc_part),
      .fe_op_stash(fe_op_stash),
      .fe_op_slot(fe_op_slot),
      .fe_op_half(fe_op_half),
      .fe_op_half_full(fe_op_half_full),
      .fe_kill(fe_kill),
      .tp_op_ready(tp_op_ready),
      .tp_cmt_valid(tp_cmt_valid),
      .tp_cmt_qid(tp_cmt_qid),
      .tp_cmt_replay(tp_cmt_replay),
      .tp_cmt_park(tp_cmt_park),
      .tp_unpark(tp_unpark),
      .cmt_valid(cmt_valid),
      .cmt_write(cmt_write),
      .cmt_killed(cmt_killed),
      .cmt_slot(cmt_slot)
  );

  // Return read data
  akg_front_rdata u_rdata (
      .clk(clk),
      .rst_n(rst_n),
      .slot_valid(rdb_slot_valid),
      .slot_idx(rdb_slot),
      .slot_pop(rs_grant),
      .sd_wr_valid(sd_wr_valid),
      .sd_wr_slot(sd_wr_slot),
      .sd_wr_id(sd_wr_id),
      .sd_wr_off(sd_wr_off),
      .sd_wr_size(sd_wr_size),
      .sd_wr_mask(sd_wr_mask),
      .sd_wr_beats(sd_wr_beats),
      .sd_wr_last(sd_wr_last),
      .sd_fix_valid(sd_fix_valid),
      .sd_fix_slot(sd_fix_slot),
      .sd_fix_beats(sd_fix_beats),
      .killed_valid(cmt_valid && cmt_killed && !cmt_write),
      .killed_slot(cmt_slot),
      .ret_valid(dt_ret_valid && !dt_ret_write),
      .ret_slot(dt_ret_slot),
      .ret_resp(dt_ret_resp),
      .ret_data(dt_ret_data),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .burst_done(rd_done),
      .err_valid(fe_rdb_err_valid),
      .err_code(fe_rdb_err_code),
      .err_addr(fe_rdb_err_addr)
  );

  // Log malformed bursts
  // Reads and writes take turns on the single event port.
  reg err_valid_reg;
  reg [ADDR_W-1:0] err_addr_reg;
  reg err_turn_write_reg;

  assign rd_err_ready = rd_err_valid && (!wr_err_valid || !err_turn_write_reg);
  assign wr_err_ready = wr_err_valid && (!rd_err_valid || err_turn_write_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_turn_write_reg <= 1'b0;
    end else begin
      err_valid_reg <= rd_err_ready || wr_err_ready;
      if (rd_err_ready) err_turn_write_reg <= 1'b1;
      else if (wr_err_ready) err_turn_write_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rd_err_ready) err_addr_reg <= rd_err_addr;
    else if (wr_err_ready) err_addr_reg <= wr_err_addr;
  end

  assign fe_err_valid = err_valid_reg;
  assign fe_err_code  = `AKG_ERR_MALFORMED;
  assign fe_err_addr  = err_addr_reg;

endmodule
