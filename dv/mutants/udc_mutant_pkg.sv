// Mutant select of a build that holds several mutants.
package udc_mutant_pkg;

  import "DPI-C" function int udc_mutant_select();

  int selected = udc_mutant_select();

endpackage
