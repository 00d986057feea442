#!/usr/bin/env python3
"""Run the simulation tests of a list in parallel and print the tally.

Tests start longest first, by the CPU seconds in the duration table, so that
no long test starts last. Tests missing from the table start first.
--upsets-divide K runs every upset campaign (a test with +upsets=N) with N/K
upsets, rounded up, except the tests marked whole, and --campaigns selects
those tests alone. --ci runs the CI share of the list: tests marked noci are
left out, and a test marked ci:N runs N upsets there. With --mutants, the CI
share must hold the test that catches each mutant of that table.
"""

import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import threading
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
            whole = "whole" in rest
            noci = "noci" in rest
            random_start = next((word.split(":", 1)[1] for word in rest if word.startswith("random:")), "")
            ci_upsets = next((word.split(":", 1)[1] for word in rest if word.startswith("ci:")), "")
            if ci_upsets and not ci_upsets.isdigit():
                sys.exit(f"{path}:{number}: ci:N takes a number of upsets")
            args = [word for word in rest if word not in ("known", "whole", "noci")
                    and not word.startswith(("random:", "ci:"))]
            tests.append(dict(name=name, filelist=filelist, top=top, seed=seed, args=args, known=known,
                              whole=whole, noci=noci, ci_upsets=ci_upsets, random=random_start))
    return tests


def mutant_tests(path):
    names = set()
    with open(path) as handle:
        header = handle.readline().rstrip("\n").split("\t")
        if "test" not in header:
            sys.exit(f"{path}: no test column")
        column = header.index("test")
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if len(fields) > column and fields[column]:
                names.add(fields[column])
    return names


def read_times(path):
    times = {}
    if not path or not os.path.exists(path):
        return times
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            try:
                times[fields[0]] = float(fields[1])
            except (IndexError, ValueError):
                sys.exit(f"{path}:{number}: expected a test name and its CPU seconds")
    return times


def write_times(path, times):
    with open(path, "w") as handle:
        handle.write("# seconds of each test, longest first; make test-times enters the CPU times of the last run,\n")
        handle.write("# and the entries not yet measured that way are wall times of a full run at 8 jobs\n")
        for name in sorted(times, key=lambda name: (-times[name], name)):
            handle.write(f"{name:40s} {times[name]:8.1f}\n")


def set_upsets(args, count):
    return [f"+upsets={count}" if word.startswith("+upsets=") else word for word in args]


def divide_upsets(args, divide):
    result = []
    for word in args:
        if word.startswith("+upsets="):
            count = int(word.split("=", 1)[1])
            word = f"+upsets={-(-count // divide)}"
        result.append(word)
    return result


def run_one(test, template, random_template, logdir, timeout):
    extra = list(test["args"])
    if test["random"]:
        extra += shlex.split(random_template.format(seed=test["seed"], module=test["random"]))
    command = template.format(filelist=test["filelist"], top=test["top"], seed=test["seed"],
                              args=" ".join(shlex.quote(word) for word in extra))
    log = os.path.join(logdir, test["name"] + ".log")
    start = time.time()
    expired = threading.Event()
    cpu = 0.0
    try:
        with open(log, "w") as out:
            process = subprocess.Popen(shlex.split(command), stdout=out, stderr=subprocess.STDOUT,
                                        cwd=os.getcwd())

            def expire():
                expired.set()
                process.kill()

            timer = threading.Timer(timeout, expire)
            timer.start()
            try:
                # wait4 gives the CPU time of this run alone, which parallel runs would blur
                _, status, usage = os.wait4(process.pid, 0)
            finally:
                timer.cancel()
            process.returncode = os.waitstatus_to_exitcode(status)
            cpu = usage.ru_utime + usage.ru_stime
        code = "timeout" if expired.is_set() else process.returncode
    except OSError as error:
        with open(log, "a") as out:
            out.write(f"ERROR the simulator did not start: {error}\n")
        code = "no start"
    with open(log, errors="replace") as handle:
        text = handle.read()
    # an assertion that fires after the pass line does not always change the exit code
    errors = [line for line in text.splitlines() if line.startswith("ERROR") or "[ProcAssertFail]" in line]
    passed = code == 0 and not errors and f"PASS {test['name'].split('@')[0]}" in text
    return test, passed, code, time.time() - start, cpu, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list")
    parser.add_argument("--logdir")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--only", default="")
    parser.add_argument("--times", default="", help="duration table that sets the start order")
    parser.add_argument("--merge", default="", help="enter the times of a run into the table, and run nothing")
    parser.add_argument("--upsets-divide", type=int, default=1, help="campaigns run 1/K of their upsets")
    parser.add_argument("--campaigns", action="store_true", help="only the tests with +upsets=N")
    parser.add_argument("--ci", action="store_true", help="the CI share: no noci tests, ci:N upsets")
    parser.add_argument("--mutants", default="", help="mutant table whose catching tests the CI share must hold")
    arguments = parser.parse_args()

    if arguments.merge:
        if not arguments.times:
            sys.exit("--merge needs --times")
        table = read_times(arguments.times)
        update = read_times(arguments.merge)
        if not update:
            sys.exit(f"{arguments.merge} holds no times")
        table.update(update)
        write_times(arguments.times, table)
        print(f"{len(update)} times entered, {arguments.times} holds {len(table)}")
        return 0
    if not arguments.list or not arguments.logdir:
        sys.exit("--list and --logdir are needed")

    template = os.environ.get("SIM_TEMPLATE")
    random_template = os.environ.get("SIM_RANDOM", "")
    if not template:
        sys.exit("SIM_TEMPLATE is not set")
    os.makedirs(arguments.logdir, exist_ok=True)
    tests = parse_list(arguments.list)
    if arguments.only:
        tests = [test for test in tests if arguments.only in test["name"]]
    if arguments.campaigns:
        tests = [test for test in tests if any(word.startswith("+upsets=") for word in test["args"])]
    if arguments.upsets_divide < 1:
        sys.exit("--upsets-divide must be 1 or more")
    if arguments.ci:
        listed = len(tests)
        if arguments.mutants and not arguments.only and not arguments.campaigns:
            missing = mutant_tests(arguments.mutants) - {test["name"] for test in tests if not test["noci"]}
            if missing:
                sys.exit(f"the CI share lacks the catching tests of {arguments.mutants}: {' '.join(sorted(missing))}")
        tests = [test for test in tests if not test["noci"]]
        print(f"CI share: {len(tests)} of {listed} tests, the rest marked noci")
    for test in tests:
        if arguments.ci and test["ci_upsets"]:
            if not any(word.startswith("+upsets=") for word in test["args"]):
                sys.exit(f"{test['name']}: ci:N is given but the test has no +upsets=N")
            test["args"] = set_upsets(test["args"], test["ci_upsets"])
        elif not test["whole"]:
            test["args"] = divide_upsets(test["args"], arguments.upsets_divide)
    if not tests:
        sys.exit("no test selected")
    table = read_times(arguments.times)
    tests.sort(key=lambda test: -table.get(test["name"], float("inf")))

    passed = failed = known = 0
    measured = {}
    total_cpu = 0.0
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = [pool.submit(run_one, test, template, random_template, arguments.logdir,
                               arguments.timeout) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            test, ok, code, seconds, cpu, log = future.result()
            total_cpu += cpu
            if ok:
                verdict = "pass"
                passed += 1
                measured[test["name"]] = cpu
            elif test["known"]:
                verdict = "fail (known issue)"
                known += 1
                measured[test["name"]] = cpu
            else:
                verdict = f"FAIL (exit {code})"
                failed += 1
            print(f"{verdict:20s} {test['name']:40s} {seconds:7.1f} s {cpu:7.1f} s CPU  {log}", flush=True)

    write_times(os.path.join(arguments.logdir, "times.txt"), measured)
    print(f"{len(tests)} tests in {time.time() - start:.0f} s, {total_cpu:.0f} s CPU, {arguments.jobs} jobs")
    if arguments.ci:
        print(f"upset campaigns ran their ci:N upsets, the others 1/{arguments.upsets_divide} of their listed upsets")
    elif arguments.upsets_divide > 1:
        print(f"upset campaigns ran 1/{arguments.upsets_divide} of their listed upsets")
    if known:
        print(f"{known} failing test(s) are listed known issues and do not count below")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
