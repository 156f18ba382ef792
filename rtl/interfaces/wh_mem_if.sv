// A cache's port to the bus interface unit: AXI-like read and write channels in the core
// clock domain, carrying whole 64-byte lines (4 beats of 16 bytes, INCR) or single device
// transfers. `tag` is the client's own request number, returned with the response; the BIU
// maps it to a free AXI ID, so responses to different tags may return in any order. The
// client always accepts R and B (it reserved space when it sent the request).
interface wh_mem_if;
  import wh_pkg::*;

  logic           ar_valid;
  logic           ar_ready;
  paddr_t         ar_addr;
  logic   [  7:0] ar_len;  // beats - 1
  logic   [  2:0] ar_size;  // log2 bytes per beat
  logic           ar_cacheable;  // AxCACHE write-back allocate, else device non-bufferable
  logic           ar_instr;  // AxPROT[2]
  logic           ar_priv;  // AxPROT[0]
  logic   [  3:0] ar_tag;
  logic           r_valid;
  logic   [127:0] r_data;
  logic           r_last;
  logic           r_err;  // SLVERR or DECERR on this beat
  logic   [  3:0] r_tag;

  logic           aw_valid;
  logic           aw_ready;
  paddr_t         aw_addr;
  logic   [  7:0] aw_len;
  logic   [  2:0] aw_size;
  logic           aw_cacheable;
  logic           aw_priv;
  logic   [  3:0] aw_tag;
  logic           w_valid;
  logic           w_ready;
  logic   [127:0] w_data;
  logic   [ 15:0] w_strb;
  logic           w_last;
  logic           b_valid;
  logic           b_err;
  logic   [  3:0] b_tag;

  modport client(
      output ar_valid,
      input ar_ready,
      output ar_addr,
      output ar_len,
      output ar_size,
      output ar_cacheable,
      output ar_instr,
      output ar_priv,
      output ar_tag,
      input r_valid,
      input r_data,
      input r_last,
      input r_err,
      input r_tag,
      output aw_valid,
      input aw_ready,
      output aw_addr,
      output aw_len,
      output aw_size,
      output aw_cacheable,
      output aw_priv,
      output aw_tag,
      output w_valid,
      input w_ready,
      output w_data,
      output w_strb,
      output w_last,
      input b_valid,
      input b_err,
      input b_tag
  );
  modport biu(
      input ar_valid,
      output ar_ready,
      input ar_addr,
      input ar_len,
      input ar_size,
      input ar_cacheable,
      input ar_instr,
      input ar_priv,
      input ar_tag,
      output r_valid,
      output r_data,
      output r_last,
      output r_err,
      output r_tag,
      input aw_valid,
      output aw_ready,
      input aw_addr,
      input aw_len,
      input aw_size,
      input aw_cacheable,
      input aw_priv,
      input aw_tag,
      input w_valid,
      output w_ready,
      input w_data,
      input w_strb,
      input w_last,
      output b_valid,
      output b_err,
      output b_tag
  );
endinterface
