// Pass and fail counts

class akg_report;
  static int unsigned passed = 0;
  static int unsigned failed = 0;
  static int unsigned max_messages = 40;
  static int unsigned verbosity = 1;

  static function void pass(int unsigned count = 1);
    passed += count;
  endfunction

  // Print only the first failures because later ones usually follow from them
  static function void fail(string text);
    failed++;
    if (failed <= max_messages) $display("[%0t] FAIL %s", $time, text);
    if (failed == max_messages) $display("[%0t] further failures are counted but not printed", $time);
  endfunction

  static function void info(string text);
    if (verbosity > 0) $display("[%0t] %s", $time, text);
  endfunction

  static function void debug(string text);
    if (verbosity > 1) $display("[%0t] %s", $time, text);
  endfunction

  static function void summary();
    $display("%0d passed, %0d failed", passed, failed);
  endfunction
endclass
