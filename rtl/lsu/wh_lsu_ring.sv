// Pointer arithmetic of a load or store queue kept as a ring of Entries (any size, not only
// a power of two), shared by wh_lsu_lq and wh_lsu_sq (combinational).
//
// Allocation: the valid slots of a rename group take the entries from tail_i on, in slot
// order (alloc_hit_o, with the slot's ROB identifier in alloc_rob_o and its branch mask in
// alloc_mask_o); nothing is allocated while block_i (a kill) is high. Release: release_cnt_i
// entries from release_base_i on are marked in release_o (commit of loads, commit marking of
// stores). Occupancy and tail are kept incrementally: count_o = count_i + allocated - killed
// (kill_i, entries a kill frees) - free_cnt_i (entries leaving at the head); the tail moves
// forward by the allocated entries or, in a kill cycle (nothing allocated), back by the
// killed ones: a kill frees the youngest entries, so the new tail is the first of them.
// Neither depends on the head pointer or on the entries that stay, so the head's movement (a
// drain answer, a commit) reaches only the count, through its last subtraction.
module wh_lsu_ring
  import wh_pkg::*;
  import wh_cfg_pkg::*;
#(
    parameter  int unsigned Entries  = 4,
    localparam int unsigned IdxWidth = (Entries > 1) ? $clog2(Entries) : 1
) (
    input  logic     [DecodeWidth-1:0] alloc_valid_i,
    input  rob_id_t  [DecodeWidth-1:0] alloc_rob_i,
    input  br_mask_t [DecodeWidth-1:0] alloc_mask_i,
    input  logic                       block_i,
    input  logic     [   IdxWidth-1:0] tail_i,
    output logic     [    Entries-1:0] alloc_hit_o,
    output rob_id_t  [    Entries-1:0] alloc_rob_o,
    output br_mask_t [    Entries-1:0] alloc_mask_o,
    input  logic     [   IdxWidth-1:0] release_base_i,
    input  logic     [     IdxWidth:0] release_cnt_i,
    output logic     [    Entries-1:0] release_o,
    input  logic     [    Entries-1:0] kill_i,
    input  logic     [     IdxWidth:0] free_cnt_i,
    input  logic     [     IdxWidth:0] count_i,
    output logic     [     IdxWidth:0] count_o,
    output logic     [   IdxWidth-1:0] tail_o
);

  if ((DecodeWidth > Entries) || (CommitWidth > Entries)) begin : gen_size_check
    $error("wh_lsu_ring: a queue must hold at least one rename or commit group");
  end

  // a + n within the ring, for n <= Entries
  function automatic logic [IdxWidth-1:0] ring_add(logic [IdxWidth-1:0] a, logic [IdxWidth:0] n);
    logic [IdxWidth+1:0] s;
    s = {2'b00, a} + {1'b0, n};
    if (s >= (IdxWidth + 2)'(Entries)) begin
      s = s - (IdxWidth + 2)'(Entries);
    end
    return s[IdxWidth-1:0];
  endfunction

  always_comb begin
    logic [IdxWidth:0] pos;
    alloc_hit_o  = '0;
    alloc_rob_o  = '0;
    alloc_mask_o = '0;
    pos          = '0;
    for (int j = 0; j < DecodeWidth; j++) begin
      if (alloc_valid_i[j] && !block_i) begin
        alloc_hit_o[ring_add(tail_i, pos)] = 1'b1;
        alloc_rob_o[ring_add(tail_i, pos)] = alloc_rob_i[j];
        alloc_mask_o[ring_add(tail_i, pos)] = alloc_mask_i[j];
        pos = pos + 1'b1;
      end
    end
  end

  always_comb begin
    release_o = '0;
    for (int k = 0; k < CommitWidth; k++) begin
      if ((IdxWidth + 1)'(k) < release_cnt_i) begin
        release_o[ring_add(release_base_i, (IdxWidth+1)'(k))] = 1'b1;
      end
    end
  end

  // a - n within the ring, for n <= Entries
  function automatic logic [IdxWidth-1:0] ring_sub(logic [IdxWidth-1:0] a, logic [IdxWidth:0] n);
    logic [IdxWidth+1:0] s;
    s = {2'b00, a} - {1'b0, n};
    if (s[IdxWidth+1]) begin
      s = s + (IdxWidth + 2)'(Entries);
    end
    return s[IdxWidth-1:0];
  endfunction

  logic [IdxWidth:0] n_alloc;
  logic [IdxWidth:0] n_kill;

  always_comb begin
    // The group's valid slots, not the entries they take: a few bits from rename
    n_alloc = block_i ? '0 : (IdxWidth + 1)'($countones(alloc_valid_i));
    n_kill  = (IdxWidth + 1)'($countones(kill_i));
    count_o = count_i + n_alloc - n_kill - free_cnt_i;
    tail_o  = block_i ? ring_sub(tail_i, n_kill) : ring_add(tail_i, n_alloc);
  end

endmodule
