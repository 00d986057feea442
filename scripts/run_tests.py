#!/usr/bin/env python3
"""Run the simulation tests of a list in parallel and print the tally."""

import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import time


def parse_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 4:
                sys.exit(f"{path}:{number}: expected name, file list, top, seed and plusargs")
            name, filelist, top, seed = fields[:4]
            rest = fields[4:]
            known = "known" in rest
            random_start = next((word.split(":", 1)[1] for word in rest if word.startswith("random:")), "")
            args = [word for word in rest if word != "known" and not word.startswith("random:")]
            tests.append(dict(name=name, filelist=filelist, top=top, seed=seed,
                              args=args, known=known, random=random_start))
    return tests


def run_one(test, template, random_template, logdir, timeout):
    extra = list(test["args"])
    if test["random"]:
        extra += shlex.split(random_template.format(seed=test["seed"], module=test["random"]))
    command = template.format(filelist=test["filelist"], top=test["top"], seed=test["seed"],
                              args=" ".join(shlex.quote(word) for word in extra))
    log = os.path.join(logdir, test["name"] + ".log")
    start = time.time()
    try:
        with open(log, "w") as out:
            result = subprocess.run(shlex.split(command), stdout=out, stderr=subprocess.STDOUT,
                                    timeout=timeout, cwd=os.getcwd())
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    with open(log, errors="replace") as handle:
        text = handle.read()
    passed = code == 0 and f"PASS {test['name'].split('@')[0]}" in text
    return test, passed, code, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--logdir", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--only", default="")
    arguments = parser.parse_args()

    template = os.environ.get("SIM_TEMPLATE")
    random_template = os.environ.get("SIM_RANDOM", "")
    if not template:
        sys.exit("SIM_TEMPLATE is not set")
    os.makedirs(arguments.logdir, exist_ok=True)
    tests = parse_list(arguments.list)
    if arguments.only:
        tests = [test for test in tests if arguments.only in test["name"]]
    if not tests:
        sys.exit("no test selected")

    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = [pool.submit(run_one, test, template, random_template, arguments.logdir,
                               arguments.timeout) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            test, ok, code, seconds, log = future.result()
            if ok:
                verdict = "pass"
                passed += 1
            elif test["known"]:
                verdict = "fail (known issue)"
                known += 1
            else:
                verdict = f"FAIL (exit {code})"
                failed += 1
            print(f"{verdict:20s} {test['name']:40s} {seconds:7.1f} s  {log}", flush=True)

    if known:
        print(f"{known} failing test(s) are listed known issues and do not count below")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
