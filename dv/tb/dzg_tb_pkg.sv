// =============================================================================
// dzg_tb_pkg.sv : testbench error tally and shared helpers
// =============================================================================

package dzg_tb_pkg;

  // ===========================================================================
  // Error tally
  // ===========================================================================

  int unsigned error_count = 0;
  string       first_error = "";

  // Every checker reports through here so the testbench can print one verdict
  // and stop on its own terms; $error would end a Verilator run at once.
  function automatic void report_error(input string msg);
    $display("%0t ERROR: %s", $time, msg);
    if (error_count == 0) first_error = msg;
    error_count++;
  endfunction

endpackage
