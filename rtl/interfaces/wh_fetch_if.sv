// Fetch to decode: one group of up to FetchWidth instructions a cycle, in program order from
// slot 0 (valid bits are contiguous from slot 0). Decode takes the whole group when `ready` is
// high in the same cycle (valid/ready handshake on the group). On any redirect of fetch, the
// group on the interface in that cycle is dropped by both sides.
interface wh_fetch_if;
  import wh_pkg::*;
  import wh_cfg_pkg::*;

  logic        [FetchWidth-1:0] valid;
  fetch_slot_t [FetchWidth-1:0] slot;
  logic                         ready;

  modport fetch(output valid, output slot, input ready);
  modport decode(input valid, input slot, output ready);
endinterface
