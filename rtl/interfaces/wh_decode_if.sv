// Decode to rename: one group of up to DecodeWidth decoded micro-ops a cycle, in program order
// from slot 0, with the pairs that decode's MOP formation check found inside the group. Rename
// takes the whole group when `ready` is high (valid/ready on the group); a flush drops it.
interface wh_decode_if;
  import wh_pkg::*;
  import wh_cfg_pkg::*;

  logic [DecodeWidth-1:0] valid;
  uop_t [DecodeWidth-1:0] uop;
  logic                   ready;

  modport decode(output valid, output uop, input ready);
  modport rename(input valid, input uop, output ready);
endinterface
