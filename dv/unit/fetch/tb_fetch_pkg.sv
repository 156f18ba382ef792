// Fetch bench classes: program generator and reference model.
package tb_fetch_pkg;
  `include "fetch_program.svh"
  `include "fetch_ref_model.svh"
endpackage
