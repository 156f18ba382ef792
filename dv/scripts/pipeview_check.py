#!/usr/bin/env python3
"""Checks a Kanata pipeline-view log of one bench run.

Usage: pipeview_check.py <run dir> [--pairs] [--flushes]

The run directory holds pipeview.log, commit.log and bench.log of one `make run PIPEVIEW=1`.
Checks: the header is Kanata 0004; every command parses and names a started instruction;
every started instruction ends once (retire or flush); within an instruction the stages
follow the pipeline order F D Rn Ds Is X Cp Cm (a replayed operation may issue and execute
again before it completes), and a retired one has its commit stage; retired instructions
leave in fetch order and their pcs are the commit log's, line for line (the log ends at the
store to tohost; a few retirements of the run's last cycles may follow it); the log's cycles
are the core's mcycle, so the retirements up to the RESULT line's cycles value number exactly
its instret; the monitor reported no anomaly. With --pairs at least one
pair is labelled, each dependency joins a labelled head to its tail; with --flushes at least
one instruction is flushed. Prints one line starting PIPEVIEW-PASS or PIPEVIEW-FAIL.
"""
import re
import sys

# Retirements allowed after the commit log's last line (the store to tohost).
MAX_AFTER_TOHOST = 16
ORDER = {"F": 0, "D": 1, "Rn": 2, "Ds": 3, "Is": 4, "X": 5, "Cp": 6, "Cm": 7}


def fail(msg):
    print(f"PIPEVIEW-FAIL {msg}")
    sys.exit(1)


def read_result(bench_log):
    result = None
    summary = None
    with open(bench_log) as f:
        for line in f:
            if line.startswith("RESULT "):
                result = line
            elif line.startswith("PIPEVIEW file="):
                summary = line
    if result is None:
        fail(f"{bench_log}: no RESULT line")
    if summary is None:
        fail(f"{bench_log}: no PIPEVIEW summary line")
    m = re.search(r" cycles=(\d+) instret=(\d+)", result)
    if not m:
        fail(f"{bench_log}: RESULT line without cycles and instret")
    anomalies = re.search(r" anomalies=(\d+)", summary)
    if not anomalies:
        fail(f"{bench_log}: PIPEVIEW summary without anomalies")
    return int(m.group(1)), int(m.group(2)), int(anomalies.group(1))


def read_commit_pcs(commit_log):
    pcs = []
    with open(commit_log) as f:
        for line in f:
            m = re.match(r"core\s+0: \d+ 0x([0-9a-f]+) ", line)
            if not m:
                fail(f"{commit_log}: unparsed line: {line.strip()}")
            pcs.append(int(m.group(1), 16))
    return pcs


def main():
    try:
        check()
    except OSError as e:
        fail(f"cannot read {e.filename}: {e.strerror}")


def check():
    args = [a for a in sys.argv[1:] if not a.startswith("--")]
    opts = {a for a in sys.argv[1:] if a.startswith("--")}
    if len(args) != 1 or not opts <= {"--pairs", "--flushes"}:
        fail("usage: pipeview_check.py <run dir> [--pairs] [--flushes]")
    run = args[0]
    mcycle, instret, anomalies = read_result(f"{run}/bench.log")
    commit_pcs = read_commit_pcs(f"{run}/commit.log")

    live = {}  # id -> {"seq", "pc", "rank", "stages", "label"}
    labels = {}
    deps = []
    retired = []
    flushed = 0
    cycle = None
    with open(f"{run}/pipeview.log") as f:
        header = f.readline().rstrip("\n")
        if header != "Kanata\t0004":
            fail(f"header {header!r}")
        for n, raw in enumerate(f, start=2):
            col = raw.rstrip("\n").split("\t")
            cmd = col[0]
            where = f"line {n}"
            try:
                if cmd == "C=":
                    if cycle is not None:
                        fail(f"{where}: second C= command")
                    cycle = int(col[1])
                    continue
                if cycle is None:
                    fail(f"{where}: command before C=")
                if cmd == "C":
                    step = int(col[1])
                    if step <= 0:
                        fail(f"{where}: cycle step {step}")
                    cycle += step
                elif cmd == "I":
                    iid = int(col[1])
                    if iid in live or iid in labels:
                        fail(f"{where}: instruction {iid} started twice")
                    live[iid] = {"seq": int(col[2]), "rank": -1, "stages": [], "cm": None}
                    labels[iid] = ""
                elif cmd == "L":
                    iid = int(col[1])
                    if iid not in live:
                        fail(f"{where}: label of an instruction not in flight")
                    if col[2] == "0":
                        if not labels[iid]:
                            live[iid]["pc"] = int(col[3].split(":")[0], 16)
                        labels[iid] += col[3]
                elif cmd == "S":
                    iid, name = int(col[1]), col[3]
                    if iid not in live:
                        fail(f"{where}: stage of an instruction not in flight")
                    if name not in ORDER:
                        fail(f"{where}: unknown stage {name}")
                    rec = live[iid]
                    rank = ORDER[name]
                    replay = name in ("Is", "X") and rec["rank"] in (ORDER["Is"], ORDER["X"])
                    if rank <= rec["rank"] and not replay:
                        fail(f"{where}: stage {name} after {rec['stages'][-1]} (id {iid})")
                    rec["rank"] = max(rank, rec["rank"]) if replay else rank
                    rec["stages"].append(name)
                    if name == "Cm":
                        rec["cm"] = cycle
                elif cmd == "W":
                    consumer, producer = int(col[1]), int(col[2])
                    if consumer not in live or producer not in live:
                        fail(f"{where}: dependency of an instruction not in flight")
                    deps.append((consumer, producer))
                elif cmd == "R":
                    iid, kind = int(col[1]), col[3]
                    if iid not in live:
                        fail(f"{where}: end of an instruction not in flight")
                    rec = live.pop(iid)
                    if kind == "0":
                        if rec["cm"] is None:
                            fail(f"{where}: instruction {iid} retired without Cm")
                        if retired and rec["seq"] <= retired[-1][0]:
                            fail(f"{where}: retirement out of fetch order (id {iid})")
                        retired.append((rec["seq"], rec["pc"], rec["cm"]))
                    elif kind == "1":
                        if rec["cm"] is not None:
                            fail(f"{where}: instruction {iid} flushed after Cm")
                        flushed += 1
                    else:
                        fail(f"{where}: end type {kind}")
                else:
                    fail(f"{where}: unknown command {cmd!r}")
            except (IndexError, ValueError, KeyError):
                fail(f"{where}: unparsed line {raw.strip()!r}")
    if live:
        fail(f"{len(live)} instructions without an end, e.g. id {next(iter(live))}")
    if anomalies:
        fail(f"the monitor reported {anomalies} anomalies (see bench.log)")
    # The log's cycles are counted from the hart's reset, as mcycle is. The bench reads both
    # counters between clock edges after the run's last edge, so instret counts the
    # retirements the log shows in the cycles up to the mcycle value it read.
    counted = sum(1 for _, _, cm in retired if cm <= mcycle)
    if counted != instret:
        fail(f"{counted} retired in the log by cycle {mcycle}, instret {instret}")
    # The commit log ends with the store to tohost; the bench stops a few cycles later, so
    # the retirements of those cycles are counted by instret but not logged.
    pcs = [pc for _, pc, _ in retired]
    after = len(pcs) - len(commit_pcs)
    if pcs[:len(commit_pcs)] != commit_pcs or not 0 <= after <= MAX_AFTER_TOHOST:
        first = next((i for i, (a, b) in enumerate(zip(pcs, commit_pcs)) if a != b),
                     min(len(pcs), len(commit_pcs)))
        fail(f"retired pcs differ from the commit log at retirement {first} "
             f"({len(pcs)} retired, {len(commit_pcs)} commit-log lines)")
    for consumer, producer in deps:
        if "pair head" not in labels[producer] or "pair tail" not in labels[consumer]:
            fail(f"dependency {producer} -> {consumer} is not a pair head to its tail")
    heads = sum("pair head" in t for t in labels.values())
    tails = sum("pair tail" in t for t in labels.values())
    if heads != tails or heads != len(deps):
        fail(f"{heads} pair heads, {tails} pair tails, {len(deps)} dependencies")
    if "--pairs" in opts and heads == 0:
        fail("no pair in the log with grouping on")
    if "--flushes" in opts and flushed == 0:
        fail("no flushed instruction in a program with mispredicts")
    print(f"PIPEVIEW-PASS {run}: {len(labels)} instructions, {len(retired)} retired "
          f"(instret by cycle {mcycle}, {after} after tohost), {flushed} flushed, {heads} pairs, last cycle {cycle}")


if __name__ == "__main__":
    main()
