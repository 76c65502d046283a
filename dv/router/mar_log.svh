// Test log and error count

class mar_log;
  static longint cycle;
  static int errors;
  static int max_shown = 40;

  static function void error(string message);
    errors++;
    if (errors <= max_shown) $display("[%0d] ERROR %s", cycle, message);
    if (errors == max_shown) $display("[%0d] further errors are counted but not shown", cycle);
  endfunction

  static function void info(string message);
    $display("[%0d] %s", cycle, message);
  endfunction
endclass
