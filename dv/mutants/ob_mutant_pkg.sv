// Mutant selector of a shared mutant tree, set by +MUTANT=N.
`ifndef OB_MUTANT_PKG
`define OB_MUTANT_PKG
package ob_mutant_pkg;

  function automatic int pick();
    int value;
    if (!$value$plusargs("MUTANT=%d", value)) value = 0;
    return value;
  endfunction

  int sel = pick();

endpackage
`endif
