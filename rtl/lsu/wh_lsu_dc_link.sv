// Link of one memory pipe's data-cache load port to the unit's port of that pipe: the pipes
// are instantiated from one generate loop over an array of wh_dc_load_if, and each element is
// joined here to the cache's load port of its pipe. Wires only: no logic, no latency.
module wh_lsu_dc_link (
    wh_dc_load_if.dcache pipe_i,  // the pipe's requests
    wh_dc_load_if.req    cache_o  // the unit's load port to the data cache
);

  // Request in T, cancel in T+1
  assign cache_o.req_valid   = pipe_i.req_valid;
  assign cache_o.req_paddr   = pipe_i.req_paddr;
  assign cache_o.kill        = pipe_i.kill;
  // Response in T+2, refill notifications
  assign pipe_i.resp_valid   = cache_o.resp_valid;
  assign pipe_i.resp_hit     = cache_o.resp_hit;
  assign pipe_i.resp_miss    = cache_o.resp_miss;
  assign pipe_i.resp_nack    = cache_o.resp_nack;
  assign pipe_i.resp_err     = cache_o.resp_err;
  assign pipe_i.resp_data    = cache_o.resp_data;
  assign pipe_i.resp_mshr    = cache_o.resp_mshr;
  assign pipe_i.refill_valid = cache_o.refill_valid;
  assign pipe_i.refill_mshr  = cache_o.refill_mshr;
  assign pipe_i.refill_err   = cache_o.refill_err;

endmodule
