#!/usr/bin/env python3
"""Runs Spike on a core test program and turns its commit log into the expected trace.

Spike runs the ELF on the test platform (dv/core/sw/spike_platform.dts: fabric memory at
0x8000_0000, scratchpad at 0x1000_0000, nothing else mapped) with `-l --log-commits`. The log is
cached under the cache folder, keyed on the SHA-256 of the ELF and of the Spike command, so a rerun
of an unchanged program does not start Spike again. Only a run that exited 0 is cached; every file
of the cache (the device tree blob, keyed on its source, the log and its exit code) is written to a
private name and moved into place, so that parallel runs never read a half-written file.

The expected trace (.exp) holds one record per line, every field in hex:
  kind pc insn priv rd_we rd rd_wdata mem_we mem_addr mem_wdata mem_bytes cause
kind 0 is an instruction that retired, kind 1 one that trapped (cause = mcause, from Spike's
"exception" line; insn is 0 when Spike did not fetch it). Spike's boot ROM (below the ELF entry) is
skipped. The trace ends with the store of the low word of `tohost`, which ends the run; Spike must
have exited 0 (the program passed on the reference), otherwise this script fails.
"""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

TRAP_CAUSES = {
    "trap_instruction_address_misaligned": 0,
    "trap_instruction_access_fault": 1,
    "trap_illegal_instruction": 2,
    "trap_breakpoint": 3,
    "trap_load_address_misaligned": 4,
    "trap_load_access_fault": 5,
    "trap_store_address_misaligned": 6,
    "trap_store_access_fault": 7,
    "trap_user_ecall": 8,
    "trap_supervisor_ecall": 9,
    "trap_machine_ecall": 11,
    "trap_instruction_page_fault": 12,
    "trap_load_page_fault": 13,
    "trap_store_page_fault": 15,
}

COMMIT_RE = re.compile(r"^core\s+\d+: (\d) 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")
FETCH_RE = re.compile(r"^core\s+\d+: 0x([0-9a-f]+) \(0x([0-9a-f]+)\)")
EXC_RE = re.compile(r"^core\s+\d+: exception (\w+), epc 0x([0-9a-f]+)")


def symbol_address(nm, elf, name):
    out = subprocess.run([nm, elf], check=True, capture_output=True, text=True).stdout
    for line in out.splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] == name:
            return int(fields[0], 16)
    sys.exit(f"spike_run: no symbol {name} in {elf}")


def entry_address(readelf, elf):
    out = subprocess.run([readelf, "-h", elf], check=True, capture_output=True, text=True).stdout
    match = re.search(r"Entry point address:\s+0x([0-9a-f]+)", out)
    if not match:
        sys.exit(f"spike_run: no entry point in {elf}")
    return int(match.group(1), 16)


def write_atomic(path, text):
    """Writes text to path through a private file in the same folder."""
    fd, tmp = tempfile.mkstemp(dir=os.path.dirname(path), prefix=".tmp-")
    with os.fdopen(fd, "w") as handle:
        handle.write(text)
    os.replace(tmp, path)


def device_tree(args):
    """Compiles the platform's device tree once per source text; returns the blob's path."""
    with open(args.dts, "rb") as handle:
        key = hashlib.sha256(handle.read()).hexdigest()[:20]
    dtb = os.path.join(args.cache, f"platform-{key}.dtb")
    if not os.path.exists(dtb):
        fd, tmp = tempfile.mkstemp(dir=args.cache, prefix=".tmp-", suffix=".dtb")
        os.close(fd)
        subprocess.run([args.dtc, "-q", "-I", "dts", "-O", "dtb", "-o", tmp, args.dts], check=True)
        os.replace(tmp, dtb)
    return dtb


def run_spike(args, dtb):
    with open(args.elf, "rb") as handle:
        elf_bytes = handle.read()
    cmd = [args.spike, "-l", "--log-commits", f"--isa={args.isa}", "--priv=mu",
           f"--pmpregions={args.pmpregions}", f"--dtb={dtb}",
           "-m0x10000000:0x20000,0x80000000:0x100000", f"--instructions={args.max_instructions}"]
    key = hashlib.sha256(elf_bytes + " ".join(cmd).encode()).hexdigest()[:20]
    log = os.path.join(args.cache, f"{key}.log")
    rcfile = os.path.join(args.cache, f"{key}.rc")
    # The exit code is written after the log is in place, so both exist only for a whole run.
    if os.path.exists(log) and os.path.exists(rcfile):
        with open(rcfile) as handle:
            return log, int(handle.read().strip())
    fd, tmp = tempfile.mkstemp(dir=args.cache, prefix=".tmp-", suffix=".log")
    os.close(fd)
    with open(tmp + ".out", "w") as out:
        proc = subprocess.run(cmd + [f"--log={tmp}", args.elf], stdout=out,
                              stderr=subprocess.STDOUT, timeout=args.timeout, check=False)
    if proc.returncode != 0:
        # Not cached: a failing run may be the tool's fault, and must run again next time.
        with open(tmp + ".out", errors="replace") as handle:
            sys.stderr.write(handle.read()[-2000:])
        return tmp, proc.returncode
    os.remove(tmp + ".out")
    os.replace(tmp, log)
    write_atomic(rcfile, f"{proc.returncode}\n")
    return log, proc.returncode


def parse_commit(priv, pc, insn, rest):
    """Returns the record fields of one commit line."""
    tokens = rest.split()
    rd_we, rd, rd_val = 0, 0, 0
    mem_we, mem_addr, mem_val, mem_bytes = 0, 0, 0, 0
    i = 0
    while i < len(tokens):
        tok = tokens[i]
        if tok == "mem":
            # "mem addr" (load) or "mem addr value" (store): a value has a width of 2, 4 or 8
            # hex digits; an address is always followed by another keyword or the end.
            addr = int(tokens[i + 1], 16)
            if i + 2 < len(tokens) and tokens[i + 2].startswith("0x"):
                value = tokens[i + 2]
                mem_we, mem_addr, mem_val = 1, addr, int(value, 16)
                mem_bytes = (len(value) - 2) // 2
                i += 3
            else:
                i += 2
        elif re.fullmatch(r"x\d+", tok):
            rd_we, rd, rd_val = 1, int(tok[1:]), int(tokens[i + 1], 16)
            i += 2
        else:
            # CSR write (cNNN_name value) or another register file: not in the core's trace
            i += 2
    if rd_we and rd == 0:
        rd_we = 0
    return [0, pc, insn, priv, rd_we, rd, rd_val, mem_we, mem_addr, mem_val, mem_bytes, 0]


def parse_log(log, entry, tohost):
    records = []
    started = False
    last_fetch = {}
    ended = False
    with open(log, errors="replace") as handle:
        for line in handle:
            match = FETCH_RE.match(line)
            if match and not COMMIT_RE.match(line):
                last_fetch = {int(match.group(1), 16): int(match.group(2), 16)}
                continue
            match = COMMIT_RE.match(line)
            if match:
                pc = int(match.group(2), 16)
                if not started:
                    if pc != entry:
                        continue
                    started = True
                rec = parse_commit(int(match.group(1)), pc, int(match.group(3), 16),
                                   match.group(4))
                records.append(rec)
                if rec[7] and rec[8] == tohost:
                    ended = True
                    break
                continue
            match = EXC_RE.match(line)
            if match and started:
                name = match.group(1)
                if name not in TRAP_CAUSES:
                    sys.exit(f"spike_run: unknown exception {name} in {log}")
                epc = int(match.group(2), 16)
                insn = last_fetch.get(epc, 0)
                records.append([1, epc, insn, 0, 0, 0, 0, 0, 0, 0, 0, TRAP_CAUSES[name]])
    return records, ended


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("elf")
    parser.add_argument("exp", help="expected trace to write")
    parser.add_argument("--cache", required=True, help="folder of cached Spike logs")
    parser.add_argument("--dts", required=True, help="platform device tree source")
    parser.add_argument("--spike", default="spike")
    parser.add_argument("--dtc", default="dtc")
    parser.add_argument("--nm", default="riscv64-unknown-elf-nm")
    parser.add_argument("--readelf", default="riscv64-unknown-elf-readelf")
    parser.add_argument("--isa", default="rv32imac_zicsr_zifencei_zba_zbb")
    parser.add_argument("--pmpregions", type=int, default=16)
    parser.add_argument("--max-instructions", type=int, default=5000000)
    parser.add_argument("--timeout", type=int, default=300)
    args = parser.parse_args()

    os.makedirs(args.cache, exist_ok=True)
    log, spike_rc = run_spike(args, device_tree(args))
    entry = entry_address(args.readelf, args.elf)
    tohost = symbol_address(args.nm, args.elf, "tohost")
    records, ended = parse_log(log, entry, tohost)
    if spike_rc != 0:
        sys.exit(f"spike_run: Spike exited {spike_rc} on {args.elf} (log {log}): the program "
                 "fails on the reference")
    if not ended:
        sys.exit(f"spike_run: no store to tohost in {log}")
    with open(args.exp, "w") as out:
        for rec in records:
            out.write(" ".join(f"{v:x}" for v in rec) + "\n")
    print(f"spike_run: {args.elf}: {len(records)} records, log {log}")


if __name__ == "__main__":
    main()
