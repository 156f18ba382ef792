"""Check the timing report of `make synth` (syn/sta.tcl): every section is present, every line
of it parses, and the figures that must exist do; every clock crossing ends at a synchronizer
or starts at an asynchronous FIFO's storage and is timed against the SDC's max delay; every
AXI output starts at a register of the system clock; each reset input reaches a reset
synchronizer, and every endpoint it reaches is timed but the synchronizers' asynchronous
pins (the SDC's exception). Prints a summary and one plain line saying whether the clocks
are met; exits non-zero on any missing section, unparsed line, missing figure,
unsynchronized crossing, AXI output not from a system-clock register or reset input whose
timed endpoints differ from those. Negative slack is printed in that line, and is a failure
of the design, not of this check."""
import re
import sys

NUM = r'(-?[0-9]+(?:\.[0-9]+)?)'
PATTERNS = {
    'slack': re.compile(r'^(WC|BC)\s+(max|min)\s+(\S+)\s+wns\s+' + NUM + r' ps\s+tns\s+' + NUM +
                        r' ps\s+endpoints (\d+)$'),
    'worst paths': re.compile(r'^(WC|BC)\s+(\d+) slack\s+' + NUM + r' ps\s+group (\S+)\s+(\S+) '
                              r'-> (\S+)\s+levels (\d+)\s+start (\S+)\s+end (\S+)$'),
    'port paths': re.compile(r'^(WC|BC)\s+(max|min)\s+(in|out)\s+(\S+)\s+wns\s+' + NUM +
                            r' ps\s+tns\s+' + NUM + r' ps\s+endpoints (\d+)$'),
    'reset inputs': re.compile(r'^reset (\S+)\s+sync_pins (\d+)\s+other_endpoints (\d+)\s+'
                              r'timed_setup (\d+)\s+timed_hold (\d+)\s+synchronizers (\S+)$'),
    'register paths': re.compile(r'^(WC|BC)\s+(\d+) slack\s+' + NUM + r' ps\s+group (\S+)\s+(\S+) '
                                 r'-> (\S+)\s+levels (\d+)\s+start (\S+)\s+end (\S+)$'),
    'unit pairs': re.compile(r'^(WC)\s+(\d+) slack\s+' + NUM + r' ps\s+group (\S+)\s+(\S+) '
                             r'-> (\S+)\s+levels (\d+)\s+start (\S+)\s+end (\S+)  failing (\d+)$'),
    'clock crossings': re.compile(r'^(WC|BC)\s+(?:(\S+) -> (\S+)\s+timed (\d+)\s+sync (\d+)\s+'
                                  r'fifo (\d+)\s+other (\d+)(?:\s+groups (\S+)\s+worst ' + NUM +
                                  r' ps\s+endpoint (\S+))?|unsynchronized (\S+) -> (\S+)\s+'
                                  r'start (\S+)\s+end (\S+))$'),
    'axi outputs': re.compile(r'^port (axi_\S+)\s+paths (\d+)\s+not_from_sys_reg (\d+)\s+'
                              r'levels (\d+)$'),
    'units': re.compile(r'^(unit|total) (\S+)\s+area\s+' + NUM + r' um2\s+cells\s+(\d+)\s+'
                        r'flops\s+(\d+)\s+macros\s+(\d+)$'),
    'macros': re.compile(r'^macro(?:s total (\d+)| (\S+) (\S+):(\S+))$'),
    'blocks': re.compile(r'^block (\S+)\s+area\s+' + NUM + r' um2\s+cells\s+(\d+)\s+flops\s+(\d+)$'),
}
CORNERS = ('WC', 'BC')
CLOCKS = ('core_clk', 'sys_clk')
CROSSINGS = (('core_clk', 'sys_clk'), ('sys_clk', 'core_clk'), ('core_clk', 'jtag_tck'),
             ('jtag_tck', 'core_clk'))
# Port groups by clock (the JTAG transport is built: DmiPort = 0), and the reset inputs.
PORT_CLOCKS = ('core_clk', 'sys_clk', 'jtag_tck')
RESETS = ('rst_i', 'sys_rst_i', 'jtag_trst_ni')
PERIODS = {'core_clk': 2500, 'sys_clk': 4000, 'jtag_tck': 20000}


def parse(path):
    sections = {}
    current = None
    errors = []
    with open(path) as rpt:
        for num, line in enumerate(rpt, 1):
            line = line.rstrip('\n')
            head = re.match(r'^== (?:section: (.+)|end)$', line)
            if head:
                current = head.group(1)
                if current is not None:
                    if current not in PATTERNS:
                        errors.append('line %d: unknown section %s' % (num, current))
                    sections[current] = []
                else:
                    sections['end'] = []
                continue
            if current is None or not line.strip():
                continue
            match = PATTERNS.get(current, re.compile('$^')).match(line)
            if not match:
                errors.append('line %d: not parsed in section %s: %s' % (num, current, line))
            else:
                sections[current].append(match.groups())
    return sections, errors


def check(sections, errors):
    for name in list(PATTERNS) + ['end']:
        if name not in sections:
            errors.append('section missing: %s' % name)
    if errors:
        return
    slack = {(c, d, g): (float(w), float(t), int(n)) for c, d, g, w, t, n in sections['slack']}
    for corner in CORNERS:
        for delay in ('max', 'min'):
            for clock in CLOCKS:
                if (corner, delay, clock) not in slack:
                    errors.append('no %s slack for %s at %s' % (delay, clock, corner))
    ports = {(c, d, io, g) for c, d, io, g, _, _, _ in sections['port paths']}
    for corner in CORNERS:
        for delay in ('max', 'min'):
            for io in ('in', 'out'):
                for clock in PORT_CLOCKS:
                    if (corner, delay, io, clock) not in ports:
                        errors.append('port paths: no %s %s paths of %s at %s' %
                                      (delay, io, clock, corner))
    resets = {r[0]: r for r in sections['reset inputs']}
    for name in RESETS:
        if name not in resets:
            errors.append('reset inputs: no line for %s' % name)
            continue
        _, sync, other, timed, _, syncs = resets[name]
        if int(sync) == 0 or syncs == 'none':
            errors.append('reset inputs: %s reaches no reset synchronizer' % name)
        if int(timed) != int(other):
            errors.append('reset inputs: %s has %s endpoints timed, %s expected (every endpoint '
                          'but its synchronizers\' asynchronous pins)' % (name, timed, other))
    for corner in CORNERS:
        for name in ('worst paths', 'register paths'):
            if not any(p[0] == corner for p in sections[name]):
                errors.append('no %s at %s' % (name, corner))
    pairs = set()
    for row in sections['clock crossings']:
        corner = row[0]
        if row[1] is None:
            errors.append('%s: unsynchronized crossing %s -> %s from %s to %s' %
                          ((corner,) + row[10:]))
            continue
        src, dst, timed, sync, fifo, other, groups = row[1:8]
        pairs.add((corner, src, dst))
        if int(other) > 0:
            errors.append('%s: %s paths %s -> %s end at no synchronizer and start at no FIFO '
                          'storage' % (corner, other, src, dst))
        if int(sync) + int(fifo) > 0 and (groups or '').split(',') != ['path_delay']:
            errors.append('%s: crossing %s -> %s not timed against the max delay (groups %s)' %
                          (corner, src, dst, groups))
    for corner in CORNERS:
        for src, dst in CROSSINGS:
            if (corner, src, dst) not in pairs:
                errors.append('clock crossings: no %s -> %s at %s' % (src, dst, corner))
    for src, dst in (('core_clk', 'sys_clk'), ('sys_clk', 'core_clk')):
        for row in sections['clock crossings']:
            if row[1] == src and row[2] == dst and int(row[3]) == 0:
                errors.append('%s: no path timed %s -> %s (the bus interface crosses there)' %
                              (row[0], src, dst))
    if len(sections['axi outputs']) < 10:
        errors.append('axi outputs: fewer than ten AXI output ports')
    for port, _, bad, _ in sections['axi outputs']:
        if int(bad) > 0:
            errors.append('axi outputs: %s has %s paths not from a system-clock register' %
                          (port, bad))
    if not any(r[0] == 'total' for r in sections['units']):
        errors.append('units: no total line')
    if len([r for r in sections['units'] if r[0] == 'unit']) < 2:
        errors.append('units: fewer than two units')
    totals = [r for r in sections['macros'] if r[0] is not None]
    if len(totals) != 1:
        errors.append('macros: no total line')
    if errors:
        return
    print('make synth timing summary (ps):')
    for (corner, delay, group), (wns, tns, count) in sorted(slack.items()):
        print('  %-3s %-4s %-12s WNS %10.1f  TNS %14.1f  endpoints %d' %
              (corner, 'setup' if delay == 'max' else 'hold', group, wns, tns, count))
    for corner, delay, io, group, wns, tns, count in sections['port paths']:
        print('  %-3s %-4s %-3s ports %-8s WNS %10.1f  TNS %14.1f  endpoints %s' %
              (corner, 'setup' if delay == 'max' else 'hold', io, group, float(wns), float(tns),
               count))
    for name, sync, other, timed, _, syncs in sections['reset inputs']:
        print('  %s: %s synchronizer pins (%s), %s other endpoints, %s timed' %
              (name, sync, syncs, other, timed))
    for r in sections['units']:
        if r[0] == 'total':
            print('  total area %s um2, cells %s, flops %s, macros %s' % r[2:])


def verdict(sections, config):
    """One plain line: whether every clock (and the crossings' max delay) is met, setup and
    hold, at every corner."""
    worst = {}
    for corner, delay, group, wns, _, _ in sections['slack']:
        key = (group, delay)
        if key not in worst or float(wns) < worst[key][0]:
            worst[key] = (float(wns), corner)
    parts = []
    met = True
    for group in ('core_clk', 'sys_clk', 'jtag_tck', 'path_delay'):
        fails = ['%s WNS %.1f ps at %s' % ('setup' if d == 'max' else 'hold', worst[(group, d)][0],
                                           worst[(group, d)][1])
                 for d in ('max', 'min') if (group, d) in worst and worst[(group, d)][0] < 0]
        if not any(g == group for g, _ in worst):
            continue
        name = ('clock crossings' if group == 'path_delay' else
                '%s (%d ps)' % (group, PERIODS.get(group, 0)))
        if fails:
            met = False
            parts.append('%s NOT met: %s' % (name, ', '.join(fails)))
        else:
            parts.append('%s met' % name)
    print('make synth %s: %s; %s' % (config, 'timing MET' if met else 'timing NOT MET',
                                     '; '.join(parts)))


def main():
    if len(sys.argv) not in (2, 3):
        sys.exit('usage: check_reports.py wh_sta.rpt [configuration]')
    config = sys.argv[2] if len(sys.argv) == 3 else 'core'
    try:
        sections, errors = parse(sys.argv[1])
    except OSError as err:
        sys.exit('report missing: %s' % err)
    check(sections, errors)
    if 'slack' in sections:
        verdict(sections, config)
    for err in errors:
        print('check_reports: ' + err)
    sys.exit(1 if errors else 0)


if __name__ == '__main__':
    main()
