// Testbench classes

package akg_dv_pkg;
  `include "akg_report.svh"
  `include "akg_slc_regs.svh"
  `include "akg_axi_burst.svh"
  `include "akg_axi_driver.svh"
  `include "akg_axi_monitor.svh"
  `include "akg_mem_model.svh"
  `include "akg_scoreboard.svh"
  `include "akg_apb_agent.svh"
  `include "akg_env.svh"

  // Replacement model and its commit records
  `include "akg_repl_model.svh"
  `include "akg_commit_hub.svh"

  // Register, placement and counter models
  `include "akg_reg_model.svh"
endpackage
