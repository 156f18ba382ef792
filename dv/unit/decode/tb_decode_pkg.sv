// Classes of the decode unit bench: decoder model, macro-op model, program generator.
package tb_decode_pkg;

  import wh_cfg_pkg::*;
  import wh_pkg::*;
  import wh_decode_pkg::*;

  `include "tb_decode_model.sv"
  `include "tb_mop_model.sv"
  `include "tb_prog.sv"

endpackage
