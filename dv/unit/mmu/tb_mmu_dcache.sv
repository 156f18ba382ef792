// Data-cache page-walk port model of the MMU bench: every request is answered two cycles
// later with a random hit (the 8-byte word of the page-table memory), miss (a random MSHR,
// whose refill follows after a random delay) or nack. Reads of the bus-error page answer with
// the error flag.
module tb_mmu_dcache (
    input logic                clk_i,
    input logic                rst_i,
          wh_dc_load_if.dcache port
);

  import tb_mmu_pkg::*;

  typedef struct {
    int unsigned mshr;
    int unsigned due;
  } refill_t;

  bit          s1_valid;
  paddr_t      s1_addr;
  refill_t     pending  [$];
  int unsigned cycle;
  int unsigned requests;

  initial begin
    s1_valid = 0;
    cycle = 0;
    requests = 0;
    port.resp_valid = 1'b0;
    port.resp_hit = 1'b0;
    port.resp_miss = 1'b0;
    port.resp_nack = 1'b0;
    port.resp_err = 1'b0;
    port.resp_data = '0;
    port.resp_mshr = '0;
    port.refill_valid = 1'b0;
    port.refill_mshr = '0;
  end

  always @(posedge clk_i) begin
    cycle++;
    // Answer the request of the previous cycle; it is seen in the cycle after this edge.
    port.resp_valid <= s1_valid;
    port.resp_hit   <= 1'b0;
    port.resp_miss  <= 1'b0;
    port.resp_nack  <= 1'b0;
    port.resp_err   <= 1'b0;
    if (s1_valid) begin
      int unsigned pick;
      pick = $urandom_range(99);
      if ({s1_addr[39:12], 12'h0} == BusErrorPage) begin
        port.resp_hit <= 1'b1;
        port.resp_err <= 1'b1;
      end else if (pick < 60) begin
        port.resp_hit  <= 1'b1;
        port.resp_data <= pt_read({s1_addr[39:3], 3'b000});
      end else if (pick < 85) begin
        refill_t r;
        r.mshr = $urandom_range((1 << $bits(port.resp_mshr)) - 1);
        r.due  = cycle + $urandom_range(2, 20);
        pending.push_back(r);
        port.resp_miss <= 1'b1;
        port.resp_mshr <= $bits(port.resp_mshr)'(r.mshr);
      end else begin
        port.resp_nack <= 1'b1;
      end
    end
    s1_valid = !rst_i && port.req_valid;
    s1_addr  = port.req_paddr;
    if (s1_valid) requests++;
    // At most one refill per cycle, the first one due.
    port.refill_valid <= 1'b0;
    foreach (pending[i]) begin
      if (pending[i].due <= cycle) begin
        port.refill_valid <= 1'b1;
        port.refill_mshr  <= $bits(port.refill_mshr)'(pending[i].mshr);
        pending.delete(i);
        break;
      end
    end
  end

endmodule
