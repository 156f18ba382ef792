// Trigger module of the reference model (RISC-V External Debug Support, "Trigger Module",
// Sdtrig, in its version 1.0, the one that defines mcontrol6): tselect, tdata1, tdata2, tdata3
// (reads 0) and tinfo (version 1 and one bit per type the selected trigger can take: 6 for an
// address/data trigger, which never reads another type, and 3 and 15 for the icount
// trigger); a free address/data trigger reads as mcontrol6 with no access, mode or action
// selected, and the icount trigger as type 15 (their reset values, and what a write of type
// 0, 15 or a type they do not have leaves: the specification lets a disabled trigger keep its
// type, and OpenOCD 0.12 uses only triggers that read type 2 or 6 for hardware breakpoints);
// `MatchCount` mcontrol6 triggers (indices 0..MatchCount-1) on execute, load and store: select
// 0 compares the virtual address of the access's first byte (or the pc), select 1 the data
// (the value loaded, of the access's size, zero-extended; the store's rs2 cut to its size;
// execute is written as 0 with select 1); match types equal, NAPOT, >=, <, mask low and mask
// high (other values written as 0); size 0 (any access) or 1, 2, 3, 5 (8, 16, 32, 64-bit
// accesses; 2 and 3 also 16 and 32-bit instructions; 4, 6 and 7 written as 0); with select 1
// and match 0..3 only the low N bits of the value and of tdata2 are compared for an N-bit
// access (the specification's rule; with size 0 it is well defined only for 64-bit accesses),
// match 4 and 5 use the 32-bit halves of the zero-extended value and of tdata2; m/s/u mode
// bits, chain (every trigger of a chain matches the same access, each on its own compare
// value), action 0 (breakpoint exception, tval = the address) and 1 (debug-mode entry,
// dcsr.cause 2), timing before (the instruction does not retire), and one icount trigger
// (index MatchCount: count, m/s/u, action). dmode: only debug mode writes a trigger whose
// dmode is 1; action 1 needs dmode 1 (WARL: written as 0 otherwise). No trigger matches in
// debug mode. An action-0 trigger matches in M-mode only with mstatus.MIE set (the
// specification's reentrancy rule without tcontrol). A fire is reported by the match
// functions; the model takes the action.
class wh_rv_triggers;

  localparam int unsigned MatchCount = wh_cfg_pkg::TriggerCount;
  localparam int unsigned Count = MatchCount + 1;
  localparam bit [3:0] TypeIcount = 4'd3;
  localparam bit [3:0] TypeMcontrol6 = 4'd6;
  localparam bit [3:0] TypeDisabled = 4'd15;
  localparam bit [63:0] TinfoVersion1 = 64'h1 << 24;
  // tdata1 fields (XLEN 64).
  localparam int unsigned TypeLo = 60;
  localparam int unsigned Dmode = 59;
  // mcontrol6
  localparam int unsigned McSelect = 21;
  localparam int unsigned McSizeLo = 16;
  localparam int unsigned McActionLo = 12;
  localparam int unsigned McChain = 11;
  localparam int unsigned McMatchLo = 7;
  localparam int unsigned McM = 6;
  localparam int unsigned McS = 4;
  localparam int unsigned McU = 3;
  localparam int unsigned McExecute = 2;
  localparam int unsigned McStore = 1;
  localparam int unsigned McLoad = 0;
  localparam bit [3:0] MatchEqual = 4'd0;
  localparam bit [3:0] MatchNapot = 4'd1;
  localparam bit [3:0] MatchGe = 4'd2;
  localparam bit [3:0] MatchLt = 4'd3;
  localparam bit [3:0] MatchMaskLow = 4'd4;
  localparam bit [3:0] MatchMaskHigh = 4'd5;
  // size encodings that are written as themselves (8, 16, 32 and 64-bit).
  localparam bit [2:0] Size8 = 3'd1;
  localparam bit [2:0] Size16 = 3'd2;
  localparam bit [2:0] Size32 = 3'd3;
  localparam bit [2:0] Size64 = 3'd5;
  // Writable mcontrol6 bits: select, size, action, chain, match, m, s, u, execute, store,
  // load.
  localparam bit [63:0] McWrMask = 64'h0000_0000_0027_FFDF;
  // icount
  localparam int unsigned IcCountLo = 10;
  localparam int unsigned IcCountWidth = 14;
  localparam int unsigned IcM = 9;
  localparam int unsigned IcPending = 8;
  localparam int unsigned IcS = 7;
  localparam int unsigned IcU = 6;
  localparam int unsigned IcActionLo = 0;
  localparam bit [63:0] IcWrMask = 64'h0000_0000_00FF_FEFF;

  typedef enum int {
    KindExecute,
    KindLoad,
    KindStore
  } kind_e;

  bit [63:0] tselect;
  bit [63:0] tdata1[Count];
  bit [63:0] tdata2[Count];
  // Some match trigger has execute, store or load set (match() is called for every
  // instruction and access; without one it returns at once).
  protected bit armed;

  function new();
    reset();
  endfunction

  function void reset();
    tselect = '0;
    foreach (tdata1[i]) begin
      tdata1[i] = free_value(i);
      tdata2[i] = '0;
    end
    armed = 1'b0;
  endfunction

  protected function void update_armed();
    armed = 1'b0;
    for (int unsigned i = 0; i < MatchCount; i++) begin
      armed |= tdata1[i][McExecute] | tdata1[i][McStore] | tdata1[i][McLoad];
    end
  endfunction

  // tdata1 of a free trigger.
  static function bit [63:0] free_value(int unsigned i);
    return {(i == MatchCount) ? TypeDisabled : TypeMcontrol6, 60'h0};
  endfunction

  static function bit is_trigger_csr(bit [11:0] addr);
    return addr inside {[12'h7A0 : 12'h7A4]};
  endfunction

  function bit [63:0] read(bit [11:0] addr);
    unique case (addr)
      12'h7A0: return tselect;
      12'h7A1: return tdata1[tselect[2:0]];
      12'h7A2: return tdata2[tselect[2:0]];
      12'h7A4:
      return (tselect == MatchCount) ?
          (TinfoVersion1 | (64'h1 << TypeIcount) | (64'h1 << TypeDisabled)) :
          (TinfoVersion1 | (64'h1 << TypeMcontrol6));
      default: return 64'h0;  // tdata3
    endcase
  endfunction

  function void write(bit [11:0] addr, bit [63:0] value, bit debug_mode);
    int unsigned i = int'(tselect);
    if (addr == 12'h7A0) begin
      if (value < Count) tselect = value;
      return;
    end
    // Outside debug mode a trigger with dmode set ignores writes.
    if (!debug_mode && tdata1[i][Dmode]) return;
    if (addr == 12'h7A2) begin
      tdata2[i] = value;
      return;
    end
    if (addr != 12'h7A1) return;
    begin
      bit dmode = value[Dmode] && debug_mode;
      bit [63:0] keep = (i == MatchCount) ? IcWrMask : McWrMask;
      bit [3:0] native = (i == MatchCount) ? TypeIcount : TypeMcontrol6;
      bit [63:0] v = value & keep;
      // Another type (0: none, 15: disabled) leaves the trigger disabled.
      if (value[TypeLo+:4] != native) begin
        tdata1[i] = free_value(i);
        update_armed();
        return;
      end
      if (i == MatchCount) begin
        if (!dmode && v[IcActionLo+:6] == 6'd1) v[IcActionLo+:6] = 6'd0;
        if (v[IcActionLo+:6] > 6'd1) v[IcActionLo+:6] = 6'd0;
      end else begin
        if (!dmode && v[McActionLo+:4] == 4'd1) v[McActionLo+:4] = 4'd0;
        if (v[McActionLo+:4] > 4'd1) v[McActionLo+:4] = 4'd0;
        if (v[McMatchLo+:4] > MatchMaskHigh) v[McMatchLo+:4] = MatchEqual;
        if (!(v[McSizeLo+:3] inside {3'd0, Size8, Size16, Size32, Size64})) v[McSizeLo+:3] = '0;
        if (v[McSelect]) v[McExecute] = 1'b0;
      end
      tdata1[i] = {native, dmode, v[58:0]};
      update_armed();
    end
  endfunction

  protected function bit mode_enabled(bit [63:0] t1, bit [1:0] priv, int m, int s, int u);
    unique case (priv)
      2'b11:   return t1[m];
      2'b01:   return t1[s];
      2'b00:   return t1[u];
      default: return 1'b0;
    endcase
  endfunction

  // The compare of trigger i's match type on compare value v; `bits` is the access size in
  // bits for a data compare (64 otherwise).
  protected function bit compare(int unsigned i, bit [63:0] v, int unsigned bits);
    bit [63:0] t2 = tdata2[i];
    bit [63:0] low = (bits >= 64) ? '1 : (64'h1 << bits) - 64'h1;
    unique case (tdata1[i][McMatchLo+:4])
      MatchEqual: return (v & low) == (t2 & low);
      MatchNapot: begin
        bit [63:0] ones = t2 ^ (t2 + 64'h1);  // trailing ones and the first zero
        return (v & ~ones & low) == (t2 & ~ones & low);
      end
      MatchGe: return (v & low) >= (t2 & low);
      MatchLt: return (v & low) < (t2 & low);
      MatchMaskLow: return (v[31:0] & t2[63:32]) == t2[31:0];
      default: return (v[63:32] & t2[63:32]) == t2[31:0];
    endcase
  endfunction

  // Whether size field `size` admits an access or instruction of `nbytes` bytes (an
  // instruction's 2 or 4 bytes meet sizes 2 and 3 only); 0 bytes: not known yet (an execute
  // compare before the fetch), which only size 0 admits.
  static function bit size_ok(bit [2:0] size, int unsigned nbytes);
    unique case (size)
      3'd0:    return 1'b1;
      Size8:   return nbytes == 1;
      Size16:  return nbytes == 2;
      Size32:  return nbytes == 4;
      default: return nbytes == 8;
    endcase
  endfunction

  // Whether trigger i on its own matches an access of `kind` at `addr` (data `value` when
  // `has_value`, `nbytes` wide) in `priv`.
  protected function bit single_match(int unsigned i, kind_e kind, bit [63:0] addr, bit [1:0] priv,
                                      bit mie, bit [63:0] value, bit has_value,
                                      int unsigned nbytes);
    bit [63:0] t1 = tdata1[i];
    bit sel;
    unique case (kind)
      KindExecute: sel = t1[McExecute];
      KindLoad:    sel = t1[McLoad];
      default:     sel = t1[McStore];
    endcase
    if (!sel || (t1[McSelect] && !has_value)) return 1'b0;
    if (!mode_enabled(t1, priv, McM, McS, McU)) return 1'b0;
    if (priv == 2'b11 && t1[McActionLo+:4] == 4'd0 && !mie) return 1'b0;
    if (!size_ok(t1[McSizeLo+:3], nbytes)) return 1'b0;
    if (t1[McSelect]) return compare(i, value, 8 * nbytes);
    return compare(i, addr, 64);
  endfunction

  // The first chain that fires for this access: returns 1 and the action of its last trigger.
  // A chain is a run of triggers with chain set followed by one with chain clear; it fires
  // when all its triggers match. Without `has_value` no data trigger matches (a load before
  // its data, an instruction before its fetch).
  function bit match(kind_e kind, bit [63:0] addr, bit [1:0] priv, bit mie, bit debug_mode,
                     output int action, input bit [63:0] value = '0, input bit has_value = 1'b0,
                     input int unsigned nbytes = 0);
    int unsigned start = 0;
    action = 0;
    if (debug_mode || !armed) return 1'b0;
    for (int unsigned i = 0; i < MatchCount; i++) begin
      if (!tdata1[i][McChain] || i == MatchCount - 1) begin
        bit all = 1'b1;
        for (int unsigned j = start; j <= i; j++) begin
          all &= single_match(j, kind, addr, priv, mie, value, has_value, nbytes);
        end
        if (all) begin
          action = int'(tdata1[i][McActionLo+:4]);
          return 1'b1;
        end
        start = i + 1;
      end
    end
    return 1'b0;
  endfunction

  // icount: an instruction retired in `priv` outside debug mode. The count decrements in an
  // enabled mode; from 1 it reaches 0 and the trigger becomes pending.
  function void retired(bit [1:0] priv, bit debug_mode);
    bit [63:0] t1 = tdata1[MatchCount];
    bit [IcCountWidth-1:0] count = t1[IcCountLo+:IcCountWidth];
    if (debug_mode || count == 0 || !mode_enabled(t1, priv, IcM, IcS, IcU)) return;
    count--;
    tdata1[MatchCount][IcCountLo+:IcCountWidth] = count;
    if (count == 0) tdata1[MatchCount][IcPending] = 1'b1;
  endfunction

  // A pending icount fires before the next instruction in an enabled mode: returns 1, clears
  // pending and gives the action.
  function bit icount_fire(bit [1:0] priv, bit debug_mode, output int action);
    bit [63:0] t1 = tdata1[MatchCount];
    action = int'(t1[IcActionLo+:6]);
    if (debug_mode || !t1[IcPending] || !mode_enabled(t1, priv, IcM, IcS, IcU)) return 1'b0;
    tdata1[MatchCount][IcPending] = 1'b0;
    return 1'b1;
  endfunction

endclass
