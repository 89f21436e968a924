#!/usr/bin/env python3
# ============================================================================
# run.py : run every mutant against its unit test
# ============================================================================

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
PASS_MARK = "TEST PASSED"
ERROR_MARKS = ("ERROR:", "%Error", "Assertion failed", "FATAL")
BUILD_ERROR = re.compile(r"^(\S+:\d+:(\d+:)?|\w+:) error\b", re.MULTILINE)


def read_tsv(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return [line.rstrip("\n").split("\t") for line in handle
                if line.strip() and not line.startswith("#")]


def unit_tests():
    tests = {}
    with open(os.path.join(ROOT, "dv/tests/unit.txt")) as handle:
        for line in handle:
            row = line.split("#", 1)[0].split()
            if row:
                # C sources of a row are given from the tree
                tests[row[0]] = {"top": row[1], "flist": row[2], "seed": row[3],
                                 "plusargs": [os.path.join(ROOT, arg) if arg.endswith(".c")
                                              else arg for arg in row[4:]]}
    return tests


# ----------------------------------------------------------------------------
# One simulation
# ----------------------------------------------------------------------------

def file_list(flist, rtl, path):
    # design files come from the copy, testbench files from the tree
    lines = []
    with open(os.path.join(ROOT, flist)) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith(("//", "#")):
                continue
            if line.startswith("+incdir+"):
                lines.append("+incdir+" + os.path.join(ROOT, line[8:]))
            elif line.startswith(("+", "-")):
                lines.append(line)
            elif line.startswith("rtl/"):
                lines.append(os.path.join(rtl, line[4:]))
            else:
                lines.append(os.path.join(ROOT, line))
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


def simulate(test, rtl, folder, sim_cmd, timeout):
    work = os.path.join(folder, "work")
    os.makedirs(work, exist_ok=True)
    flist = os.path.join(folder, "files.f")
    file_list(test["flist"], rtl, flist)
    cmd = shlex.split(sim_cmd) + ["-f", flist, "--top", test["top"],
                                  "--seed", test["seed"]] + test["plusargs"]
    log = os.path.join(folder, "sim.log")
    start = time.time()
    with open(log, "w") as out:
        try:
            rc = subprocess.call(cmd, cwd=work, stdout=out,
                                 stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            rc = None
    with open(log, errors="replace") as handle:
        text = handle.read()
    seconds = time.time() - start

    if rc is None:
        return "timeout", seconds
    if rc != 0 and BUILD_ERROR.search(text):
        return "no-build", seconds
    if rc == 0 and PASS_MARK in text and not any(mark in text for mark in ERROR_MARKS):
        return "survived", seconds
    return "killed", seconds


# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------

def baseline(name, test, build, sim_cmd, timeout):
    folder = os.path.join(build, "base", name)
    shutil.rmtree(folder, ignore_errors=True)
    return simulate(test, os.path.join(ROOT, "rtl"), folder, sim_cmd, timeout)


def mutant(row, test, build, sim_cmd, timeout):
    ident, path, line, old, new = row[0], row[1], int(row[2]), row[4], row[5]
    folder = os.path.join(build, ident)
    rtl = os.path.join(folder, "rtl")
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), rtl)

    target = os.path.join(rtl, os.path.relpath(path, "rtl"))
    if not os.path.exists(target):
        return "line gone", 0.0
    with open(target) as handle:
        lines = handle.read().split("\n")

    # a line moved by later edits is still found while its text is unique
    if line > len(lines) or lines[line - 1].strip() != old:
        found = [index + 1 for index, text in enumerate(lines) if text.strip() == old]
        if len(found) != 1:
            return "line gone", 0.0
        line = found[0]
    text = lines[line - 1]
    lines[line - 1] = text[:len(text) - len(text.lstrip())] + new
    with open(target, "w") as out:
        out.write("\n".join(lines))

    return simulate(test, rtl, folder, sim_cmd, timeout)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=os.path.join(ROOT, "dv/mutants/mutants.tsv"))
    parser.add_argument("--waivers", default=os.path.join(ROOT, "dv/mutants/waivers.tsv"))
    parser.add_argument("--build", default=os.path.join(ROOT, "build/mutants"))
    parser.add_argument("--sim-cmd", default=os.environ.get("SIM_CMD", ""))
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--only", nargs="*", help="mutant ids to run")
    args = parser.parse_args()

    rows = read_tsv(args.table)
    waivers = {row[0]: row[1] for row in read_tsv(args.waivers) if len(row) > 1}
    if not args.sim_cmd or not rows or len(waivers) > 2:
        print("no simulator command, an empty table or more than two waivers")
        print("0 killed, 0 survived, 0 not built")
        return 1
    if args.only:
        rows = [row for row in rows if row[0] in args.only]
    tests = unit_tests()
    args.build = os.path.abspath(args.build)
    os.makedirs(args.build, exist_ok=True)

    # every test must pass on the design first, or a kill means nothing
    names = sorted({row[6] for row in rows if row[6] in tests})
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        base = {name: pool.submit(baseline, name, tests[name], args.build,
                                  args.sim_cmd, args.timeout) for name in names}
        base = {name: future.result() for name, future in base.items()}
        seconds = {name: result[1] for name, result in base.items()}
        base = {name: result[0] for name, result in base.items()}

        # the mutants of the slowest tests start first
        futures = []
        for row in sorted(rows, key=lambda row: -seconds.get(row[6], 0.0)):
            test = row[6]
            if test not in tests:
                futures.append((row, None, "pending"))
            elif base[test] != "survived":
                futures.append((row, None, "bad base"))
            else:
                futures.append((row, pool.submit(mutant, row, tests[test], args.build,
                                                 args.sim_cmd, args.timeout), ""))
        results = []
        futures.sort(key=lambda entry: rows.index(entry[0]))
        for row, future, result in futures:
            result, seconds = future.result() if future else (result, 0.0)
            if result == "survived" and row[0] in waivers:
                result = "waived"
            results.append((row, result, seconds))

    # report
    with open(os.path.join(args.build, "results.tsv"), "w") as out:
        for row, result, seconds in results:
            print("%-4s %-13s %-9s %-34s %-9s %6.1fs" % (
                row[0], row[6], row[3], "%s:%s" % (os.path.basename(row[1]), row[2]),
                result, seconds))
            out.write("\t".join(row[:4] + [row[6], result, "%.1f" % seconds]) + "\n")

    count = {}
    for _, result, _ in results:
        count[result] = count.get(result, 0) + 1
    for name in ("waived", "timeout", "line gone", "pending", "bad base"):
        if count.get(name):
            print("%d %s" % (count[name], name))
    for name, result in sorted(base.items()):
        if result != "survived":
            print("test %s fails on the design (%s)" % (name, result))
    print("%d killed, %d survived, %d not built" % (
        count.get("killed", 0), count.get("survived", 0), count.get("no-build", 0)))

    failed = count.get("survived", 0) + count.get("timeout", 0) + count.get("bad base", 0)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
