// Error and progress log

class szp_tb_log;
  static int errors;
  static int printed;
  static int limit = 50;

  static function void error(string text);
    errors++;
    if (printed < limit) begin
      printed++;
      $display("ERROR %s", text);
    end else if (printed == limit) begin
      printed++;
      $display("ERROR further errors suppressed");
    end
  endfunction

  static function void note(string text);
    $display("[%0t] %s", $time, text);
  endfunction
endclass

