#!/usr/bin/env python3
"""Mutation sign-off: the candidate lines of the draw, and the runner of dv/mutants/mutants.tsv.

  mutants.py candidates          every candidate line of rtl/ as <file>:<line>, sorted
  mutants.py draw SEED K         the candidates shuffled by shuf with a fixed random source;
                                 the first K control and the first K datapath lines, in draw order
  mutants.py run TABLE BUILD J   apply each mutant to a copy of the tree, run its test, decide
  mutants.py check TABLE         every old text found exactly once in the tree
  mutants.py verilator ARGS...   Verilator for a mutant's build (the copy's VERILATOR): a
                                 --binary build in two steps that suit ccache; records the exit
                                 status, so that a build error is told from a failing run

The rule of the candidates and of the classes is in the header of dv/mutants/mutants.tsv.
"""
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

# the repeatable random source of the coreutils manual (a constant stream such as `yes` makes a
# periodic, clustered draw)
RANDOM_SOURCE = "openssl enc -aes-256-ctr -nosalt -pass pass:{seed} </dev/zero 2>/dev/null"
COPIED = ["rtl", "dv", "sw", "lint", "Makefile"]
EXCLUDED_DIRS = ["rtl/common/tech/"]
OPERATOR = re.compile(r"<=|>=|==|!=|&&|\|\||[=&|^~!+\-*/%?<>]")
CONDITION = re.compile(r"(^|\W)(if|case|casez|casex|for)\s*\(")
SKIPPED_STMT = re.compile(r"^\s*(localparam|parameter|typedef|import|export|genvar|function|task)\b")
MESSAGE = re.compile(r"\$(fatal|error|warning|info|display|finish|stop)\b")
RESET_TEST = re.compile(r"^\s*(end\s+else\s+)?if\s*\(\s*!\s*rst_n\w*\s*\)\s*begin\s*$")
ASSIGN = re.compile(r"^\s*(assign\s+)?([A-Za-z_]\w*(\s*\[[^\]]*\])*(\.\w+(\s*\[[^\]]*\])*)*)\s*"
                    r"(<=|=|\|=|&=|\^=|\+=|-=)(?!=)")
PORT = re.compile(r"^\s*\.()(\w+)\s*\(")  # a port connection: the port is the target
CASE_LABEL = re.compile(r"^\s*[\w']+(\s*,\s*[\w']+)*\s*:\s*(?![:=])")
# the last word of a target's name (before a _q, _d, _i, _o or _n suffix) that makes it control
CONTROL_WORDS = {"state", "st", "fsm", "valid", "vld", "ready", "rdy", "gnt", "grant", "req",
                 "ack", "en", "ena", "enable", "we", "sel", "select", "cnt", "count", "counter",
                 "ptr", "credit", "credits", "stall", "hold", "flush", "busy", "kill", "cancel",
                 "pend", "pending", "full", "empty", "done", "lock", "mode", "fire", "load",
                 "push", "pop", "take", "issue", "start", "clear", "clr"}
SUFFIXES = {"q", "d", "i", "o", "n", "ni", "no"}


def strip_code(line, in_comment):
    """The line without comments and string literals; whether a block comment is still open."""
    out = ""
    i = 0
    while i < len(line):
        if in_comment:
            end = line.find("*/", i)
            if end < 0:
                return out, True
            i = end + 2
            in_comment = False
        elif line.startswith("//", i):
            break
        elif line.startswith("/*", i):
            in_comment = True
            i += 2
        elif line[i] == '"':
            end = line.find('"', i + 1)
            i = len(line) if end < 0 else end + 1
            out += '""'
        else:
            out += line[i]
            i += 1
    return out, in_comment


def outside_brackets(code):
    out = ""
    depth = 0
    for ch in code:
        if ch == "[":
            depth += 1
        elif ch == "]":
            depth = max(0, depth - 1)
        elif depth == 0:
            out += ch
    return out


def file_lines(path):
    """(line number, code without comments, is candidate) for every line of a file."""
    with open(path, encoding="utf-8") as f:
        raw = f.read().split("\n")
    codes = []
    in_comment = False
    for line in raw:
        code, in_comment = strip_code(line, in_comment)
        codes.append(code)
    result = []
    synth_off = 0       # depth of `ifdef nesting inside an `ifndef SYNTHESIS region
    header_depth = None  # paren depth inside a module header
    skip_depth = None    # brace depth inside a skipped statement (parameter, typedef, ...)
    for n, code in enumerate(codes):
        s = code.strip()
        candidate = False
        if synth_off:
            if re.match(r"`(ifdef|ifndef)\b", s):
                synth_off += 1
            elif s.startswith("`endif"):
                synth_off -= 1
        elif re.match(r"`ifndef\s+SYNTHESIS\b", s):
            synth_off = 1
        elif header_depth is not None:
            header_depth += s.count("(") - s.count(")")
            if header_depth <= 0 and s.endswith(";"):
                header_depth = None
        elif re.match(r"(module|package|interface)\b", s):
            header_depth = s.count("(") - s.count(")")
            if s.endswith(";") and header_depth <= 0:
                header_depth = None
        elif skip_depth is not None or SKIPPED_STMT.match(code):
            skip_depth = (skip_depth or 0) + s.count("{") - s.count("}")
            if skip_depth <= 0 and s.endswith(";"):
                skip_depth = None
        elif not s or s.startswith("`") or re.match(r"(initial|final)\b", s):
            pass
        elif MESSAGE.search(s) or RESET_TEST.match(code) or re.search(r"\bunused\w*", s):
            pass
        else:
            bare = outside_brackets(s)
            if CONDITION.search(bare) or OPERATOR.search(bare):
                candidate = True
        result.append([n + 1, code, candidate])
    # an elaboration-time check: a generate if, over one or more lines, whose block is a message
    for n, code, _ in result:
        if not MESSAGE.search(code):
            continue
        k = n - 2
        while k >= 0 and not result[k][1].strip():
            k -= 1
        if k < 0 or not re.search(r"\bbegin\b(\s*:\s*\w+)?\s*$", result[k][1]):
            continue
        while k >= 0 and k >= n - 20:
            result[k][2] = False
            if CONDITION.search(result[k][1]):
                break
            k -= 1
    return [tuple(r) for r in result]


def rtl_files(root="."):
    files = []
    for d, _, names in os.walk(os.path.join(root, "rtl")):
        for name in names:
            path = os.path.relpath(os.path.join(d, name), root)
            if name.endswith(".sv") and not any(path.startswith(x) for x in EXCLUDED_DIRS):
                files.append(path)
    return sorted(files)


def candidates(root="."):
    out = []
    for path in rtl_files(root):
        for n, _, cand in file_lines(os.path.join(root, path)):
            if cand:
                out.append(f"{path}:{n}")
    return out


def target_word(lhs):
    last = re.sub(r"\[[^\]]*\]", "", lhs).split(".")[-1].strip()
    words = [w for w in last.lower().split("_") if w]
    while len(words) > 1 and words[-1] in SUFFIXES:
        words.pop()
    return words[-1] if words else ""


def classify(path, lineno, root="."):
    lines = file_lines(os.path.join(root, path))
    idx = lineno - 1
    # the start of the statement the line belongs to: back over lines that continue it
    start = idx
    while start > 0:
        prev = lines[start - 1][1].strip()
        if not prev or prev.endswith((";", "begin", "end")) or re.search(r"\bend\b", prev) \
                or re.match(r"(always\w*|assign)\b.*\bbegin\b", prev) or prev.endswith(":"):
            break
        if CONDITION.search(outside_brackets(prev)) and prev.endswith(")"):
            break
        start -= 1
    for i in ([idx] if idx == start else [idx, start]):
        code = lines[i][1]
        bare = outside_brackets(code)
        if CONDITION.search(bare):
            return "control"
        m = PORT.match(code) or ASSIGN.match(CASE_LABEL.sub("", code, count=1)) \
            or ASSIGN.match(code)
        if m:
            return "control" if target_word(m.group(2)) in CONTROL_WORDS else "datapath"
    return "datapath"


def draw(seed, k):
    cand = "\n".join(candidates()) + "\n"
    shuffled = subprocess.run(["bash", "-c", "shuf --random-source=<(" + RANDOM_SOURCE.format(seed=seed) + ")"],
                              input=cand, capture_output=True, text=True, check=True).stdout
    picked = {"control": [], "datapath": []}
    order = []
    for item in shuffled.split():
        path, n = item.rsplit(":", 1)
        cls = classify(path, int(n))
        if len(picked[cls]) < k:
            picked[cls].append(item)
            order.append((item, cls))
        if all(len(v) == k for v in picked.values()):
            break
    return order


# ------------------------------------------------------------------------------------------------
# Runner
# ------------------------------------------------------------------------------------------------

CRASH = re.compile(r"Segmentation fault|Bus error|Illegal instruction|Floating point exception|"
                   r"\bKilled\b|Error 13[2-9]\b|Error 1[45][0-9]\b")
# A failed check of a test bench's report (dl_tb_report.error: "[<time>] <name>: ERROR: ..."),
# which makes the run's verdict FAIL: the runner stops the test there.
FAILED_CHECK = re.compile(r"^\[\d+\] [^\n]*?: ERROR: [^\n]*\n", re.M)
KILL = re.compile(r"^(\[\d+\] )?(FAIL\b|.*: ERROR: |%Error: |%Fatal: |.*\bwatchdog: )", re.M)


def read_table(path):
    rows = []
    with open(path, encoding="utf-8") as f:
        lines = [l.rstrip("\n") for l in f if l.strip() and not l.startswith("#")]
    head = lines[0].split("\t")
    for line in lines[1:]:
        cols = line.split("\t")
        if len(cols) != len(head):
            raise SystemExit(f"mutants: table row has {len(cols)} columns, not {len(head)}: {line}")
        rows.append(dict(zip(head, cols)))
    return rows


def unescape(text):
    return text.replace("\\t", "\t").replace("\\n", "\n").replace("\\\\", "\\")


def apply(root, row):
    path = os.path.join(root, row["file"])
    with open(path, encoding="utf-8") as f:
        text = f.read()
    old, new = unescape(row["old"]), unescape(row["new"])
    count = text.count(old)
    if count != 1:
        return f"old text found {count} times in {row['file']}"
    with open(path, "w", encoding="utf-8") as f:
        f.write(text.replace(old, new))
    return None


def prepare(src, dst):
    if os.path.exists(dst):
        shutil.rmtree(dst)
    os.makedirs(dst)
    for item in COPIED:
        s = os.path.join(src, item)
        if os.path.isdir(s):
            shutil.copytree(s, os.path.join(dst, item), symlinks=True)
        else:
            shutil.copy2(s, os.path.join(dst, item))


def reads_file(build, path):
    """Whether a Verilator build under build read path (its __ver.d dependency lists)."""
    for d, _, names in os.walk(build):
        for name in names:
            if name.endswith("__ver.d"):
                with open(os.path.join(d, name), encoding="utf-8", errors="replace") as f:
                    if re.search(rf"(^|[\s/]){re.escape(path)}(\s|$)", f.read()):
                        return True
    return False


def run_counted(cmd, cwd, env, log, timeout, stop=None):
    """Runs cmd under timeout (which stops its whole process group), output to log: exit code,
    whether the wall-clock limit stopped it, the processor time of it and of everything it ran
    (wait4), and the first line of the log that matches stop (a regular expression), at which
    the command is stopped (None: it ran to its end)."""
    start = time.time()
    stopped = None
    with open(log, "w", encoding="utf-8") as out:
        proc = subprocess.Popen(["timeout", "-k", "10", str(timeout)] + cmd, cwd=cwd, stdout=out,
                                stderr=subprocess.STDOUT, env=env)
        with open(log, encoding="utf-8", errors="replace") as f:
            text = ""
            while True:
                pid, status, usage = os.wait4(proc.pid, 0 if stop is None else os.WNOHANG)
                if pid:
                    break
                time.sleep(0.5)
                text += f.read()
                m = stop.search(text) if stopped is None else None
                if m:
                    stopped = m.group(0).strip()
                    # timeout passes the signal on to the command's whole process group
                    os.kill(proc.pid, signal.SIGTERM)
    proc.returncode = os.waitstatus_to_exitcode(status)
    timed_out = proc.returncode in (124, 137) and time.time() - start >= timeout
    return proc.returncode, timed_out, usage.ru_utime + usage.ru_stime, stopped


def ccache_env(build):
    """Verilator's C++ compiles through ccache (OBJCACHE), one cache for every mutant: a mutant's
    bench recompiles only the files its mutation changed. Paths are taken relative to the
    mutants' folder, so that the copies of the tree share the cache entries."""
    base = os.path.abspath(build)
    return {"OBJCACHE": "ccache", "CCACHE_DIR": os.path.join(base, "ccache"),
            "CCACHE_BASEDIR": base, "CCACHE_NOHASHDIR": "1",
            "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,include_file_ctime"}


def run_one(row, src, build, timeout, progs, acct, shared=False):
    mid = row["id"]
    work = os.path.abspath(os.path.join(build, mid))
    tree = os.path.join(work, "tree")
    log = os.path.join(work, "test.log")
    start = time.time()
    prepare(src, tree)
    err = apply(tree, row)
    if err:
        return mid, "ERROR", f"not applied: {err}", 0.0
    obuild = os.path.join(work, "build")
    if os.path.exists(obuild):
        shutil.rmtree(obuild)
    if progs and row["test"].startswith("top_"):
        # the unmutated programs (ELF, images, Spike traces) do not depend on the RTL
        shutil.copytree(os.path.join(progs, "top"), os.path.join(obuild, "top"),
                        symlinks=True)
    status = os.path.join(work, "verilator.status")
    if os.path.exists(status):
        os.remove(status)
    env = dict(os.environ, MUTANT_STATUS=status, MUTANT_SHARED=str(int(shared)),
               **ccache_env(build))
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "VFLAGS", "VRUNFLAGS", "COVERAGE"):
        env.pop(name, None)
    # the snapshot's runner, as every other file of the run
    vl = f"{sys.executable} {os.path.join(src, 'dv', 'mutants', 'mutants.py')} verilator"
    # plain builds (no coverage counters): a mutant needs the test's verdict only
    # stdout line-buffered (stdbuf), so that a failed check reaches the log when it is printed
    cmd = ["stdbuf", "-oL", "make", "--no-print-directory", "-C", tree, f"BUILD={obuild}",
           f"VERILATOR={vl}", "COVERAGE=0", f"test_{row['test']}"]
    rc, timed_out, used, stopped = run_counted(cmd, None, env, log, timeout, FAILED_CHECK)
    acct["cpu"] += used
    with open(log, encoding="utf-8", errors="replace") as f:
        text = f.read()
    with open(status, encoding="utf-8") if os.path.exists(status) else open(os.devnull) as f:
        vl_status = [int(x) for x in f.read().split()]
    elapsed = time.time() - start
    if timed_out:
        return mid, "ERROR", f"wall-clock time-out after {timeout} s", elapsed
    if not vl_status:
        return mid, "ERROR", "no build ran (Verilator never called)", elapsed
    if any(vl_status):
        return mid, "ERROR", "build error", elapsed
    if not reads_file(obuild, row["file"]):
        return mid, "ERROR", f"no build of the test read {row['file']}", elapsed
    if stopped:
        return mid, "KILLED", f"stopped at a failed check: {stopped}"[:100], elapsed
    if CRASH.search(text):
        return mid, "ERROR", "the run crashed", elapsed
    passed = re.search(r"^PASS\b", text, re.M) is not None
    if rc == 0 and passed:
        if row.get("proof", "-") not in ("", "-"):
            return (mid,) + prove(row, src, work, timeout, acct) + (time.time() - start,)
        return mid, "SURVIVED", "test passed", elapsed
    if rc != 0:
        m = KILL.search(text)
        if m:
            return mid, "KILLED", text[m.start():text.find("\n", m.start())][:100], elapsed
        return mid, "ERROR", "the run failed without a check's message", elapsed
    return mid, "ERROR", "the run ended without PASS or a failure", elapsed


def prove(row, src, work, timeout, acct):
    """The SymbiYosys miter of a surviving mutant against the unmutated module, from reset."""
    proof = os.path.join(work, "proof")
    if os.path.exists(proof):
        shutil.rmtree(proof)
    os.makedirs(proof)
    os.symlink(os.path.join(src, "rtl"), os.path.join(proof, "rtl"))
    name = os.path.splitext(os.path.basename(row["file"]))[0]
    with open(os.path.join(work, "tree", row["file"]), encoding="utf-8") as f:
        text = f.read()
    gate, count = re.subn(rf"^module {name}\b", f"module {name}_gate", text, flags=re.M)
    if count != 1:
        return "ERROR", f"proof: module {name} not found once in {row['file']}"
    with open(os.path.join(proof, "gate.sv"), "w", encoding="utf-8") as f:
        f.write(gate)
    base = os.path.join(src, "dv", "mutants", row["proof"])
    for ext in (".sby", ".sv"):
        shutil.copy2(base + ext, proof)
    rc, timed_out, used, _ = run_counted(["sby", "-f", row["proof"] + ".sby"], proof, None,
                                      os.path.join(work, "proof.log"), timeout)
    acct["cpu"] += used
    if timed_out:
        return "ERROR", "proof: wall-clock time-out"
    with open(os.path.join(work, "proof.log"), encoding="utf-8") as f:
        done = re.search(r"DONE \((\w+), rc=(\d+)\)", f.read())
    if rc == 0 and done and done.group(1) == "PASS":
        return "PROVED", f"test passed; proved equivalent ({row['proof']}.sby)"
    return "ERROR", f"test passed; proof {done.group(1) if done else 'did not finish'}"


def bench_of(src, test):
    """The simulator binary that test_<test> runs (its path in make -n's recipe under a
    placeholder build folder), or the test's name where the recipe names none."""
    dry = subprocess.run(["make", "-n", "--no-print-directory", "-C", src, "BUILD=/mutant-build",
                          f"test_{test}"], capture_output=True, text=True, check=False)
    m = re.search(r"(?:^|&&|\s)(/mutant-build/\S*/V\w+) +\+", dry.stdout, re.M)
    return m.group(1) if m else test


def build_programs(src, build, tests):
    """Builds the unmutated programs of the top-level tests once, in <build>/programs."""
    progs = os.path.abspath(os.path.join(build, "programs"))
    targets = []
    for test in sorted(set(tests)):
        dry = subprocess.run(["make", "-n", "--no-print-directory", "-C", src, f"BUILD={progs}",
                              f"test_{test}"], capture_output=True, text=True, check=False)
        lines = [l for l in dry.stdout.split("\n") if re.search(r"\.prog\d+_\w+\.lock", l)]
        if dry.returncode != 0 or len(lines) != 1:
            raise SystemExit(f"mutants: cannot find the program targets of test_{test}")
        targets += lines[0].split("--no-print-directory", 1)[1].split()
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    log = os.path.join(build, "programs.log")
    rc, timed_out, cpu, _ = run_counted(["make", "--no-print-directory", "-C", src,
                                      f"BUILD={progs}", "-j2"] + sorted(set(targets)), None, env,
                                     log, 1800)
    if rc != 0 or timed_out:
        raise SystemExit(f"mutants: the unmutated programs of the top-level tests failed to build "
                         f"(log {log})")
    return progs, cpu


def run(table, build, jobs, timeout):
    rows = read_table(table)
    if shutil.which("ccache") is None:
        print("FAIL: ccache is not on PATH (the mutant builds compile through it)")
        return 1
    only = os.environ.get("MUTANT_IDS", "").split()
    if only:
        rows = [r for r in rows if r["id"] in only]
    t0 = time.time()
    # one snapshot of the tree, which every mutant copies: the tree may change during the run
    src = os.path.abspath(os.path.join(build, "source"))
    prepare(os.getcwd(), src)
    top = [r["test"] for r in rows if r["test"].startswith("top_")]
    progs, progs_cpu = build_programs(src, build, top) if top else (None, 0.0)
    # Mutants whose tests run one bench (the same simulator binary, from make -n) form a group:
    # the first one builds it and fills ccache, the others start when it has ended, so that they
    # recompile only what their mutation changed. The first of each group starts first, the
    # top-level ones before the others (their benches take longest to build).
    benches = {t: bench_of(src, t) for t in sorted({r["test"] for r in rows})}

    def bench(test):
        return benches[test]
    groups = {}
    for r in sorted(rows, key=lambda r: int(r["id"][1:])):
        groups.setdefault(bench(r["test"]), []).append(r)
    first = [g[0] for g in groups.values()]
    order = sorted(first, key=lambda r: (not r["test"].startswith("top_"), int(r["id"][1:])))
    order += [r for g in groups.values() for r in g[1:]]
    built = {b: threading.Event() for b in groups}
    results = {}

    def one(row):
        acct = {"cpu": 0.0}
        b = bench(row["test"])
        if row is not groups[b][0]:
            built[b].wait()
        try:
            return run_one(row, src, build, timeout, progs, acct,
                           len(groups[b]) > 1) + (acct["cpu"],)
        finally:
            built[b].set()

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(one, r) for r in order]
        for fut in concurrent.futures.as_completed(futures):
            mid, verdict, why, secs, cpu = fut.result()
            results[mid] = (verdict, why, secs, cpu)
            print(f"{mid}  {verdict:8s} {secs:5.0f} s wall {cpu:6.0f} s cpu  {why}", flush=True)
    print()
    counts = {}
    failed = []
    waived = 0
    for r in rows:
        verdict, why, secs, cpu = results[r["id"]]
        row_note = r.get("waiver", "-")
        final = verdict
        if verdict == "SURVIVED" and row_note not in ("", "-"):
            final = "WAIVED"
            waived += 1
        if final in ("SURVIVED", "ERROR"):
            failed.append(r["id"])
        counts[final] = counts.get(final, 0) + 1
        print(f"{r['id']}  {final:8s} {r['class']:8s} {r['file']}  test_{r['test']}")
    summary = ", ".join(f"{v} {k.lower()}" for k, v in sorted(counts.items()))
    total_cpu = progs_cpu + sum(v[3] for v in results.values())
    longest = max(v[2] for v in results.values())
    print(f"\nmutants: {len(rows)} mutants: {summary}; {time.time() - t0:.0f} s wall clock "
          f"with {jobs} jobs, {total_cpu:.0f} s processor time, longest mutant {longest:.0f} s")
    stats = subprocess.run(["ccache", "--print-stats"], env=dict(os.environ, **ccache_env(build)),
                           capture_output=True, text=True, check=False).stdout
    stat = dict(l.split("\t", 1) for l in stats.split("\n") if "\t" in l)
    print(f"mutants: ccache {stat.get('direct_cache_hit', '?')} direct and "
          f"{stat.get('preprocessed_cache_hit', '?')} preprocessed hits, "
          f"{stat.get('cache_miss', '?')} misses")
    if waived > 2:
        print(f"FAIL: {waived} mutants waived, at most two are allowed")
        return 1
    if failed:
        print(f"FAIL: survived or could not run: {' '.join(failed)}")
        return 1
    print("PASS")
    return 0


def check(table):
    """Every old text found exactly once in the tree, the drawn line among its lines."""
    bad = 0
    for r in read_table(table):
        with open(r["file"], encoding="utf-8") as f:
            text = f.read()
        old = unescape(r["old"])
        count = text.count(old)
        where = ""
        if count == 1:
            where = f"at line {text[:text.find(old)].count(chr(10)) + 1}"
        else:
            bad += 1
        print(f"{r['id']}  {r['file']}:{r['line']}  old text found {count} times {where}")
    return 1 if bad else 0


# A bench that several mutants build and whose generated C++ files are this large on average
# compiles file by file: its later mutants then recompile only the files their mutation changed,
# and each file's compile outweighs the fixed cost of a compile (about a second at -O0, the
# headers). Any other bench compiles as one file, which costs less than many.
SPLIT_MEAN_BYTES = 512 << 10


def verilator(args):
    """Verilator for a mutant's build. A --binary build runs in two steps, so that its objects
    suit ccache: Verilator writes the C++ without grouping it (--output-groups 0, not one group
    per build job), then its make compiles it file by file (VM_PARALLEL_BUILDS=1) where other
    mutants build the same bench (MUTANT_SHARED) and its files are large, else as one file. The
    exit status of each step is recorded for the runner."""
    real = os.environ.get("MUTANT_VERILATOR", "verilator")
    status = os.environ.get("MUTANT_STATUS")
    # the build without the test's line buffering (stdbuf's preload)
    for name in ("LD_PRELOAD", "_STDBUF_O", "_STDBUF_E", "_STDBUF_I"):
        os.environ.pop(name, None)

    def record(rc):
        if status:
            with open(status, "a", encoding="utf-8") as f:
                f.write(f"{rc}\n")
        return rc

    if "--binary" not in args:
        return record(subprocess.run([real] + args, check=False).returncode)

    def value(*names, default=None):
        found = default
        for k, a in enumerate(args[:-1]):
            if a in names:
                found = args[k + 1]
        return found

    makeflags = [args[k + 1] for k, a in enumerate(args[:-1]) if a == "-MAKEFLAGS"]
    generate = [a for a in args if a not in ("--binary", "--build")]
    generate += ["--cc", "--exe", "--main", "--timing", "--output-groups", "0"]
    rc = record(subprocess.run([real] + generate, check=False).returncode)
    if rc:
        return rc
    mdir = value("--Mdir", default="obj_dir")
    prefix = value("--prefix", default="V" + value("--top-module", default=""))
    jobs = value("-j", "--build-jobs", default="1")
    sizes = [os.path.getsize(os.path.join(mdir, n)) for n in os.listdir(mdir) if n.endswith(".cpp")]
    split = int(os.environ.get("MUTANT_SHARED") == "1"
                and sum(sizes) >= SPLIT_MEAN_BYTES * max(1, len(sizes)))
    make = ["make", "-C", mdir, "-f", f"{prefix}.mk", f"-j{jobs}"] + makeflags
    # file by file without Verilator's precompiled header: a compile that includes it misses
    # ccache in the second build of a bench even where its own file is unchanged (seen on the
    # recovery unit's bench: 12 misses for 3 changed files)
    nopch = ["VK_PCH_I_FAST=", "VK_PCH_I_SLOW="] if split else []
    return record(subprocess.run(make + [f"VM_PARALLEL_BUILDS={split}"] + nopch,
                                 check=False).returncode)


def main(argv):
    if len(argv) < 2:
        raise SystemExit(__doc__)
    cmd = argv[1]
    if cmd == "candidates":
        print("\n".join(candidates()))
    elif cmd == "draw":
        for item, cls in draw(argv[2], int(argv[3])):
            print(f"{item}\t{cls}")
    elif cmd == "run":
        return run(argv[2], argv[3], int(argv[4]), int(os.environ.get("MUTANT_TIMEOUT", "1800")))
    elif cmd == "check":
        return check(argv[2])
    elif cmd == "verilator":
        return verilator(argv[2:])
    else:
        raise SystemExit(__doc__)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
