// Run-time choice of the mutant that is active in a shared mutant build.
package fl_mutant_pkg;

  function automatic int unsigned chosen();
    int unsigned number = 0;
    void'($value$plusargs("mutant=%d", number));
    return number;
  endfunction

  // Zero keeps every line at its original text
  int unsigned active = chosen();

endpackage
