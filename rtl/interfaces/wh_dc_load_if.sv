// Load port of the L1 data cache (two for the load pipes, one for the page walkers).
// A request in cycle T (no ready: the port always accepts) is answered in cycle T+2:
//   hit:  data holds the aligned 8 bytes containing the access (address bits [2:0] zero);
//   miss: an MSHR was allocated or merged; `mshr` names it, and the requester retries after
//         `refill_valid` names that MSHR;
//   nack: nothing was done (bank conflict with the other port, MSHRs full, a refill or
//         write-back hazard on the line); the requester retries.
// `err` reports an access fault from the bus (with hit semantics): to the walker when the
// refill it waited for failed. A refill with SLVERR or DECERR on any beat is not installed:
// its refill_valid pulse carries `refill_err`, and each load waiting on that MSHR faults.
// `kill` in T+1, from a register of the requester, cancels the request of T: no response, no
// MSHR, no prefetcher training, no event (the request still used its pipe and bank in T).
interface wh_dc_load_if;
  import wh_pkg::*;
  import wh_cfg_pkg::*;

  localparam int unsigned MshrIdWidth = (DcacheMshrs > 1) ? $clog2(DcacheMshrs) : 1;

  logic                     req_valid;
  paddr_t                   req_paddr;
  logic                     kill;
  logic                     resp_valid;
  logic                     resp_hit;
  logic                     resp_miss;
  logic                     resp_nack;
  logic                     resp_err;
  logic   [           63:0] resp_data;
  logic   [MshrIdWidth-1:0] resp_mshr;
  logic                     refill_valid;
  logic   [MshrIdWidth-1:0] refill_mshr;
  logic                     refill_err;

  modport req(
      output req_valid,
      output req_paddr,
      output kill,
      input resp_valid,
      input resp_hit,
      input resp_miss,
      input resp_nack,
      input resp_err,
      input resp_data,
      input resp_mshr,
      input refill_valid,
      input refill_mshr,
      input refill_err
  );
  modport dcache(
      input req_valid,
      input req_paddr,
      input kill,
      output resp_valid,
      output resp_hit,
      output resp_miss,
      output resp_nack,
      output resp_err,
      output resp_data,
      output resp_mshr,
      output refill_valid,
      output refill_mshr,
      output refill_err
  );
endinterface
