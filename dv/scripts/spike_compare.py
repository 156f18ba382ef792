#!/usr/bin/env python3
"""Compare a bench commit log with Spike's --log-commits output.

Both logs are compared from the first instruction at the ELF entry (Spike's boot ROM and the
bench's boot stub come before it) up to and including the store to tohost: PC, instruction
bits, destination register and value, and memory writes (a store in one log and not in the
other is a mismatch; a CBO.ZERO, whose 64 zero bytes Spike logs and the bench's record does
not, matches when Spike's writes are zeros within its block). Reads of counters and implementation identifiers, and loads of the
CLINT's mtime (the bench's platform time is not Spike's), are compared by register number
only, and so is every value computed from them: a register or memory byte written from such a
value is marked while the two logs hold different values there (a value that agrees unmarks
it), and an instruction that reads a marked register (its source registers decoded per
opcode, compressed forms included) or loads from a marked address has its value compared by
register number only.

The lines of an asynchronous section (ASYNC = lo:hi[,lo:hi...], the program's
wh_async_begin<suffix> and wh_async_end<suffix>: an interrupt handler or a wait whose
iterations depend on time) are left out of both logs: Spike takes no such interrupt or waits
otherwise, the bench takes it wherever the core did (and the reference model checks those
lines); the section must leave the state the rest of the program sees unchanged.

With --ctx=ADDR the program switches between contexts (processes) in an asynchronous section
and stores the number of the context it resumes to ADDR (the program's wh_ctx_id) there; the
lines outside the asynchronous sections are then compared per context, in order within each
context (where one context is preempted differs between the core and Spike, what each context
executes does not).

With --loose-pc=PC[,PC...] the values written by the instructions at those addresses (the
program's symbols wh_spike_loose*) are compared by register number only, like counter reads:
each marks a read where Spike's result legally or knowingly differs from the specification
the reference model follows; the program says why beside the symbol, and the reference model
checks the value on the bench.

With --warl the program is firmware that probes the hart (OpenSBI): where a value that legally
differs from Spike's (a marked value, see above, or a read of a CSR listed in WARL_CSRS) decides
a branch, the two logs may take different paths. Such a divergence is accepted only when the
instruction before it, the same in both logs, is a branch or jump (JAL, JALR, a conditional
branch or their compressed forms) that read a marked register (or the CSR access itself traps
in one log and not in the other, for a CSR in WARL_CSRS): the logs are resynchronized at the
nearest common point (the same PCs for RESYNC_WINDOW instructions), the registers the two
paths leave different and every byte either side wrote on the way are marked, every register
left unmarked must then hold the same value in both logs, and the divergence is listed with
the reasons of the values the branch read. Any other difference fails as before.

The run ends at the store to tohost. A program that stores to tohost through a virtual address
other than tohost's own ends the bench log (the bench ends on the physical address); its last
record is then the end, and Spike's log is compared up to the same store. With --exit-only only
an HTIF exit request (bits 63:56 zero, non-zero value) to tohost ends a log; other HTIF
commands (console output) are ordinary stores.

With --until=LO:HI only the prefix of the bench log before its first instruction at an address
in LO..HI is compared (a debug-mode program: Spike cannot halt, so the logs part at the first
debug-mode entry, after which the reference model alone checks the run); Spike's log must
match that prefix line for line.

usage: spike_compare.py [--until=LO:HI] [--loose-pc=PC,...] [--ctx=ADDR] [--warl] [--exit-only]
                        SPIKE_LOG BENCH_LOG ENTRY TOHOST [ASYNC]
"""
import signal
import sys

# The caller may read the first line only.
signal.signal(signal.SIGPIPE, signal.SIG_DFL)

# Values that legally differ from Spike's, with the reason each is compared by register number.
LOOSE_REASONS = {}
for _csr in range(0xC00, 0xC20):
    LOOSE_REASONS[_csr] = "user counter (cycle, time, instret, hpmcounterN): counts differ"
for _csr in range(0xB00, 0xB20):
    LOOSE_REASONS[_csr] = ("machine counter (mcycle, minstret, mhpmcounterN): counts differ; "
                           "mhpmcounter3..10 are writable on the core, hardwired to 0 on Spike "
                           "(both legal)")
for _csr in (0xF11, 0xF12, 0xF13):
    LOOSE_REASONS[_csr] = "implementation identifier (mvendorid, marchid, mimpid)"
LOOSE_CSRS = set(LOOSE_REASONS)
# With --warl: CSRs whose fields are WARL or implementation-defined where the core and Spike
# legally differ, with the reason (RISC-V privileged specification).
WARL_CSRS = {
    0x323: "mhpmevent3: event selectors 3..10 are writable on the core, hardwired on Spike",
    0x302: "medeleg: which exceptions can be delegated is WARL",
    0x303: "mideleg: which interrupts can be delegated is WARL",
    0x747: "mseccfg: Smepmp is not implemented on the core, Spike has the register",
}
for _csr in range(0x7A0, 0x7A9):
    WARL_CSRS[_csr] = ("trigger registers (Sdtrig, optional): Spike implements 4 triggers, the "
                       "core none")
for _csr in range(0x324, 0x340):
    WARL_CSRS[_csr] = ("mhpmevent%d: event selectors are writable on the core (3..10), "
                       "hardwired on Spike" % (_csr - 0x320))
MTIME_LO, MTIME_HI = 0x0200BFF8, 0x0200C000
MTIME_REASON = "CLINT mtime: the bench's platform time is not Spike's instruction count"
RESYNC_WINDOW = 16
# Records before a mismatch that are printed with it (after its first line).
CONTEXT_LINES = 12
RESYNC_LOOKAHEAD = 400000
BRANCH_OPCODES = {0x63, 0x67, 0x6F}


class Rec:
    __slots__ = ("priv", "pc", "instr", "rd", "value", "writes", "reads", "ctx")

    def __init__(self, priv, pc, instr, rd, value, writes, reads):
        self.priv, self.pc, self.instr = priv, pc, instr
        self.rd, self.value, self.writes, self.reads = rd, value, writes, reads
        self.ctx = 0

    def key(self):
        return (self.priv, self.pc, self.instr)


def parse(path, entry):
    """The retirements from the entry on, with their memory writes and reads."""
    out = []
    started = False
    with open(path, errors="replace") as f:
        for text in f:
            tokens = text.split()
            # core <n>: <priv> <pc> (<instr>) [x<rd> <value>] [mem <addr> [<data>]] ...
            if len(tokens) < 5 or tokens[0] != "core" or not tokens[4].startswith("(0x"):
                continue
            pc = int(tokens[3], 16)
            started = started or pc == entry
            if not started:
                continue
            rd = None
            value = None
            writes = []
            reads = []
            i = 5
            n = len(tokens)
            while i < n:
                tok = tokens[i]
                if tok[0] == "x" and tok[1:].isdigit() and i + 1 < n:
                    rd, value = int(tok[1:]), int(tokens[i + 1], 16)
                    i += 2
                elif tok == "mem" and i + 1 < n:
                    addr = int(tokens[i + 1], 16)
                    i += 2
                    if i < n and tokens[i].startswith("0x"):
                        writes.append((addr, int(tokens[i], 16)))
                        i += 1
                    else:
                        reads.append(addr)
                else:
                    i += 1
            out.append(Rec(int(tokens[2]), pc, int(tokens[4][1:-1], 16), rd, value,
                           tuple(writes), tuple(reads)))
    return out


def csr_of(instr):
    """The CSR a Zicsr instruction accesses, or None."""
    if (instr & 0x7F) == 0x73 and (instr >> 12) & 7 != 0:
        return instr >> 20
    return None


def loose_reason(rec):
    csr = csr_of(rec.instr)
    if csr in LOOSE_REASONS:
        return LOOSE_REASONS[csr]
    if any(MTIME_LO <= a < MTIME_HI for a in rec.reads):
        return MTIME_REASON
    return None


def c_reg(field):
    """A compressed instruction's three-bit register field (x8..x15)."""
    return 8 + (field & 7)


def c_source_regs(instr):
    """Source registers of a compressed RV64C instruction (its RVC expansion's rs1 and rs2)."""
    op, f3 = instr & 3, (instr >> 13) & 7
    r_full1, r_full2 = (instr >> 7) & 31, (instr >> 2) & 31
    r_c1, r_c2 = c_reg(instr >> 7), c_reg(instr >> 2)
    if op == 0:
        if f3 == 0:  # c.addi4spn
            return {2}
        if f3 in (2, 3):  # c.lw, c.ld
            return {r_c1}
        if f3 in (6, 7):  # c.sw, c.sd
            return {r_c1, r_c2}
        return set()
    if op == 1:
        if f3 in (0, 1):  # c.addi (c.nop), c.addiw
            return {r_full1}
        if f3 == 2:  # c.li
            return set()
        if f3 == 3:  # c.addi16sp reads sp; c.lui reads nothing
            return {2} if r_full1 == 2 else set()
        if f3 == 4:
            funct2 = (instr >> 10) & 3
            if funct2 in (0, 1, 2):  # c.srli, c.srai, c.andi
                return {r_c1}
            return {r_c1, r_c2}  # c.sub, c.xor, c.or, c.and, c.subw, c.addw
        if f3 == 5:  # c.j
            return set()
        return {r_c1}  # c.beqz, c.bnez
    if op == 2:
        if f3 == 0:  # c.slli
            return {r_full1}
        if f3 in (2, 3):  # c.lwsp, c.ldsp
            return {2}
        if f3 == 4:
            bit12 = (instr >> 12) & 1
            if r_full2 == 0:
                return {r_full1} if r_full1 != 0 else set()  # c.jr, c.jalr; c.ebreak
            return {r_full2} if bit12 == 0 else {r_full1, r_full2}  # c.mv; c.add
        if f3 in (6, 7):  # c.swsp, c.sdsp
            return {2, r_full2}
    return set()


def source_regs(instr):
    """The integer registers an instruction reads, decoded per opcode (x0 is never a source)."""
    if instr & 3 != 3:
        regs = c_source_regs(instr & 0xFFFF)
    else:
        opcode, f3 = instr & 0x7F, (instr >> 12) & 7
        rs1, rs2 = (instr >> 15) & 31, (instr >> 20) & 31
        if opcode in (0x33, 0x3B, 0x23, 0x63):  # OP, OP-32, STORE, BRANCH
            regs = {rs1, rs2}
        elif opcode == 0x2F:  # AMO: LR reads rs1 only
            regs = {rs1} if (instr >> 27) == 0x02 else {rs1, rs2}
        elif opcode in (0x13, 0x1B, 0x03, 0x67):  # OP-IMM, OP-IMM-32, LOAD, JALR
            regs = {rs1}
        elif opcode == 0x73:  # SYSTEM: CSRRW/S/C read rs1; the immediate forms read nothing
            if f3 in (1, 2, 3):
                regs = {rs1}
            elif f3 == 0 and (instr >> 25) == 0x09:  # sfence.vma rs1, rs2
                regs = {rs1, rs2}
            else:
                regs = set()
        elif opcode == 0x0F and f3 == 2:  # cbo.* (Zicbom, Zicboz) read rs1
            regs = {rs1}
        else:  # LUI, AUIPC, JAL, FENCE, FENCE.I
            regs = set()
    regs.discard(0)
    return regs


def is_control(instr):
    """Branches and jumps, full and compressed: the instructions that choose the next PC."""
    if instr & 3 != 3:
        op, f3 = instr & 3, (instr >> 13) & 7
        if op == 1:
            return f3 in (5, 6, 7)  # c.j, c.beqz, c.bnez (c.jal is RV32 only)
        rs1, rs2 = (instr >> 7) & 31, (instr >> 2) & 31
        return op == 2 and f3 == 4 and rs2 == 0 and rs1 != 0  # c.jr, c.jalr
    return (instr & 0x7F) in BRANCH_OPCODES


CBO_BLOCK = 64


def is_cbo_zero(instr):
    """CBO.ZERO (Zicboz): MISC-MEM, funct3 2, immediate 4."""
    return instr & 3 == 3 and (instr & 0x7F) == 0x0F and (instr >> 12) & 7 == 2 and \
        (instr >> 20) == 4


def is_exit(data):
    return data != 0 and (data >> 56) == 0


def until_tohost(recs, tohost, exit_only=False):
    for n, rec in enumerate(recs):
        if any(addr == tohost and (not exit_only or is_exit(d)) for addr, d in rec.writes):
            return recs[: n + 1], True
    return recs, False


def bench_until_tohost(recs, tohost, exit_only=False):
    """The bench's records up to its end and the virtual address of the ending store."""
    cut, found = until_tohost(recs, tohost, exit_only)
    if found:
        return cut, True, tohost
    if recs and recs[-1].writes:
        return recs, True, recs[-1].writes[-1][0]
    return recs, False, tohost


def show(rec):
    s = f"priv {rec.priv} pc 0x{rec.pc:016x} (0x{rec.instr:08x})"
    if rec.rd is not None:
        s += f" x{rec.rd} 0x{rec.value:016x}"
    for addr, data in rec.writes:
        s += f" mem 0x{addr:016x} 0x{data:x}"
    return s


def in_ranges(pc, ranges):
    return any(lo <= pc < hi for lo, hi in ranges)


def tag_contexts(recs, ctx_addr):
    """Sets each record's context: the last value stored to ctx_addr before it."""
    ctx = 0
    for rec in recs:
        rec.ctx = ctx
        for addr, data in rec.writes:
            if addr == ctx_addr:
                ctx = data


def before(recs, lo, hi):
    """The records before the first one at an address in lo..hi."""
    for n, rec in enumerate(recs):
        if lo <= rec.pc <= hi:
            return recs[:n]
    return recs


class Compare:
    """Line-by-line comparison of one stream of both logs, with the marking of loose values."""

    def __init__(self, loose_pcs, warl):
        self.loose_pcs = loose_pcs
        self.warl = warl
        self.marked_regs = {}
        self.marked_mem = {}
        self.divergences = []
        # Register values each log wrote (from the entry on), compared at a resynchronization.
        self.regs_s = {}
        self.regs_b = {}
        # Origin of the marked values the last compared record read (decided before its own
        # destination was marked or unmarked: a JALR may write the register it jumps through).
        self.last_origin = None

    def origin_of_sources(self, rec, other=None):
        """Origin of the marked registers and memory bytes the record reads, or None."""
        origins = []
        for r in sorted(source_regs(rec.instr)):
            if r in self.marked_regs and self.marked_regs[r] not in origins:
                origins.append(self.marked_regs[r])
        reads = rec.reads + (other.reads if other is not None and self.warl else ())
        for a in reads:
            for k in range(8):
                if a + k in self.marked_mem and self.marked_mem[a + k] not in origins:
                    origins.append(self.marked_mem[a + k])
        return "; ".join(origins) if origins else None

    def writes_match(self, s, b, derived):
        """Whether the memory writes of both records agree (a write in one log only never does,
        but for CBO.ZERO: Spike logs the block's bytes, the bench's record carries none)."""
        if is_cbo_zero(s.instr) and not b.writes and s.writes:
            base = s.writes[0][0] & ~(CBO_BLOCK - 1)
            return all(d == 0 and base <= a < base + CBO_BLOCK for a, d in s.writes)
        if len(s.writes) != len(b.writes):
            return False
        if derived and self.warl:
            # A pointer may be marked too (the firmware's data moved): the address is loose.
            return True
        if derived:
            return [a for a, _ in s.writes] == [a for a, _ in b.writes]
        return s.writes == b.writes

    def mark_writes(self, s, b, derived):
        """Marks the bytes a derived store wrote with different data; unmarks the others."""
        pairs = list(zip(s.writes, b.writes))
        for k in range(len(pairs), max(len(s.writes), len(b.writes))):
            w = s.writes[k] if k < len(s.writes) else b.writes[k]
            pairs.append((w, None))
        for ws, wb in pairs:
            differ = wb is None or ws != wb
            addrs = {ws[0]} | ({wb[0]} if wb is not None and self.warl else set())
            for addr in addrs:
                for k in range(8):
                    if derived and differ:
                        self.marked_mem[addr + k] = derived
                    else:
                        self.marked_mem.pop(addr + k, None)

    def step(self, s, b):
        """Compares one pair of records; returns None when they agree, else a message."""
        derived = self.origin_of_sources(s, b)
        self.last_origin = derived
        reason = loose_reason(s)
        if reason is None and s.pc in self.loose_pcs:
            reason = "instruction marked wh_spike_loose by the program"
        if reason is None and self.warl and csr_of(s.instr) in WARL_CSRS:
            reason = WARL_CSRS[csr_of(s.instr)]
        origin = derived or reason
        loose = origin is not None
        same = s.key() == b.key() and s.rd == b.rd
        same = same and (s.value == b.value or loose)
        if s.writes or b.writes:
            same = same and self.writes_match(s, b, derived)
        if s.rd is not None:
            self.regs_s[s.rd] = s.value
        if b.rd is not None:
            self.regs_b[b.rd] = b.value
        # A register is marked only while the two logs hold different values in it.
        for rd in {s.rd, b.rd} - {None}:
            if loose and self.regs_s.get(rd) != self.regs_b.get(rd):
                self.marked_regs[rd] = origin
            else:
                self.marked_regs.pop(rd, None)
        if s.writes or b.writes:
            self.mark_writes(s, b, derived)
        if same:
            return None
        return f"  spike: {show(s)}\n  bench: {show(b)}"

    def divergence_origin(self, spike, bench, n_s, n_b, prev):
        """Why the logs part here (after the common record `prev`), or None."""
        if prev is not None and is_control(prev.instr):
            return self.last_origin
        csr_s, csr_b = csr_of(spike[n_s].instr), csr_of(bench[n_b].instr)
        if self.warl and (csr_s in WARL_CSRS or csr_b in WARL_CSRS):
            return WARL_CSRS[csr_s if csr_s in WARL_CSRS else csr_b] + " (traps on one side)"
        return None

    def resync(self, spike, bench, si, bi):
        """The nearest (i, j) from which both logs agree on RESYNC_WINDOW PCs, or None."""
        occurrences = {}
        for j in range(bi, min(len(bench), bi + RESYNC_LOOKAHEAD)):
            occurrences.setdefault(bench[j].pc, []).append(j)
        best = None
        for i in range(si, min(len(spike), si + RESYNC_LOOKAHEAD)):
            if best is not None and i - si >= best[2]:
                break
            for j in occurrences.get(spike[i].pc, ()):
                cost = (i - si) + (j - bi)
                if best is not None and cost >= best[2]:
                    break
                w = min(RESYNC_WINDOW, len(spike) - i, len(bench) - j)
                if all(spike[i + k].key() == bench[j + k].key() for k in range(w)):
                    best = (i, j, cost)
                    break
        return best

    def mark_window(self, spike_recs, bench_recs, origin):
        """Applies the two paths' writes; marks what they leave different. Returns the first
        register that differs without a mark (a difference no divergence explains), or None."""
        written = set()
        for rec in spike_recs:
            if rec.rd is not None:
                self.regs_s[rec.rd] = rec.value
                written.add(rec.rd)
        for rec in bench_recs:
            if rec.rd is not None:
                self.regs_b[rec.rd] = rec.value
                written.add(rec.rd)
        for rd in written:
            if self.regs_s.get(rd) != self.regs_b.get(rd):
                self.marked_regs[rd] = origin
            else:
                self.marked_regs.pop(rd, None)
        for rec in list(spike_recs) + list(bench_recs):
            for addr, _ in rec.writes:
                for k in range(8):
                    self.marked_mem[addr + k] = origin
        for rd in range(1, 32):
            if rd not in self.marked_regs and self.regs_s.get(rd) != self.regs_b.get(rd):
                return rd
        return None

    def run(self, spike, bench, label):
        """Compares two streams; returns an error message or None."""
        n_s = n_b = 0
        prev = None
        self.regs_s, self.regs_b = {}, {}
        while n_s < len(spike) and n_b < len(bench):
            s, b = spike[n_s], bench[n_b]
            if s.key() != b.key() and self.warl:
                origin = self.divergence_origin(spike, bench, n_s, n_b, prev)
                if origin is None:
                    return (f"SPIKE-MISMATCH at instruction {n_s}{label} from the entry\n"
                            f"  spike: {show(s)}\n  bench: {show(b)}")
                found = self.resync(spike, bench, n_s, n_b)
                if found is None:
                    return (f"SPIKE-MISMATCH at instruction {n_s}{label}: paths part after a "
                            f"branch on a value from {origin} and do not meet again\n"
                            f"  spike: {show(s)}\n  bench: {show(b)}")
                i, j, _ = found
                bad = self.mark_window(spike[n_s:i], bench[n_b:j], origin)
                if bad is not None:
                    return (f"SPIKE-MISMATCH at instruction {i}{label}: x{bad} differs at the "
                            f"resynchronization after pc 0x{prev.pc if prev else 0:x} "
                            f"(spike 0x{self.regs_s.get(bad, 0):x}, bench "
                            f"0x{self.regs_b.get(bad, 0):x}) and no divergence marked it\n"
                            f"  spike: {show(spike[i])}\n  bench: {show(bench[j])}")
                self.divergences.append((
                    f"at spike instruction {n_s}{label} (after pc 0x{prev.pc if prev else 0:x}): "
                    f"{i - n_s} spike / {j - n_b} bench instructions apart, then at pc "
                    f"0x{spike[i].pc:x} again", origin))
                n_s, n_b = i, j
                continue
            msg = self.step(s, b)
            if msg is not None:
                ctx_lines = [f"  before: {show(r)}" for r in spike[max(0, n_s - CONTEXT_LINES):n_s]]
                return (f"SPIKE-MISMATCH at instruction {n_s}{label} from the entry\n{msg}\n"
                        + "\n".join(ctx_lines))
            prev = s
            n_s += 1
            n_b += 1
        if n_s != len(spike) or n_b != len(bench):
            return (f"SPIKE-MISMATCH length{label}: spike {len(spike)} (at {n_s}), "
                    f"bench {len(bench)} (at {n_b})")
        return None


def main():
    until = None
    loose_pcs = set()
    ctx_addr = None
    warl = False
    exit_only = False
    while len(sys.argv) > 1 and sys.argv[1].startswith("--"):
        opt = sys.argv.pop(1)
        if opt.startswith("--until="):
            until = tuple(int(v, 0) for v in opt[len("--until="):].split(":"))
        elif opt.startswith("--loose-pc="):
            loose_pcs = {int(v, 0) for v in opt[len("--loose-pc="):].split(",") if v}
        elif opt.startswith("--ctx="):
            ctx_addr = int(opt[len("--ctx="):], 0)
        elif opt == "--warl":
            warl = True
        elif opt == "--exit-only":
            exit_only = True
        else:
            print(f"SPIKE-MISMATCH unknown option {opt}")
            return 2
    if len(sys.argv) not in (5, 6):
        print(__doc__)
        return 2
    entry, tohost = int(sys.argv[3], 0), int(sys.argv[4], 0)
    ranges = []
    if len(sys.argv) == 6 and sys.argv[5]:
        for part in sys.argv[5].split(","):
            lo, hi = (int(v, 0) for v in part.split(":"))
            ranges.append((lo, hi))
    spike_all = parse(sys.argv[1], entry)
    bench_all = parse(sys.argv[2], entry)
    bench_all, bench_end, end_addr = bench_until_tohost(bench_all, tohost, exit_only)
    spike_all, spike_end = until_tohost(spike_all, end_addr, exit_only)
    if ctx_addr is not None:
        tag_contexts(spike_all, ctx_addr)
        tag_contexts(bench_all, ctx_addr)
    spike = [r for r in spike_all if not in_ranges(r.pc, ranges)]
    bench = [r for r in bench_all if not in_ranges(r.pc, ranges)]
    if not spike:
        print("SPIKE-MISMATCH spike log has no instruction at the entry")
        return 1
    if until is not None:
        bench = before(bench, *until)
        if not bench or len(spike) < len(bench):
            print(f"SPIKE-MISMATCH prefix: spike {len(spike)}, bench {len(bench)} instructions")
            return 1
        spike, spike_end, bench_end = spike[: len(bench)], True, True
    cmp = Compare(loose_pcs, warl)
    if ctx_addr is None:
        streams = [(spike, bench, "")]
    else:
        ids = sorted({r.ctx for r in spike} | {r.ctx for r in bench})
        streams = [([r for r in spike if r.ctx == c], [r for r in bench if r.ctx == c],
                    f" of context {c}") for c in ids]
    for s_recs, b_recs, label in streams:
        err = cmp.run(s_recs, b_recs, label)
        if err is not None:
            print(err.splitlines()[0])
            for line in err.splitlines()[1:]:
                print(line)
            return 1
    if not spike_end or not bench_end:
        print(f"SPIKE-MISMATCH length: spike {len(spike)} (tohost {spike_end}), "
              f"bench {len(bench)} (tohost {bench_end})")
        return 1
    extra = ""
    if ctx_addr is not None:
        extra += f" in {len(streams)} contexts"
    causes = {}
    for _, cause in cmp.divergences:
        causes[cause] = causes.get(cause, 0) + 1
    if cmp.divergences:
        extra += (f", {len(cmp.divergences)} divergences on values that legally differ "
                  f"({len(causes)} causes)")
    if until is not None:
        print(f"SPIKE-MATCH {len(spike)} instructions up to the first debug-mode entry")
        return 0
    print(f"SPIKE-MATCH {len(spike)} instructions{extra}")
    for cause, count in causes.items():
        print(f"  exception: {count} divergences, cause: {cause}")
    for where, cause in cmp.divergences:
        print(f"  divergence {where}; cause: {cause}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
