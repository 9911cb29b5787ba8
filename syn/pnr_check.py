"""Check of make pnr-<unit>: reads the flow's reports of one routed unit and fails on a missing
or unparsed figure, negative setup or hold slack at a corner, an unrouted net or a router DRC
violation. Usage: pnr_check.py <unit> <flow work folder> <run time s>. Prints one line and
writes it to <work folder>/summary.txt."""
import json
import os
import sys

unit, work, seconds = sys.argv[1], sys.argv[2], float(sys.argv[3])
base = os.path.join("asap7", unit, "base")
try:
    route = json.load(open(os.path.join(work, "logs", base, "5_2_route.json")))
    final = json.load(open(os.path.join(work, "logs", base, "6_report.json")))
    rows = [r.split() for r in open(os.path.join(work, "reports", base, "6_pnr_check.rpt"))]
    slack = {(r[0], r[1]): float(r[2]) for r in rows if r[0] in ("setup", "hold")}
    unrouted = int(next(r[1] for r in rows if r[0] == "unrouted"))
    corners = sorted({c for _, c in slack}, reverse=True)
    if len(corners) != 2 or len(slack) != 4:
        raise ValueError("expected setup and hold at two corners: %s" % sorted(slack))
    drc = int(route["detailedroute__route__drc_errors"])
    cells = int(final["finish__design__instance__count__stdcell"])
    macros = int(final["finish__design__instance__count__macros"])
    area = float(final["finish__design__instance__area"])
    util = 100 * float(final["finish__design__instance__utilization"])
except (OSError, KeyError, ValueError, IndexError, StopIteration) as err:
    sys.exit("pnr %s: FAIL: report missing or unparsed: %r" % (unit, err))
ok = min(slack.values()) >= 0 and drc == 0 and unrouted == 0
timing = ", ".join("%s setup %+.1f hold %+.1f ps" % (c, slack["setup", c], slack["hold", c])
                   for c in corners)
line = "pnr %s: %d cells, %d macros, %.1f um2, utilization %.1f %%, %s, unrouted nets %d, " \
       "DRC violations %d, %.0f min %s" % (unit, cells, macros, area, util, timing, unrouted,
                                           drc, seconds / 60, "OK" if ok else "FAIL")
print(line)
open(os.path.join(work, "summary.txt"), "w").write(line + "\n")
sys.exit(0 if ok else 1)
