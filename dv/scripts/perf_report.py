#!/usr/bin/env python3
"""Print each performance target of the requirements beside the figure measured by the core's
counters (the wh_perf blocks of the perf and kernel programs, printed by the bench).

usage: perf_report.py RESULTS [FRONTEND]   (lines "grouping=<g> PERF <elf> k=v ..." and RESULT
       lines; FRONTEND: the kernels' runs with front-end events, make perf-frontend)
       perf_report.py --topdown RESULTS   (the top-down check alone, on any run's output)
Exit status 1 when a target is missed or could not be measured, or when the top-down
categories of a program's window do not add up to the dispatch width times its cycles.
"""
import math
import os
import re
import sys


def load(path):
    perf = {}
    with open(path) as f:
        for line in f:
            m = re.match(r"grouping=(\w+) PERF (\S+) (.*)", line.strip())
            if m:
                name = os.path.basename(m.group(2)).replace(".elf", "")
                fields = dict(kv.split("=") for kv in m.group(3).split())
                perf[(name, m.group(1))] = {k: int(v) for k, v in fields.items()}
    return perf


KERNELS = ["sort", "crc", "list", "matmul"]
KERNELS2 = ["sort2", "crc2", "list2", "matmul2"]


def geomean_ipc(get, names, grouping):
    """Geometric-mean IPC of the measured regions, or None unless every kernel ran."""
    ipcs = []
    for k in names:
        p = get(k, grouping)
        if p and p["cycles"]:
            ipcs.append(p["instret"] / p["cycles"])
    if len(ipcs) != len(names):
        return None
    return math.exp(sum(math.log(x) for x in ipcs) / len(ipcs))


# Memory-system targets of the specification: (program, label, target text, figure, test).
MEMORY_TARGETS = [
    ("perf_histogram", "histogram bins[x[i]]++ over L1-resident data, cycles per element",
     "<= 5", lambda p: p["cycles"] / p["units"], lambda v: v <= 5.0),
    ("perf_memset", "store stream (memset of 256 KiB not in the L1), bytes per cycle",
     ">= 4", lambda p: p["units"] / p["cycles"], lambda v: v >= 4.0),
    ("perf_memcpy", "memcpy of 64 KiB not in the L1, bytes per cycle each way",
     ">= 3", lambda p: p["units"] / p["cycles"], lambda v: v >= 3.0),
    ("perf_stream_dense", "streaming L1-miss loads, every doubleword, bytes per cycle",
     ">= 4", lambda p: p["units"] / p["cycles"], lambda v: v >= 4.0),
    ("perf_stream2", "two interleaved L1-miss load streams, bytes per cycle",
     ">= 4", lambda p: p["units"] / p["cycles"], lambda v: v >= 4.0),
]

# The program-defined fields of those programs (aux0..aux2), printed as INFO lines.
MEMORY_AUX = {
    "perf_histogram": ("ordering violations", "loads held by store sets",
                       "loads forwarded"),
    "perf_memset": ("store-drain stall cycles", "store misses refused (MSHRs full)",
                    "lines written back"),
    "perf_memcpy": ("store-drain stall cycles", "load misses refused (MSHRs full)",
                    "store misses refused (MSHRs full)"),
    "perf_stream_dense": ("prefetches", "prefetched lines used",
                          "load misses refused (MSHRs full)"),
    "perf_stream2": ("prefetches", "prefetched lines used",
                     "load misses refused (MSHRs full)"),
}


def memory_targets(get, row, infos):
    """Rows of the memory-system targets and an INFO line of each program's counters."""
    for prog, label, target, figure, meets in MEMORY_TARGETS:
        p = get(prog)
        v = None if not p or not p["cycles"] or not p["units"] else figure(p)
        row(f"{label} ({prog})", target, v, v is not None and meets(v))
        if p:
            names = MEMORY_AUX[prog]
            infos.append(f"INFO   {prog}: " + ", ".join(
                f"{n} {p[f'aux{i}']}" for i, n in enumerate(names)))

# Dispatch slots a cycle of each shipped configuration (the requirements: 4-wide, bringup-min
# 2-wide); the RESULT line of a run names its configuration.
TOPDOWN_WIDTH = {"vision-host": 4, "bringup-min": 2}
TOPDOWN_FIELDS = ("td_cycles", "td_retiring", "td_bad_spec", "td_frontend", "td_memory",
                  "td_core")


def topdown_runs(path):
    """Every run of a results file with a wh_perf block: (label, config, fields).

    A PERF line is followed by the RESULT line of the same run, which names the configuration.
    """
    runs = []
    pending = None
    with open(path) as f:
        for line in f:
            text = re.sub(r"^grouping=\w+ ", "", line.strip())
            g = re.match(r"grouping=(\w+) ", line.strip())
            m = re.match(r"PERF (\S+) (.*)", text)
            if m:
                fields = dict(kv.split("=") for kv in m.group(2).split())
                name = os.path.basename(m.group(1)).replace(".elf", "")
                label = f"{name} grouping {g.group(1)}" if g else name
                pending = (label, {k: int(v) for k, v in fields.items()})
                continue
            r = re.match(r"RESULT \S+ \S+ config=(\S+)", text)
            if r and pending:
                runs.append((pending[0], r.group(1), pending[1]))
                pending = None
    return runs


def topdown_report(path, required=None):
    """Breakdown lines of the runs and the number of runs whose categories do not add up.

    required: programs that must have a top-down window (None: every run); a run of another
    program without one is left out.
    """
    lines = []
    bad = 0
    runs = topdown_runs(path)
    if not runs:
        return [f"TOPDOWN FAIL no run with a wh_perf block and a RESULT line in {path}"], 1
    for label, config, p in runs:
        width = TOPDOWN_WIDTH.get(config)
        window = all(k in p for k in TOPDOWN_FIELDS) and p["td_cycles"] != 0
        if not window and required is not None and label.split()[0] not in required:
            continue
        if width is None or not window:
            lines.append(f"TOPDOWN FAIL {label}: no top-down window (config {config})")
            bad += 1
            continue
        slots = width * p["td_cycles"]
        parts = [p[k] for k in TOPDOWN_FIELDS[1:]]
        exact = sum(parts) == slots and min(parts) >= 0
        pct = [100.0 * v / slots for v in parts]
        lines.append(
            f"TOPDOWN {'EXACT' if exact else 'FAIL '} {label} ({config}, {width} x "
            f"{p['td_cycles']} cycles = {slots} slots, categories sum {sum(parts)}): "
            f"retiring {pct[0]:.1f} %, bad speculation {pct[1]:.1f} %, "
            f"front-end bound {pct[2]:.1f} %, back-end bound {pct[3] + pct[4]:.1f} % "
            f"(memory {pct[3]:.1f} %, core {pct[4]:.1f} %)")
        bad += not exact
    return lines, bad


# Front-end runs (make perf-frontend): the region's four counters, in the block fields pairs,
# refused, branches and mispredicts, count these events (doc/registers.rst).
FRONTEND_SETS = {
    "fe1": ("EV_FETCH_BUBBLE", "EV_ICACHE_MISS", "EV_MISP_RECOVERY", "EV_BR_MISPREDICT"),
    "fe2": ("EV_FTQ_FULL", "EV_DECODE_REDIRECT", "EV_BR_MISP_DIR", "EV_BR_MISP_TARGET"),
}
FRONTEND_FIELDS = ("pairs", "refused", "branches", "mispredicts")
# Cycles from a redirect to its first instruction in decode (the stage map's F0 to D1).
REDIRECT_REFILL = 4


def frontend_report(perf):
    """INFO lines of the kernels' front-end figures, or a FAIL line per kernel not measured."""
    lines = []
    bad = 0
    for k in KERNELS:
        ev = {}
        for s, names in FRONTEND_SETS.items():
            p = perf.get((k, s))
            if p:
                ev.update({n: p[f] for n, f in zip(names, FRONTEND_FIELDS)})
                ev[f"cycles_{s}"] = p["cycles"]
                ev[f"instret_{s}"] = p["instret"]
        if len(ev) != 4 * len(FRONTEND_SETS) + 2 * len(FRONTEND_SETS) or not ev["cycles_fe1"]:
            lines.append(f"FRONTEND FAIL {k}: not measured (make perf-frontend)")
            bad += 1
            continue
        cyc = ev["cycles_fe1"]
        bub = ev["EV_FETCH_BUBBLE"]
        misp = ev["EV_BR_MISPREDICT"]
        dec = ev["EV_DECODE_REDIRECT"]
        refill = min(bub, REDIRECT_REFILL * (misp + dec))
        rec = "none" if not misp else f"{ev['EV_MISP_RECOVERY'] / misp:.2f}"
        lines.append(
            f"FRONTEND {k}: {cyc} cycles, IPC {ev['instret_fe1'] / cyc:.3f}; fetch offered "
            f"nothing to a ready decode in {bub} cycles ({100.0 * bub / cyc:.1f} %): about "
            f"{refill:.0f} after redirects ({misp} mispredicts, {dec} decode redirects, "
            f"{REDIRECT_REFILL} cycles each), {bub - refill:.0f} other (taken-branch turns, "
            f"I-cache misses: {ev['EV_ICACHE_MISS']}); FTQ full "
            f"{100.0 * ev['EV_FTQ_FULL'] / max(ev['cycles_fe2'], 1):.1f} % of cycles; "
            f"mispredict recovery {rec} cycles on average (EV_MISP_RECOVERY / EV_BR_MISPREDICT); "
            f"mispredicts in direction {ev['EV_BR_MISP_DIR']} and in target "
            f"{ev['EV_BR_MISP_TARGET']} (second run; returns are not counted)")
    return lines, bad


def main():
    if sys.argv[1] == "--topdown":
        lines, bad = topdown_report(sys.argv[2])
        for line in lines:
            print(line)
        print(f"topdown: {len(lines) - bad} exact, {bad} failed")
        return 1 if bad else 0
    perf = load(sys.argv[1])
    frontend = None
    if len(sys.argv) > 2:
        # A missing file leaves every kernel not measured (a FRONTEND FAIL line each).
        frontend = load(sys.argv[2]) if os.path.exists(sys.argv[2]) else {}
    rows = []
    infos = []

    def get(name, grouping="on"):
        return perf.get((name, grouping))

    def row(label, target, value, ok):
        shown = "not measured" if value is None else f"{value:.3f}"
        rows.append((label, target, shown, "MET" if ok else "MISSED"))

    for g, limit, cmp in (("on", 0.9, "ge"), ("off", 0.5, "info")):
        for prog in ("perf_chain1", "perf_chains4"):
            p = get(prog, g)
            v = None if not p or not p["cycles"] else p["instret"] / p["cycles"] / max(p["aux0"], 1)
            if cmp == "ge":
                row(f"add chain IPC per chain, grouping on ({prog})", ">= 0.9", v,
                    v is not None and v >= limit)
            else:
                row(f"add chain IPC per chain, grouping off ({prog})", "0.5 (reference)", v,
                    v is not None)
    p = get("perf_ldchain")
    v = None if not p or not p["units"] else p["cycles"] / p["units"]
    row("L1-hit load-to-use, cycles per dependent load", "<= 3", v, v is not None and v <= 3.0)
    p = get("perf_stream")
    v = None if not p or not p["cycles"] else p["units"] / p["cycles"]
    row("streaming L1-miss loads, bytes per cycle from AXI", ">= 4", v, v is not None and v >= 4)
    p = get("perf_mispred")
    v = None
    if p and p["units"]:
        # About half of the random branches mispredict; the predictable run is the baseline.
        v = (p["cycles"] - p["aux0"]) / (p["units"] / 2)
    row("mispredict resolve to correct-path issue, cycles (estimate)", "<= 14", v,
        v is not None and v <= 14)
    p = get("perf_chains4")
    v = None if not p or not p["cycles"] else p["instret"] / p["cycles"] / max(p["aux0"], 1)
    row("four interleaved add chains, IPC per chain, grouping on (perf_chains4)", ">= 0.7", v,
        v is not None and v >= 0.7)
    p = get("perf_ldchain_delta")
    v = None if not p or not p["units"] else (p["cycles"] - p["aux0"]) / p["units"]
    row("L1-hit load-to-use, cycles per dependent load, loop overhead removed", "<= 3", v,
        v is not None and v <= 3.0)
    if p:
        infos.append(f"INFO   load chain (perf_ldchain_delta): {p['aux1']} scheduler replays, "
                     f"{p['aux2']} bank conflicts in the long run")
    p = get("perf_recovery")
    v = None if not p or not p["mispredicts"] else p["aux0"] / p["mispredicts"]
    row("mispredict resolve to correct-path issue, cycles (EV_MISP_RECOVERY mean)", "<= 14", v,
        v is not None and v <= 14)
    v = geomean_ipc(get, KERNELS, "on")
    row("kernel suite geometric-mean IPC", ">= 1.5", v, v is not None and v >= 1.5)
    memory_targets(get, row, infos)
    # The second versions and grouping off: no target of their own, reported beside it.
    for label, names in (("kernel suite", KERNELS), ("second versions", KERNELS2)):
        for g in ("on", "off"):
            v = geomean_ipc(get, names, g)
            infos.append(f"INFO   {label} geometric-mean IPC, grouping {g}: "
                         + ("not measured" if v is None else f"{v:.3f}"))
    for k in KERNELS + KERNELS2:
        on, off = get(k, "on"), get(k, "off")
        ipc_on = on["instret"] / on["cycles"] if on and on["cycles"] else None
        ipc_off = off["instret"] / off["cycles"] if off and off["cycles"] else None
        ratio = ipc_on / ipc_off if ipc_on and ipc_off else None
        infos.append(f"INFO   {k}: IPC grouping on "
                     + ("not measured" if ipc_on is None else f"{ipc_on:.3f}")
                     + ", off " + ("not measured" if ipc_off is None else f"{ipc_off:.3f}")
                     + ", on/off " + ("not measured" if ratio is None else f"{ratio:.3f}")
                     + (f", pairs formed {on['pairs']}, refused {on['refused']}" if on else ""))
    # Branch prediction on the kernels: no target in the requirements, reported for tuning.
    for k in KERNELS + KERNELS2:
        p = get(k)
        v = None if not p or not p.get("branches") else p["mispredicts"] / p["branches"]
        infos.append(f"INFO   branch mispredicts per resolved branch ({k}): "
                     + ("not measured" if v is None else f"{v:.4f}"))

    missed = 0
    for label, target, shown, verdict in rows:
        print(f"TARGET {verdict:6} {label}: target {target}, measured {shown}")
        missed += verdict == "MISSED"
    for line in infos:
        print(line)
    print(f"perf: {len(rows) - missed} met, {missed} missed")
    # The kernels open a top-down window around their region (the assembly programs do not).
    td_lines, td_bad = topdown_report(sys.argv[1], required=KERNELS + KERNELS2)
    for line in td_lines:
        print(line)
    print(f"topdown: {len(td_lines) - td_bad} exact, {td_bad} failed")
    fe_bad = 0
    if frontend is not None:
        fe_lines, fe_bad = frontend_report(frontend)
        for line in fe_lines:
            print(line)
    return 1 if missed or td_bad or fe_bad else 0


if __name__ == "__main__":
    sys.exit(main())
