#!/usr/bin/env python3
"""Coverage report of `make coverage` (dv/coverage/unit.mk; doc/test_plan.rst, Coverage).

Reads the coverage data that verilator_coverage merged from every test's runs and reports, per
unit (rtl/<unit>/) and in total, the RTL lines and branches hit, and every bin of the benches'
covergroups; checks them against the requirements' thresholds. The counts are Verilator's; this
script only selects the points of rtl/, applies dv/coverage/exclusions and sums.
  line    a source line of rtl/ that a line or branch point lists (its S field: the statements
          of the block or arm it counts); hit when such a point was hit in any run
  branch  a point of an arm of an if, case or ?: (comment if, else, elsif, case, cond_then,
          cond_else, whether Verilator files it as line or branch); hit when its count > 0
Points are merged over instances, parameter sets and benches by file, line, column and kind.
Exit 0 when every figure meets its threshold or its miss is named in the Sign-off steps not run
section of doc/known_issues.rst, the tests passed, every test that runs a model left data and
every exclusion has a reason and matches something, and every line rule's anchors (the text of
its first and last line) still match the source; 1 otherwise. --rules-only checks the
exclusions against the sources alone, without data.
"""
import argparse
import fnmatch
import glob
import os
import re
import sys
from collections import defaultdict

LINE_THRESHOLD = 90.0
BRANCH_THRESHOLD = 90.0
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
MISS_NAMES = {"lines": "coverage_lines", "branches": "coverage_branches",
              "bins": "coverage_cover_points"}


def read_points(path):
    """Yield (fields, count) of each record of a Verilator coverage data file."""
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            if not text.startswith("C '"):
                continue
            key, _, count = text.rstrip("\n").rpartition("' ")
            fields = {}
            for item in key[3:].split("\x01"):
                name, _, value = item.partition("\x02")
                if name:
                    fields[name] = value
            yield fields, int(count)


def line_list(spec):
    """Lines of an S field ("12", "12-14", "117,119,126-131")."""
    lines = []
    for part in filter(None, spec.split(",")):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


class Exclusions:
    """dv/coverage/exclusions: `<file glob> <line | first-last | * | /regex/> <reason>` for RTL
    points, `bin <regex> <reason>` for covergroup bins (regex on group.coverpoint.bin). A line
    or range rule is followed by indented anchors `<line>: <text>`, the text of its first and
    last line, compared blanks aside with every file that the glob names."""

    def __init__(self, path):
        self.rules = []
        self.errors = []
        self.sources = {}
        rule = None
        with open(path, encoding="utf-8") as rules:
            for number, raw in enumerate(rules, 1):
                text = raw.strip()
                if not text:
                    continue
                if raw[0].isspace():
                    anchor = re.fullmatch(r"(\d+):\s+(\S.*)", text)
                    if anchor and rule and "range" in rule:
                        rule["anchors"][int(anchor[1])] = " ".join(anchor[2].split())
                    else:
                        self.errors.append(f"exclusions:{number}: an indented line is the "
                                           f"`<line>: <text>` anchor of a line rule")
                    continue
                rule = None
                if text.startswith("#"):
                    continue
                match = re.match(r"(\S+)\s+(/(?:[^/\\]|\\.)+/|\S+)\s+(.*)$", text)
                if not match or len(match.group(3).split()) < 4:
                    self.errors.append(f"exclusions:{number}: no reason of four words or more")
                    continue
                where, what, reason = match.groups()
                rule = {"number": number, "where": where, "what": what, "reason": reason,
                        "used": 0, "anchors": {}}
                if where == "bin":
                    rule["regex"] = re.compile(what.strip("/"))
                elif what.startswith("/"):
                    rule["text"] = re.compile(what[1:-1])
                elif what != "*":
                    first, _, last = what.partition("-")
                    if not (first.isdigit() and (not last or last.isdigit())):
                        self.errors.append(f"exclusions:{number}: bad line range {what}")
                        continue
                    rule["range"] = (int(first), int(last or first))
                self.rules.append(rule)
        for rule in self.rules:
            if rule["where"] != "bin":
                self.check_sources(rule)

    def check_sources(self, rule):
        """An RTL rule names files that exist; a line rule's first and last line hold the text
        of its anchors."""
        name = f"exclusions:{rule['number']}"
        paths = sorted(glob.glob(rule["where"]))
        if not paths:
            self.errors.append(f"{name}: no file {rule['where']}")
        if "range" not in rule:
            return
        if set(rule["anchors"]) != set(rule["range"]):
            self.errors.append(f"{name}: needs anchors `<line>: <text>` for its first and "
                               f"last line ({rule['what']}) and no other")
            return
        for path in paths:
            text = [" ".join(x.split()) for x in self.source(path)]
            for line, want in sorted(rule["anchors"].items()):
                have = text[line - 1] if line <= len(text) else "(past the end of the file)"
                if have != want:
                    now = ", ".join(str(i) for i, x in enumerate(text, 1) if x == want)
                    self.errors.append(f"{name}: {path}:{line} now reads \"{have}\", not "
                                       f"\"{want}\" (" + (f"that text is at line {now}" if now
                                       else "that text is no longer in the file") + ")")

    def source(self, path):
        if path not in self.sources:
            try:
                with open(path, encoding="utf-8", errors="replace") as src:
                    self.sources[path] = src.read().split("\n")
            except OSError:
                self.sources[path] = []
        return self.sources[path]

    def line_rule(self, path, line):
        """The first rule that excludes a line of an RTL file, or None."""
        for rule in self.rules:
            if rule["where"] == "bin" or not fnmatch.fnmatch(path, rule["where"]):
                continue
            if "range" in rule and not rule["range"][0] <= line <= rule["range"][1]:
                continue
            if "text" in rule:
                text = self.source(path)
                if line > len(text) or not rule["text"].search(text[line - 1]):
                    continue
            return rule
        return None

    def bin_rule(self, name):
        for rule in self.rules:
            if rule["where"] == "bin" and rule["regex"].search(name):
                return rule
        return None


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "(rtl)"


def pct(hit, total):
    return 100.0 * hit / total if total else 100.0


def signoff_text(path):
    """The Sign-off steps not run section of doc/known_issues.rst."""
    with open(path, encoding="utf-8") as doc:
        lines = doc.read().split("\n")
    out, inside = [], False
    for i, text in enumerate(lines):
        underline = i + 1 < len(lines) and re.fullmatch(r"-{3,}", lines[i + 1] or "")
        if underline:
            inside = text.strip() == "Sign-off steps not run"
            continue
        if inside:
            out.append(text)
    return "\n".join(out)


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    full = "--rules-only" not in sys.argv
    ap.add_argument("--rules-only", action="store_true", help="check the exclusions only")
    ap.add_argument("--data", required=full)
    ap.add_argument("--data-list", required=full)
    ap.add_argument("--exclusions", required=True)
    ap.add_argument("--known-issues", required=full)
    ap.add_argument("--tests", required=full, help="file: the tests of the run")
    ap.add_argument("--all-tests", required=full, help="the tests of make test")
    ap.add_argument("--no-sim", default="")
    ap.add_argument("--xfail", default="")
    ap.add_argument("--test-rc", required=full)
    ap.add_argument("--report", required=full)
    args = ap.parse_args()

    failures = []
    excl = Exclusions(args.exclusions)
    failures += excl.errors
    if args.rules_only:
        for f in failures:
            print("FAIL coverage: " + f)
        print(f"{'FAIL' if failures else 'PASS'} coverage exclusions: {len(excl.rules)} rules, "
              f"{sum('range' in r for r in excl.rules)} of them line rules with anchors")
        return 1 if failures else 0

    # Tests: make test's verdict, and data from every test that runs a model.
    with open(args.test_rc, encoding="utf-8") as f:
        if f.read().strip() != "0":
            failures.append("make test failed (a FAIL line above; log in the build folder)")
    with open(args.tests, encoding="utf-8") as f:
        tests = f.read().split()
    partial = set(tests) != set(args.all_tests.split())
    with open(args.data_list, encoding="utf-8") as f:
        files = [os.path.normpath(x) for x in f.read().split()]
    names = {os.path.basename(x).split(".")[0] for x in files}
    runs = {os.path.basename(os.path.dirname(x)) for x in files if x.endswith("/coverage.dat")}
    no_data = []
    for t in tests:
        if t in args.no_sim.split():
            continue
        if "test_" + t not in names and not (t.startswith("top_") and t[4:] in runs):
            if t in args.xfail.split():
                no_data.append(t)
            else:
                failures.append(f"no coverage data from test {t}")

    # RTL points: lines (by S field) and arms, merged over variants and benches.
    line_hits = defaultdict(int)        # (file, line) -> count
    arm_hits = defaultdict(int)         # (file, line, column, comment) -> count
    bins = defaultdict(int)             # group.coverpoint.bin -> count
    for fields, count in read_points(args.data):
        kind = fields.get("t", "")
        if kind == "covergroup":
            name = fields.get("h", "?").replace("__vlAnonCG_", "")
            bins[name] += count
            continue
        path = os.path.relpath(fields.get("f", "")) if fields.get("f", "").startswith("/") \
            else os.path.normpath(fields.get("f", ""))
        if kind not in ("line", "branch") or not path.startswith("rtl/"):
            continue
        for line in line_list(fields.get("S", "")):
            line_hits[(path, line)] += count
        if fields.get("o") in ARMS:
            arm = (path, int(fields.get("l", 0)), int(fields.get("n", 0)), fields["o"])
            arm_hits[arm] += count

    units = defaultdict(lambda: [0, 0, 0, 0, 0, 0])   # lines hit, total, excl; arms likewise
    missed_lines = defaultdict(list)
    missed_arms = []
    for (path, line), count in line_hits.items():
        u = units[unit_of(path)]
        rule = excl.line_rule(path, line)
        if rule:
            rule["used"] += 1
            u[2] += 1
            continue
        u[1] += 1
        if count:
            u[0] += 1
        else:
            missed_lines[path].append(line)
    for (path, line, column, comment), count in arm_hits.items():
        u = units[unit_of(path)]
        rule = excl.line_rule(path, line)
        if rule:
            rule["used"] += 1
            u[5] += 1
            continue
        u[4] += 1
        if count:
            u[3] += 1
        else:
            missed_arms.append((path, line, column, comment))

    bin_rows = []
    for name in sorted(bins):
        rule = excl.bin_rule(name)
        if rule:
            rule["used"] += 1
        bin_rows.append((name, bins[name], rule))
    for rule in excl.rules:
        if not rule["used"]:
            failures.append(f"exclusions:{rule['number']}: matches nothing ({rule['where']} "
                            f"{rule['what']})")
    if not line_hits:
        failures.append("no RTL line or branch point in the data")
    if not bins:
        failures.append("no covergroup bin in the data")

    total = [sum(u[i] for u in units.values()) for i in range(6)]
    bins_total = [r for r in bin_rows if not r[2]]
    bins_hit = [r for r in bins_total if r[1] > 0]
    figures = [
        ("lines", pct(total[0], total[1]), LINE_THRESHOLD, f"{total[0]}/{total[1]}"),
        ("branches", pct(total[3], total[4]), BRANCH_THRESHOLD, f"{total[3]}/{total[4]}"),
        ("bins", pct(len(bins_hit), len(bins_total)), 100.0,
         f"{len(bins_hit)}/{len(bins_total)}"),
    ]

    out = []
    def row(name, u):
        return (f"{name:<14}{u[0]:>7} /{u[1]:>6} {pct(u[0], u[1]):6.1f} %{u[2]:>6}"
                f"{u[3]:>8} /{u[4]:>6} {pct(u[3], u[4]):6.1f} %{u[5]:>6}")
    out.append(f"{'unit':<14}{'lines hit':>14} {'':>8}{'excl':>6}{'branches hit':>15} {'':>8}"
               f"{'excl':>6}")
    for name in sorted(units):
        out.append(row(name, units[name]))
    out.append(row("total", total))
    out.append(f"covergroup bins: {len(bins_hit)} of {len(bins_total)} hit "
               f"({len(bin_rows) - len(bins_total)} excluded)")
    signoff = signoff_text(args.known_issues)
    verdict = []
    for key, value, threshold, count in figures:
        if value >= threshold:
            verdict.append(f"MET     {key}: {value:.1f} % ({count}) >= {threshold:.0f} %")
        elif re.search(r"\b" + MISS_NAMES[key] + r"\b", signoff):
            verdict.append(f"MISSED  {key}: {value:.1f} % ({count}) < {threshold:.0f} % "
                           f"(listed in doc/known_issues.rst as {MISS_NAMES[key]})")
        else:
            verdict.append(f"MISSED  {key}: {value:.1f} % ({count}) < {threshold:.0f} %, "
                           f"not listed as {MISS_NAMES[key]} in doc/known_issues.rst, "
                           f"Sign-off steps not run")
            failures.append(f"{key} missed and not listed")
    if partial:
        failures.append(f"{len(tests)} of the {len(args.all_tests.split())} tests of make test "
                        f"run (TESTS=...): a subset cannot sign off")
    out += verdict
    if no_data:
        out.append("no data from the expected failures (a failing run writes none): "
                   + " ".join(no_data))

    detail = [""]
    detail.append("Covergroup bins (count; x = missed; e = excluded, with the rule):")
    for name, count, rule in bin_rows:
        mark = "e" if rule else ("x" if count == 0 else " ")
        why = f"  [exclusions:{rule['number']}]" if rule else ""
        detail.append(f"  {mark} {count:>9} {name}{why}")
    detail.append("")
    detail.append("Exclusions used (rule: lines and arms matched):")
    for rule in excl.rules:
        detail.append(f"  {rule['number']:>3}: {rule['used']:>5}  {rule['where']} {rule['what']}")
    detail.append("")
    detail.append("Missed lines per file (count, lines):")
    for path in sorted(missed_lines, key=lambda p: -len(missed_lines[p])):
        lines = sorted(missed_lines[path])
        detail.append(f"  {len(lines):>5} {path}: {','.join(str(x) for x in lines)}")
    detail.append("")
    detail.append("Missed branches (file:line:column arm):")
    for path, line, column, comment in sorted(missed_arms):
        detail.append(f"  {path}:{line}:{column} {comment}")

    print("\n".join(out))
    for f in failures:
        print("FAIL coverage: " + f)
    status = "FAIL" if failures else "PASS"
    print(f"{status} coverage (report: {args.report})")
    with open(args.report, "w", encoding="utf-8") as rep:
        rep.write("\n".join(out + [f"FAIL coverage: {f}" for f in failures] + [status]
                            + detail) + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
