// Port model of the 64 x 64 register file macro, one read and one write port
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
// The macro's behaviour comes from its library, so this model only declares
// its pins and leaves the read data undriven.
(* blackbox *)
module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);
endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
