// RAM model access for the error tests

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
