// Register block
`include "akg_defs.vh"

module akg_regs #(
    parameter WAYS = 16,
    parameter SETS = 2048,
    parameter MSHRS = 32,
    parameter WBUFS = 16,
    parameter PARTS = 4,
    parameter GROUPS = WAYS / 4
) (
    input  wire clk,
    input  wire rst_n,
    input  wire [11:0] s_apb_paddr,
    input  wire s_apb_psel,
    input  wire s_apb_penable,
    input  wire s_apb_pwrite,
    input  wire [31:0] s_apb_pwdata,
    input  wire [3:0] s_apb_pstrb,
    input  wire [2:0] s_apb_pprot,
    output wire s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire s_apb_pslverr,
    output wire irq,
    input  wire init_done,
    input  wire fe_err_valid,
    input  wire [`AKG_ERR_W-1:0] fe_err_code,
    input  wire [`AKG_ADDR_W-1:0] fe_err_addr,
    output wire [PARTS*GROUPS-1:0] rg_gmask,
    input  wire tp_evt_valid,
    input  wire [`AKG_EVT_W-1:0] tp_evt_kind,
    input  wire [`AKG_PART_W-1:0] tp_evt_part,
    input  wire tp_err_valid,
    input  wire [`AKG_ERR_W-1:0] tp_err_code,
    input  wire [`AKG_ADDR_W-1:0] tp_err_addr,
    input  wire dt_err_valid,
    input  wire [`AKG_ERR_W-1:0] dt_err_code,
    input  wire [`AKG_ADDR_W-1:0] dt_err_addr,
    input  wire wb_err_valid,
    input  wire [`AKG_ERR_W-1:0] wb_err_code,
    input  wire [`AKG_ADDR_W-1:0] wb_err_addr
);

endmodule
