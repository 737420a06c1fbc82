// bsn_tb_log: error and message reporting shared by every testbench class.
// Function: counts errors, prints each with the simulation time and the reporter's name, and
// stops printing (not counting) after a limit so a broken run stays readable. The test reads
// the count at the end to print TEST PASSED or TEST FAILED.
class bsn_tb_log;
  static int unsigned errors = 0;
  static int unsigned print_limit = 40;
  static bit verbose = 0;

  static function void error(string who, string msg);
    errors++;
    if (errors <= print_limit) $display("ERROR %0t %s: %s", $time, who, msg);
    if (errors == print_limit) $display("ERROR %0t: further errors counted, not printed", $time);
  endfunction

  static function void info(string who, string msg);
    $display("INFO  %0t %s: %s", $time, who, msg);
  endfunction

  static function void debug(string who, string msg);
    if (verbose) $display("DEBUG %0t %s: %s", $time, who, msg);
  endfunction
endclass
