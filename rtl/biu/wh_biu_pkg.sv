// Bus interface unit definitions: AXI4 encodings, the records carried by the clock-crossing
// FIFOs, and the client request records gathered from the three wh_mem_if ports.
package wh_biu_pkg;

  import wh_pkg::*;
  import wh_cfg_pkg::*;

  localparam int unsigned NumClients = 3;
  localparam int unsigned ClientIcache = 0;
  localparam int unsigned ClientDcache = 1;
  localparam int unsigned ClientDebug = 2;  // the debug module's system bus access
  localparam int unsigned ClientWidth = 2;
  localparam int unsigned TagWidth = 4;
  localparam int unsigned NumAxiIds = 1 << AxiIdWidth;
  localparam int unsigned StrbWidth = AxiDataWidth / 8;

  typedef logic [AxiIdWidth-1:0] axi_id_t;
  typedef logic [ClientWidth-1:0] client_t;
  typedef logic [TagWidth-1:0] tag_t;
  // Every transfer of a client lies in one 64-byte line (a line burst or a single transfer):
  // reads and writes of one line are ordered by this line address.
  localparam int unsigned BiuLineLsb = $clog2(LineBytes);
  localparam int unsigned BiuLineWidth = PAddrWidth - BiuLineLsb;
  typedef logic [BiuLineWidth-1:0] biu_line_t;

  // Whether a transfer of `line` is in flight in an ID table (its busy and line outputs).
  function automatic logic line_in_flight(logic [NumAxiIds-1:0] busy, biu_line_t lines[NumAxiIds],
                                          biu_line_t line);
    logic hit;
    hit = 1'b0;
    for (int unsigned i = 0; i < NumAxiIds; i++) begin
      hit |= busy[i] && (lines[i] == line);
    end
    return hit;
  endfunction

  // AXI4 encodings
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheWriteBack = 4'b1111;  // write-back, read and write allocate
  localparam logic [3:0] AxiCacheDevice = 4'b0000;  // device non-bufferable
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

  // AxPROT bits
  localparam int unsigned AxiProtPrivileged = 0;
  localparam int unsigned AxiProtNonSecure = 1;
  localparam int unsigned AxiProtInstruction = 2;

  // OKAY and EXOKAY are successes.
  function automatic logic axi_resp_is_error(logic [1:0] resp);
    return (resp == AxiRespSlvErr) || (resp == AxiRespDecErr);
  endfunction

  // Client number of a one-hot client grant.
  function automatic client_t client_of_grant(logic [NumClients-1:0] gnt);
    client_t client = '0;
    for (int unsigned i = 0; i < NumClients; i++) begin
      if (gnt[i]) begin
        client = client | client_t'(i);
      end
    end
    return client;
  endfunction

  // A client's address request (AR or AW).
  typedef struct packed {
    paddr_t     addr;
    logic [7:0] len;
    logic [2:0] size;
    logic       cacheable;
    logic       instr;
    logic       priv;
    tag_t       tag;
  } biu_req_t;

  // AR or AW record in the core-to-system FIFOs.
  typedef struct packed {
    axi_id_t    id;
    paddr_t     addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [3:0] cache;
    logic [2:0] prot;
  } biu_ax_t;

  // W beat, from a client and in the W FIFO.
  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [StrbWidth-1:0]    strb;
    logic                    last;
  } biu_w_t;

  // R beat in the system-to-core FIFO; stale: its ID was not in flight on AXI at its handshake.
  typedef struct packed {
    axi_id_t                 id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    logic                    last;
    logic                    stale;
  } biu_r_t;

  // B response in the system-to-core FIFO; stale as for R.
  typedef struct packed {
    axi_id_t    id;
    logic [1:0] resp;
    logic       stale;
  } biu_b_t;

  // R beat as delivered to a client.
  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic                    last;
    logic                    err;
    tag_t                    tag;
  } biu_r_beat_t;

  // B response as delivered to a client.
  typedef struct packed {
    logic err;
    tag_t tag;
  } biu_b_resp_t;

  // The AR or AW record of a client request with the ID it was given.
  // The client tag stays in the ID table and is not sent.
  function automatic biu_ax_t biu_ax_from_req(biu_req_t req, axi_id_t id);
    biu_ax_t ax;
    tag_t    unused_tag;
    unused_tag = req.tag;
    ax.id    = id;
    ax.addr  = req.addr;
    ax.len   = req.len;
    ax.size  = req.size;
    ax.cache = req.cacheable ? AxiCacheWriteBack : AxiCacheDevice;
    ax.prot  = '0;
    ax.prot[AxiProtPrivileged] = req.priv;
    ax.prot[AxiProtNonSecure] = 1'b0;
    ax.prot[AxiProtInstruction] = req.instr;
    return ax;
  endfunction

endpackage
