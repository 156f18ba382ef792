// Completion of the data cache's FENCE.I clean: data cache to the ROB.
// done is high for one cycle when the store port finishes an OP_FENCE_I request: every dirty
// line has been written back and every write-back has its B response, so memory holds what
// the program stored and an instruction fetch that misses reads it. The load-store unit sends
// an OP_FENCE_I after a ctrl.fence_i pulse, once the stores committed before it have drained
// (a pulse that arrives while the clean is still waiting joins it). The ROB raises a pulse
// only while no clean is outstanding, so each of its pulses is answered by one done. No
// handshake: the ROB samples done every cycle.
interface wh_dc_clean_if;

  logic done;

  modport dcache(output done);
  modport rob(input done);
endinterface
