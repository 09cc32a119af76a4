// Test result bookkeeping

class tb_log;
  static string test_name = "";
  static int unsigned errors = 0;
  static int unsigned checks = 0;
  static bit closed = 0;
  static int unsigned print_limit = 40;
  static longint unsigned watchdog = 1_000_000;

  static function void info(string text);
    $display("[%t] %s", $realtime, text);
  endfunction

  static function void error(string text);
    errors++;
    if (errors <= print_limit) $display("[%t] ERROR %s", $realtime, text);
    else if (errors == print_limit + 1)
      $display("[%t] ERROR further errors not printed", $realtime);
  endfunction

  static function void check(bit ok, string text);
    checks++;
    if (!ok) error(text);
  endfunction

  static function void check_eq(longint unsigned seen, longint unsigned expected, string what);
    checks++;
    if (seen != expected) error($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
  endfunction

  static function void result(string name, string value, string unit, string target);
    $display("RESULT %s %s %s (target %s)", name, value, unit, target);
  endfunction

  // Print the single closing line
  static function void close(int unsigned port_errors, string note = "");
    if (closed) return;
    closed = 1;
    errors += port_errors;
    if (errors == 0 && checks > 0)
      $display("TEST PASSED %s: %0d checks%s", test_name, checks, note);
    else if (errors == 0) $display("TEST FAILED %s: no check was made%s", test_name, note);
    else $display("TEST FAILED %s: %0d errors in %0d checks%s", test_name, errors, checks, note);
  endfunction
endclass
