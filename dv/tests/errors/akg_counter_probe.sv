// Counter presets for the counter limit test
`include "akg_defs.vh"

// Load the partition counters. Each counter has its own process, because a generate scope is
// named by a constant index only.
module akg_partition_counter_probe #(
    parameter PARTS = 4
) ();
  import akg_test_pkg::*;

  akg_counter_access handle = new(PARTS * 4);

  initial akg_counter_access::partition_counters = handle;

  genvar gp;
  genvar gk;
  generate
    for (gp = 0; gp < PARTS; gp = gp + 1) begin : g_part
      for (gk = 0; gk < 4; gk = gk + 1) begin : g_kind
        initial
          forever begin
            @(handle.request);
            if (handle.index == gp * 4 + gk) begin
              akg_regs_counters.g_part[gp].g_kind[gk].count_reg = handle.value;
              handle.served = 1;
            end
          end
      end
    end
  endgenerate
endmodule

// Load the error class counts
module akg_error_count_probe ();
  import akg_test_pkg::*;

  akg_counter_access handle = new(16);

  initial begin
    akg_counter_access::error_counts = handle;
    forever begin
      @(handle.request);
      akg_regs_errlog.count_reg[handle.index] = handle.value[15:0];
      handle.served = 1;
    end
  end
endmodule

bind akg_regs_counters akg_partition_counter_probe #(.PARTS(PARTS)) u_test_probe ();

bind akg_regs_errlog akg_error_count_probe u_test_probe ();
