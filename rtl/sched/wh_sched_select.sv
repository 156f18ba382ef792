// Age-based select over the six issue ports, one oldest-first pass per port.
// Latency: combinational; the caller registers the grants (select stage of the loop).
// Handshakes: block_i[p] high means no grant on port p this cycle. Each grant_o[p] is one-hot or
// zero, and no entry is granted on two ports. Every port's request vector is formed from registered
// entry state (class, steering) and the port blocks before the age pass, so no port's grant depends
// on another port's grant of the same cycle. ALU0 takes the oldest ALU-class request steered to it,
// ALU1 likewise; a lane that is blocked hands its steered requests to the other lane. BRU takes the
// oldest branch; when no branch requests, the oldest single ALU operation steered to BRU; when
// neither requests, the oldest pair steered to BRU (never a store-tail pair, which is steered to
// ALU0 only). MEM0 takes the oldest store or load steered to it, MEM1 the oldest load steered to
// it; a blocked memory port hands its loads to the other.
module wh_sched_select
  import wh_cfg_pkg::*;
  import wh_sched_pkg::*;
(
    // Requests by class (valid, ready, not held, not killed), and the pairs among them
    input  iq_vec_t                  req_alu_i,
    input  iq_vec_t                  is_pair_i,
    input  iq_vec_t                  req_bru_i,
    input  iq_vec_t                  req_mdu_i,
    input  iq_vec_t                  req_ld_i,
    input  iq_vec_t                  req_st_i,
    // Steering of ALU-class and load entries (registered), one-hot per entry
    input  iq_vec_t                  steer_p0_i,   // ALU0 or MEM0
    input  iq_vec_t                  steer_p1_i,   // ALU1 or MEM1
    input  iq_vec_t                  steer_bru_i,  // BRU (ALU-class, no store-tail pair)
    // Age order and port blocks
    input  iq_mat_t                  older_i,      // [i][j]: j is older than i
    input  logic    [IssuePorts-1:0] block_i,
    output iq_vec_t [IssuePorts-1:0] grant_o
);

  iq_vec_t [IssuePorts-1:0] port_req;
  iq_vec_t                  bru_single;
  iq_vec_t                  bru_pair;

  // BRU's three request groups, in priority order: branches, single ALU operations, pairs.
  assign bru_single = req_alu_i & steer_bru_i & ~is_pair_i;
  assign bru_pair   = req_alu_i & steer_bru_i & is_pair_i;

  // Request vectors: one AND-OR level on registered vectors and the blocks.
  always_comb begin
    port_req[PortAlu0] = req_alu_i & (steer_p0_i | (steer_p1_i & {IqEntries{block_i[PortAlu1]}}));
    port_req[PortAlu1] = req_alu_i & (steer_p1_i | (steer_p0_i & {IqEntries{block_i[PortAlu0]}}));
    port_req[PortBru] = (|req_bru_i) ? req_bru_i : (|bru_single) ? bru_single : bru_pair;
    port_req[PortMdu] = req_mdu_i;
    port_req[PortMem0] = req_st_i |
        (req_ld_i & (steer_p0_i | (steer_p1_i & {IqEntries{block_i[PortMem1]}})));
    port_req[PortMem1] = req_ld_i & (steer_p1_i | (steer_p0_i & {IqEntries{block_i[PortMem0]}}));
  end

  // One age pass per port. The branch and single tests of BRU (two 48-input ORs) run beside
  // the ALU requests' AND and select the vector before the pass (a 3:1 priority mux).
  for (genvar p = 0; p < IssuePorts; p++) begin : gen_port
    assign grant_o[p] = block_i[p] ? '0 : oldest(port_req[p], older_i);
  end

endmodule
