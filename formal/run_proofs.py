#!/usr/bin/env python3
"""Run the proofs of a list one after another and print the tally."""

import argparse
import os
import re
import signal
import subprocess
import sys
import time


def parse_list(path):
    proofs = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) != 3:
                sys.exit(f"{path}:{number}: expected a proof file, a task and a time limit")
            proofs.append((fields[0], fields[1], int(fields[2])))
    return proofs


def run_one(sby_file, task, workdir, timeout):
    name = os.path.splitext(os.path.basename(sby_file))[0] + "_" + task
    folder = os.path.join(workdir, name)
    log = os.path.join(workdir, name + ".log")
    start = time.time()
    with open(log, "w") as out:
        # the proof runs in a session of its own, so a time-out ends its solvers too
        process = subprocess.Popen(["sby", "-f", "-d", folder, sby_file, task], stdout=out,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = "timeout"
    elapsed = time.time() - start
    with open(log, errors="replace") as handle:
        text = handle.read()
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
    status = done[-1][0] if done else "NO STATUS"
    if code == "timeout":
        status = "TIMEOUT"
    # only a clean pass counts: a failure, an unknown result or an engine error does not
    passed = code == 0 and status == "PASS"
    return name, passed, status, elapsed, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--workdir", required=True)
    parser.add_argument("--only", default="")
    args = parser.parse_args()

    os.makedirs(args.workdir, exist_ok=True)
    proofs = parse_list(args.list)
    if args.only:
        proofs = [p for p in proofs if re.search(args.only, os.path.splitext(os.path.basename(p[0]))[0] + "_" + p[1])]
    if not proofs:
        sys.exit("no proofs selected")

    passed = 0
    failed = 0
    rows = []
    for sby_file, task, limit in proofs:
        name, ok, status, elapsed, log = run_one(sby_file, task, args.workdir, limit)
        rows.append(f"{name:28s} {status:10s} {elapsed:8.1f} s")
        print(f"{'pass' if ok else 'FAIL'} {name} {status} {elapsed:.1f} s" + ("" if ok else f", see {log}"),
              flush=True)
        if ok:
            passed += 1
        else:
            failed += 1
    with open(os.path.join(args.workdir, "results.txt"), "w") as out:
        out.write("\n".join(rows) + "\n")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
