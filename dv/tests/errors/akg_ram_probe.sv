// RAM model access for the error tests
`include "akg_defs.vh"

// Serve the error tests' accesses to one behavioral RAM model. The probe is bound into the model
// and reaches its array by the model's name. Verilator resolves that name to the right instance
// only in the probe's own process, not in class code or in a task called from a class, so a test
// hands each access over through the handle.
module akg_ram_probe_sp #(
    parameter DEPTH = 1,
    parameter WIDTH = 1
) ();
  import akg_test_pkg::*;

  akg_ram_access handle;
  longint unsigned cycle = 0;

  initial begin
    handle = new($sformatf("%m"), DEPTH, WIDTH);
    akg_ram_access::register(handle);
    forever begin
      @(handle.request);
      if (handle.flip) akg_ram_sp.mem[handle.row][handle.index] = !akg_ram_sp.mem[handle.row][handle.index];
      else handle.data = AKG_RAM_MAX_W'(akg_ram_sp.mem[handle.row]);
      handle.served = 1;
    end
  end

  // Count the reads presented on the wrapper's enable, for the scrubber tests
  always @(posedge akg_ram_sp.clk) begin
    cycle <= cycle + 1;
    if (handle != null && akg_ram_sp.en === 1'b1 && akg_ram_sp.we === 1'b0)
      handle.note_read(cycle, int'(akg_ram_sp.addr));
  end
endmodule

module akg_ram_probe_1r1w #(
    parameter DEPTH = 1,
    parameter WIDTH = 1
) ();
  import akg_test_pkg::*;

  akg_ram_access handle;

  initial begin
    handle = new($sformatf("%m"), DEPTH, WIDTH);
    akg_ram_access::register(handle);
    forever begin
      @(handle.request);
      if (handle.flip) akg_ram_1r1w.mem[handle.row][handle.index] = !akg_ram_1r1w.mem[handle.row][handle.index];
      else handle.data = AKG_RAM_MAX_W'(akg_ram_1r1w.mem[handle.row]);
      handle.served = 1;
    end
  end
endmodule

bind akg_ram_sp akg_ram_probe_sp #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_test_probe ();

bind akg_ram_1r1w akg_ram_probe_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_test_probe ();

// Record the cycle in which each front write op commits, for completion bounds
module akg_commit_probe (
    input wire clk,
    input wire rst_n,
    input wire fe_op_valid,
    input wire tp_op_ready,
    input wire [`AKG_QID_W-1:0] fe_op_qid,
    input wire fe_op_write,
    input wire [`AKG_LINE_W-1:0] fe_op_line,
    input wire tp_cmt_valid,
    input wire [`AKG_QID_W-1:0] tp_cmt_qid,
    input wire tp_cmt_replay
);
  import akg_test_pkg::*;

  longint unsigned cycle = 0;
  reg entry_write[0:(1<<`AKG_QID_W)-1];
  reg [`AKG_LINE_W-1:0] entry_line[0:(1<<`AKG_QID_W)-1];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && fe_op_valid && tp_op_ready) begin
      entry_write[fe_op_qid] <= fe_op_write;
      entry_line[fe_op_qid] <= fe_op_line;
    end
    if (rst_n && tp_cmt_valid && !tp_cmt_replay && entry_write[tp_cmt_qid] === 1'b1)
      akg_commit_log::add(entry_line[tp_cmt_qid], cycle);
    if (rst_n && tp_cmt_valid && tp_cmt_replay && entry_write[tp_cmt_qid] === 1'b1)
      akg_commit_log::add_replay(entry_line[tp_cmt_qid], cycle);
  end
endmodule

bind akg_slc akg_commit_probe u_commit_probe (
    .clk(clk),
    .rst_n(rst_n),
    .fe_op_valid(fe_op_valid),
    .tp_op_ready(tp_op_ready),
    .fe_op_qid(fe_op_qid),
    .fe_op_write(fe_op_write),
    .fe_op_line(fe_op_line),
    .tp_cmt_valid(tp_cmt_valid),
    .tp_cmt_qid(tp_cmt_qid),
    .tp_cmt_replay(tp_cmt_replay)
);
