// Write-back buffer checker
`include "akg_defs.vh"

module akg_wbuf_chk #(
    parameter WBUFS  = 16,
    parameter WBUF_W = $clog2(WBUFS)
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [      WBUFS-1:0] valid_reg,
    input wire [      WBUFS-1:0] wthru_reg,
    input wire [      WBUFS-1:0] arrived_reg,
    input wire [      WBUFS-1:0] done_reg,
    input wire [            2:0] hold_count,
    input wire [      WBUFS-1:0] send_reg,
    input wire [      WBUFS-1:0] poison_reg,
    input wire                   cand_valid,
    input wire [     WBUF_W-1:0] cand_idx,
    input wire                   cand_poison,
    input wire                   aw_start,
    input wire                   row_hold,
    input wire                   row_wthru,
    input wire [            7:0] row_words,
    input wire                   ram_rd_en,
    input wire [     WBUF_W-1:0] ram_rd_addr,
    input wire                   row_wait,
    input wire                   w_read,
    input wire [     WBUF_W-1:0] read_pick,
    input wire                   b_log,
    input wire [ `AKG_ERR_W-1:0] b_log_code,
    input wire                   fail2_valid_reg,
    input wire                   read2_valid_reg,
    input wire                   fwd2_valid_reg,
    input wire                   ram_ue,
    input wire                   ram_ce,
    input wire [      WBUFS-1:0] logged_reg,
    input wire [     WBUF_W-1:0] ram_err_idx,
    input wire [ `AKG_MID_W-1:0] m_axi_arid,
    input wire [`AKG_ADDR_W-1:0] m_axi_araddr,
    input wire                   m_axi_arvalid,
    input wire                   m_axi_arready,
    input wire                   m_axi_rready,
    input wire [ `AKG_MID_W-1:0] m_axi_awid,
    input wire [`AKG_ADDR_W-1:0] m_axi_awaddr,
    input wire                   m_axi_awuser,
    input wire                   m_axi_awvalid,
    input wire                   m_axi_awready,
    input wire [`AKG_BEAT_W-1:0] m_axi_wdata,
    input wire [           31:0] m_axi_wstrb,
    input wire                   m_axi_wlast,
    input wire                   m_axi_wvalid,
    input wire                   m_axi_wready,
    input wire [ `AKG_MID_W-1:0] m_axi_bid,
    input wire                   m_axi_bvalid,
    input wire                   m_axi_bready,
    input wire                   wb_fetch_ready,
    input wire                   wb_ms_r_valid,
    input wire                   wb_free_valid,
    input wire [     WBUF_W-1:0] wb_free_idx,
    input wire                   tp_wb_alloc_valid,
    input wire [     WBUF_W-1:0] tp_wb_alloc_idx,
    input wire                   dt_wb_valid,
    input wire [     WBUF_W-1:0] dt_wb_idx,
    input wire                   dt_wb_rd_valid,
    input wire [     WBUF_W-1:0] dt_wb_rd_idx,
    input wire                   wb_dt_rd_wait,
    input wire                   wb_dt_cmp_valid,
    input wire [`AKG_SLOT_W-1:0] wb_dt_cmp_slot,
    input wire [            1:0] wb_dt_cmp_resp,
    input wire                   dt_wb_cmp_ready,
    input wire                   wb_fail_valid,
    input wire                   wb_fill_err_valid,
    input wire                   wb_wr_err_valid,
    input wire [ `AKG_ERR_W-1:0] wb_wr_err_code,
    input wire                   wb_ram_err_valid,
    input wire [ `AKG_ERR_W-1:0] wb_ram_err_code
);

  reg w_second_reg;

  // Track the W beat within a burst
  always @(posedge clk) begin
    if (!rst_n) w_second_reg <= 1'b0;
    else if (m_axi_wvalid && m_axi_wready) w_second_reg <= !w_second_reg;
  end

  // Hold manager requests until accepted
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awuser
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  // Send two beats per burst
  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> m_axi_wlast == w_second_reg);

  // Keep RREADY and BREADY high outside reset
  a_ready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> m_axi_rready && m_axi_bready);

  // Keep valids and readies low through reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 1'b1 |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready &&
      !wb_fetch_ready && !wb_ms_r_valid && !wb_free_valid && !wb_dt_cmp_valid &&
      !wb_fill_err_valid && !wb_wr_err_valid && !wb_ram_err_valid && !wb_fail_valid);

  // Allocate only the advertised free entry
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_wb_alloc_valid |-> wb_free_valid && tp_wb_alloc_idx == wb_free_idx &&
      !valid_reg[tp_wb_alloc_idx]);

  a_free_exact :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> wb_free_valid == !(&valid_reg));

  // Deliver data once to a waiting entry
  a_data_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_wb_valid |-> valid_reg[dt_wb_idx] && !arrived_reg[dt_wb_idx]);

  reg [WBUFS-1:0] readable_reg;

  // Track eviction data that stays readable until the entry is allocated again
  always @(posedge clk) begin
    if (!rst_n) readable_reg <= {WBUFS{1'b0}};
    else begin
      if (dt_wb_valid && !wthru_reg[dt_wb_idx]) readable_reg[dt_wb_idx] <= 1'b1;
      if (tp_wb_alloc_valid) readable_reg[tp_wb_alloc_idx] <= 1'b0;
    end
  end

  // Forward only from eviction data not yet replaced
  // The tag pipe may forward from an entry whose B arrived after the lookup, because the
  // freed entry keeps its data until it is allocated again.
  a_fwd_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      dt_wb_rd_valid |-> readable_reg[dt_wb_rd_idx]);

  // Answer B only for an unfinished write
  a_b_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid |-> valid_reg[m_axi_bid[WBUF_W-1:0]] && !done_reg[m_axi_bid[WBUF_W-1:0]]);

  // Hold a completion until taken
  a_cmp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_dt_cmp_valid && !dt_wb_cmp_ready |=> wb_dt_cmp_valid && $stable(
      wb_dt_cmp_slot
  ) && $stable(
      wb_dt_cmp_resp
  ));

  // Never overflow the hold
  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hold_count <= 3'd4);

  // Send an address only for a decoded row, with the poison that its decode left
  a_aw_after_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_start |-> valid_reg[cand_idx] && arrived_reg[cand_idx] && !send_reg[cand_idx]);

  a_aw_poison_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_start |-> cand_poison == poison_reg[cand_idx]);

  // Offer a held row's address in the next cycle unless one waits
  a_aw_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_valid && !m_axi_awvalid |=> m_axi_awvalid);

  // Never hold an eviction row that writes nothing
  a_eviction_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_hold && !row_wthru |-> row_words != 8'h00);

  // Never read a row in the cycle it is written
  a_data_ram_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ram_rd_en && dt_wb_valid && ram_rd_addr == dt_wb_idx));

  a_strb_ram_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(w_read && dt_wb_valid && read_pick == dt_wb_idx));

  // Report every error event, one cycle later
  a_wr_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_log |=> wb_wr_err_valid && wb_wr_err_code == $past(b_log_code));

  a_wr_event_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_wr_err_valid |-> $past(b_log));

  a_fill_event :
  assert property (@(posedge clk) disable iff (!rst_n) wb_fill_err_valid == fail2_valid_reg);

  // Log an entry's uncorrectable rows once, and every correctable read
  a_ram_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read2_valid_reg || fwd2_valid_reg) && ((ram_ue && !logged_reg[ram_err_idx]) || (!ram_ue && ram_ce))
      |=> wb_ram_err_valid && wb_ram_err_code == ($past(ram_ue) ? 4'd13 : 4'd15));

  a_ram_event_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read2_valid_reg || fwd2_valid_reg) && ram_ue && logged_reg[ram_err_idx] |=> !wb_ram_err_valid);

  reg [2:0] row_stall_reg;

  // Count cycles a row waits behind forwards
  always @(posedge clk) begin
    if (!rst_n) row_stall_reg <= 3'd0;
    else if (row_wait && !w_read && row_stall_reg != 3'd7) row_stall_reg <= row_stall_reg + 3'd1;
    else if (!(row_wait && !w_read)) row_stall_reg <= 3'd0;
  end

  // Read a waiting row within 7 cycles of its first forward
  // The report reaches akg_data one cycle later, its hold request the tag pipe one more, and the
  // empty T0 cycle that follows reaches D0 four cycles after that.
  a_row_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n) row_wait && !w_read |-> row_stall_reg < 3'd7);

  a_row_wait_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_wait && dt_wb_rd_valid |=> wb_dt_rd_wait);

  // Keep forward and W-channel checks apart
  a_ram_read_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(read2_valid_reg && fwd2_valid_reg));

  c_aw_poison :
  cover property (@(posedge clk) disable iff (!rst_n) aw_start && cand_poison);

  c_event_pair :
  cover property (@(posedge clk) disable iff (!rst_n) wb_fill_err_valid && wb_wr_err_valid);

  c_ar_held :
  cover property (@(posedge clk) disable iff (!rst_n) !wb_fetch_ready && !m_axi_arvalid && $past(
      rst_n
  ));

endmodule
