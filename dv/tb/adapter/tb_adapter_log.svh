// Error and message counting shared by all components of the adapter testbench.
class tb_adapter_log;
  static int unsigned errors = 0;
  static int unsigned max_print = 30;

  static function void error(string who, string msg);
    errors++;
    if (errors <= max_print) $display("[%0t] ERROR %s: %s", $time, who, msg);
    else if (errors == max_print + 1) $display("[%0t] ERROR: further errors not printed", $time);
  endfunction

  static function void info(string who, string msg);
    $display("[%0t] %s: %s", $time, who, msg);
  endfunction
endclass
