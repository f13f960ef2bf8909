// Mutant selector of the shared top-level mutant tree, set by +MUTANT=N.
package ob_mutant_pkg;

  function automatic int pick();
    int value;
    if (!$value$plusargs("MUTANT=%d", value)) value = 0;
    return value;
  endfunction

  int sel = pick();

endpackage
