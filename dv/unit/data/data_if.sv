// Data array unit test interface
`include "akg_defs.vh"

interface data_if #(
    parameter SET_W  = 3,
    parameter WAY_W  = 2,
    parameter MSHR_W = 2,
    parameter WBUF_W = 2,
    parameter TAG_W  = 34 - SET_W
) (
    input logic clk
);
  logic rst_n;
  logic dt_ret_valid;
  logic dt_ret_write;
  logic [`AKG_SLOT_W-1:0] dt_ret_slot;
  logic [3:0] dt_ret_resp;
  logic [`AKG_LINE_BITS-1:0] dt_ret_data;
  logic dt_wdb_rd_valid;
  logic [`AKG_SLOT_W-1:0] dt_wdb_rd_slot;
  logic [`AKG_LINE_BITS-1:0] fe_wdb_rd_data;
  logic [63:0] fe_wdb_rd_strb;
  logic [1:0] fe_wdb_rd_ue;
  logic ms_dt_fill_valid;
  logic [2:0] ms_dt_fill_ntgt;
  logic [3:0] ms_dt_fill_tgt_write;
  logic [4*`AKG_SLOT_W-1:0] ms_dt_fill_tgt_slot;
  logic [1:0] ms_dt_fill_resp;
  logic [`AKG_LINE_BITS-1:0] ms_dt_fill_data;
  logic [7:0] ms_dt_fill_ue;
  logic ms_dt_fill_nofetch;
  logic tp_dop_valid;
  logic [`AKG_DOP_W-1:0] tp_dop_kind;
  logic [SET_W-1:0] tp_dop_set;
  logic [WAY_W-1:0] tp_dop_way;
  logic [`AKG_SLOT_W-1:0] tp_dop_slot;
  logic tp_dop_write;
  logic [1:0] tp_dop_half;
  logic [1:0] tp_dop_half_full;
  logic [1:0] tp_dop_resp;
  logic [MSHR_W-1:0] tp_dop_mshr;
  logic [WBUF_W-1:0] tp_dop_wbuf;
  logic tp_dop_noalloc;
  logic [TAG_W-1:0] tp_dop_tag;
  logic tp_dop_dirty;
  logic dt_hold_req;
  logic dt_init_done;
  logic dt_wb_valid;
  logic [WBUF_W-1:0] dt_wb_idx;
  logic [`AKG_LINE_BITS-1:0] dt_wb_data;
  logic [63:0] dt_wb_strb;
  logic dt_wb_poison;
  logic dt_wb_drop;
  logic [7:0] dt_wb_words;
  logic dt_wb_rd_valid;
  logic [WBUF_W-1:0] dt_wb_rd_idx;
  logic [`AKG_LINE_BITS-1:0] wb_dt_rd_data;
  logic [1:0] wb_dt_rd_ue;
  logic wb_dt_rd_wait;
  logic wb_dt_cmp_valid;
  logic [`AKG_SLOT_W-1:0] wb_dt_cmp_slot;
  logic [1:0] wb_dt_cmp_resp;
  logic dt_wb_cmp_ready;
  logic dt_err_valid;
  logic [`AKG_ERR_W-1:0] dt_err_code;
  logic [`AKG_ADDR_W-1:0] dt_err_addr;
  logic dt_rt_valid;
  logic [SET_W-1:0] dt_rt_set;
  logic [WAY_W-1:0] dt_rt_way;
  logic [TAG_W-1:0] dt_rt_tag;
  logic dt_rt_any;
  logic dt_rt_room;
  logic tp_rt_ready;
  logic tp_rt_done_valid;
  logic tp_rt_done_retry;
  logic tp_rt_done_wb;
endinterface
