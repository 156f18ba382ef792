// Read-address stage of the L1 data cache: one registered AR request towards the bus
// interface, the store port's device read before an MSHR's line refill.
// Handshake: the register loads when it is empty or its request is accepted (ar_ready_i); the
// requester chosen in that cycle sees its *_taken_o and drops its request. Latency: AR is
// valid the cycle after a request is taken. A device read is one beat of its own size
// (tag DcDeviceTag); a refill reads the whole line (DcBeats beats, tag = MSHR index).
module wh_dcache_ar
  import wh_pkg::*;
  import wh_dcache_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_i,
    // Device read of the store port
    input  logic                dev_ar_valid_i,
    input  paddr_t              dev_paddr_i,
    input  mem_size_e           dev_size_i,
    input  logic                dev_priv_i,
    output logic                dev_ar_taken_o,
    // Line refill of an MSHR
    input  logic                mshr_ar_valid_i,
    input  dc_line_addr_t       mshr_ar_line_i,
    input  dc_mshr_id_t         mshr_ar_id_i,
    input  logic                mshr_ar_priv_i,
    output logic                mshr_ar_taken_o,
    // AR channel of wh_mem_if
    input  logic                ar_ready_i,
    output logic                ar_valid_o,
    output paddr_t              ar_addr_o,
    output logic          [7:0] ar_len_o,
    output logic          [2:0] ar_size_o,
    output logic                ar_cacheable_o,
    output logic          [3:0] ar_tag_o,
    output logic                ar_priv_o
);

  logic ar_load;

  assign ar_load         = !ar_valid_o || ar_ready_i;
  assign dev_ar_taken_o  = ar_load && dev_ar_valid_i;
  assign mshr_ar_taken_o = ar_load && !dev_ar_valid_i && mshr_ar_valid_i;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ar_valid_o <= 1'b0;
    end else if (ar_load) begin
      ar_valid_o <= dev_ar_valid_i || mshr_ar_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dev_ar_taken_o) begin
      ar_addr_o      <= dev_paddr_i;
      ar_len_o       <= 8'd0;
      ar_size_o      <= {1'b0, dev_size_i};
      ar_cacheable_o <= 1'b0;
      ar_tag_o       <= DcDeviceTag;
      ar_priv_o      <= dev_priv_i;
    end else if (mshr_ar_taken_o) begin
      ar_addr_o      <= {mshr_ar_line_i, {DcOffsetBits{1'b0}}};
      ar_len_o       <= DcLineLen;
      ar_size_o      <= DcLineSize;
      ar_cacheable_o <= 1'b1;
      ar_tag_o       <= 4'(mshr_ar_id_i);
      ar_priv_o      <= mshr_ar_priv_i;
    end
  end

endmodule
