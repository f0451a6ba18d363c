// RAM model access for the error tests

// Leave the probes out of Verilator builds, which cannot resolve the upward task calls. The error
// tests then find no RAM model and fail.
`ifndef VERILATOR

// Reach the behavioral RAM models from the test classes, which live in a package and so cannot
// name instances. Each bound probe registers itself under its RAM's instance path.
module akg_ram_probe_sp #(
    parameter DEPTH = 1,
    parameter WIDTH = 1
) ();
  import akg_test_pkg::*;

  task automatic flip_row_bit(int unsigned row, int unsigned index);
    akg_ram_sp.flip_bit(row, index);
  endtask

  function automatic bit [AKG_RAM_MAX_W-1:0] peek_row(int unsigned row);
    return AKG_RAM_MAX_W'(akg_ram_sp.peek(row));
  endfunction

  class probe extends akg_ram_access;
    function new(string path);
      super.new(path, DEPTH, WIDTH);
    endfunction
    virtual task flip_bit(int unsigned row, int unsigned index);
      flip_row_bit(row, index);
    endtask
    virtual function bit [AKG_RAM_MAX_W-1:0] peek(int unsigned row);
      return peek_row(row);
    endfunction
  endclass

  initial begin
    probe handle;
    handle = new($sformatf("%m"));
    akg_ram_access::register(handle);
  end
endmodule

module akg_ram_probe_1r1w #(
    parameter DEPTH = 1,
    parameter WIDTH = 1
) ();
  import akg_test_pkg::*;

  task automatic flip_row_bit(int unsigned row, int unsigned index);
    akg_ram_1r1w.flip_bit(row, index);
  endtask

  function automatic bit [AKG_RAM_MAX_W-1:0] peek_row(int unsigned row);
    return AKG_RAM_MAX_W'(akg_ram_1r1w.peek(row));
  endfunction

  class probe extends akg_ram_access;
    function new(string path);
      super.new(path, DEPTH, WIDTH);
    endfunction
    virtual task flip_bit(int unsigned row, int unsigned index);
      flip_row_bit(row, index);
    endtask
    virtual function bit [AKG_RAM_MAX_W-1:0] peek(int unsigned row);
      return peek_row(row);
    endfunction
  endclass

  initial begin
    probe handle;
    handle = new($sformatf("%m"));
    akg_ram_access::register(handle);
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

`endif
