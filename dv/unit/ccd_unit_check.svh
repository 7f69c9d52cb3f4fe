// =============================================================================
// ccd_unit_check.svh
// Check and error counts of a unit testbench
// =============================================================================

  // The including testbench supplies check_context, the text between ERROR
  // and the message.
  int errors;
  int checks;

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR: %s%s", check_context(), text);
    end
  endfunction
