// Port model of the 2048 x 39 single-port SRAM macro
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
// The macro's behaviour comes from its library, so this model only declares
// its pins and leaves the read data undriven.
(* blackbox *)
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output wire [38:0] rd_out
);
endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
