// Check counting and messages

class qps_report;

  static int passed = 0;
  static int failed = 0;
  static int max_messages = 60;
  static longint cycle = 0;
  static bit verbose = 1'b0;

  static function void pass();
    passed++;
  endfunction

  static function void error(string text);
    failed++;
    if (failed <= max_messages) $display("[%0d] ERROR: %s", cycle, text);
    else if (failed == max_messages + 1) $display("[%0d] ERROR: further errors not shown", cycle);
  endfunction

  static function void check(bit condition, string text);
    if (condition) pass();
    else error(text);
  endfunction

  static function void info(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  static function void debug(string text);
    if (verbose) $display("[%0d] %s", cycle, text);
  endfunction

endclass

// Modular credit check, as the PCIe formula states it
function automatic bit credit_fits(int limit, int consumed, int need, int bits);
  int mask = (1 << bits) - 1;
  return ((limit - consumed - need) & mask) <= (1 << (bits - 1));
endfunction

function automatic int credit_add(int value, int amount, int bits);
  return (value + amount) & ((1 << bits) - 1);
endfunction
