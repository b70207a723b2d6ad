// ERROR AND PROGRESS REPORTING
class rgl_report;
  static int     errors      = 0;
  static string  first_error = "";
  static longint now         = 0;
  static int     max_errors  = 20;
  static bit     verbose     = 0;

  static function void error(string msg);
    errors++;
    if (errors == 1) first_error = $sformatf("cycle %0d: %s", now, msg);
    if (errors <= max_errors) $display("ERROR [cycle %0d] %s", now, msg);
  endfunction

  static function void info(string msg);
    $display("INFO  [cycle %0d] %s", now, msg);
  endfunction

  static function void debug(string msg);
    if (verbose) $display("DEBUG [cycle %0d] %s", now, msg);
  endfunction
endclass
