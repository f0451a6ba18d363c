// Replacement state
`include "akg_defs.vh"

module akg_repl #(
    parameter WAYS = 16,
    parameter SETS = 2048,
    parameter SET_W = $clog2(SETS),
    parameter WAY_W = $clog2(WAYS),
    parameter GROUPS = WAYS / 4
) (
    input  wire clk,
    input  wire rst_n,
    input  wire tp_rp_rd_valid,
    input  wire [SET_W-1:0] tp_rp_rd_set,
    input  wire [GROUPS-1:0] tp_rp_t3_group_mask,
    input  wire [WAYS-1:0] tp_rp_t3_rsv,
    output wire rp_t3_victim_valid,
    output wire [WAY_W-1:0] rp_t3_victim_way,
    output wire rp_t3_err,
    input  wire tp_rp_upd_valid,
    input  wire tp_rp_upd_promote,
    input  wire [WAY_W-1:0] tp_rp_upd_way,
    input  wire tp_rp_upd_alloc,
    output wire rp_init_done
);

endmodule
