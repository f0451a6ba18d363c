// Test classes

package akg_test_pkg;
  import akg_dv_pkg::*;
  `include "akg_test_base.svh"
  `include "errors/akg_commit_log.svh"
  `include "directed/akg_directed_tests.svh"
  `include "akg_reg_tests.svh"
  `include "errors/akg_error_tests.svh"
  `include "errors/akg_limit_tests.svh"
  `include "model/akg_model_case_tests.svh"

  // Replacement and miss-handling tests
  `include "repl/akg_repl_tests.svh"
  `include "repl/akg_repl_maint_tests.svh"

  // Counters under pipelined traffic and data rate figures
  `include "maint/akg_counter_tests.svh"
  `include "directed/akg_rate_tests.svh"

  // Tests of design review findings
  `include "errors/akg_full_write_tests.svh"
  `include "directed/akg_review_tests.svh"
  `include "errors/akg_partial_merge_tests.svh"
  `include "errors/akg_integrity_tests.svh"
  `include "maint/akg_counter_event_tests.svh"

  // Requests and register writes that meet
  `include "directed/akg_meet_tests.svh"
  `include "maint/akg_maint_meet_tests.svh"
  `include "directed/akg_meet2_tests.svh"
  `include "errors/akg_log_latency_tests.svh"

  // Write-back progress and retires of refused writes
  `include "directed/akg_wbuf_starve_tests.svh"
  `include "errors/akg_retire_write_tests.svh"
  `include "errors/akg_burst_order_tests.svh"
  `include "errors/akg_refused_burst_tests.svh"

  // Many sources at once
  `include "hostile/akg_hostile_tests.svh"

  // Legal input that the checkers must accept
  `include "directed/akg_legal_reset_tests.svh"

  `include "akg_tests.svh"
endpackage
