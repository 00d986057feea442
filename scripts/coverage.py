#!/usr/bin/env python3
"""Build every testbench of a test list with coverage, run the list and report RTL coverage."""

import argparse
import collections
import concurrent.futures
import fnmatch
import glob
import os
import re
import shlex
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import parse_list  # noqa: E402

Point = collections.namedtuple("Point", "file line column kind label lines count")


def run_command(command, log, timeout=None):
    with open(log, "w") as out:
        try:
            return subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            out.write(f"\ntime-out after {timeout} s\n")
            return "timeout"


def build_one(key, template, workdir, jobs):
    filelist, top = key
    name = os.path.basename(os.path.dirname(filelist)) or "tb"
    folder = os.path.join(workdir, "obj", f"{name}_{top}")
    waivers = " ".join(sorted(glob.glob(os.path.join(os.path.dirname(filelist), "*.vlt"))))
    command = template.format(filelist=filelist, top=top, dir=folder, waivers=waivers, jobs=jobs)
    os.makedirs(folder, exist_ok=True)
    start = time.time()
    code = run_command(shlex.split(command), folder + ".log")
    return key, folder, code, time.time() - start


def run_one(test, folder, templates, workdir, timeout):
    data = os.path.join(workdir, "data", test["name"] + ".dat")
    log = os.path.join(workdir, "log", test["name"] + ".log")
    command = templates["run"].format(dir=folder, seed=test["seed"], data=data)
    words = shlex.split(command) + list(test["args"])
    if test["random"]:
        words += shlex.split(templates["random"])
    start = time.time()
    code = run_command(words, log, timeout)
    with open(log, errors="replace") as handle:
        text = handle.read()
    passed = code == 0 and f"PASS {test['name'].split('@')[0]}" in text and os.path.exists(data)
    if not passed and os.path.exists(data):
        # a failed test adds nothing to the coverage
        os.remove(data)
    return test, passed, code, time.time() - start, log


def build_and_run(arguments, templates, tests):
    os.makedirs(os.path.join(arguments.workdir, "data"), exist_ok=True)
    os.makedirs(os.path.join(arguments.workdir, "log"), exist_ok=True)
    for stale in glob.glob(os.path.join(arguments.workdir, "data", "*.dat")):
        os.remove(stale)
    keys = sorted({(test["filelist"], test["top"]) for test in tests})
    failures = 0

    # builds in parallel, each test as soon as its testbench is built
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(keys)) as builders, \
            concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as runners:
        pending = {builders.submit(build_one, key, templates["build"], arguments.workdir,
                                   arguments.jobs) for key in keys}
        while pending:
            done, pending = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                result = future.result()
                if len(result) == 4:
                    key, folder, code, seconds = result
                    print(f"{'built' if code == 0 else 'BUILD FAILED':14s} {key[0]:30s} {seconds:7.1f} s  "
                          f"{folder}.log", flush=True)
                    for test in tests:
                        if (test["filelist"], test["top"]) != key:
                            continue
                        if code != 0:
                            failures += 1
                            print(f"{'not built':14s} {test['name']}", flush=True)
                        else:
                            pending.add(runners.submit(run_one, test, folder, templates,
                                                       arguments.workdir, arguments.timeout))
                    continue
                test, passed, code, seconds, log = result
                if passed:
                    verdict = "pass"
                elif test["known"]:
                    verdict = "fail (known issue)"
                else:
                    verdict = f"FAIL (exit {code})"
                    failures += 1
                print(f"{verdict:14s} {test['name']:30s} {seconds:7.1f} s  {log}", flush=True)
    return failures


def parse_data(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            body, count = line[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(pair.split("\x02", 1) for pair in body.split("\x01") if pair)
            lines = set()
            for part in fields.get("S", "").split(","):
                if part:
                    low, _, high = part.partition("-")
                    lines.update(range(int(low), int(high or low) + 1))
            points.append(Point(fields["f"], int(fields["l"]), int(fields.get("n", 0)),
                                fields.get("t", ""), fields.get("o", ""), lines, int(count)))
    return points


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|")]
            if len(fields) != 4 or fields[0] not in ("file", "region", "line") or not fields[3]:
                sys.exit(f"{path}:{number}: expected kind | file | pattern | reason")
            rules.append(dict(kind=fields[0], glob=fields[1], pattern=fields[2], reason=fields[3],
                              where=f"{path}:{number}", hits=0))
    return rules


def region_lines(source, pattern):
    # a region runs from its opening line to the matching `endif or endfunction
    lines = set()
    start = re.compile(pattern)
    index = 0
    while index < len(source):
        if not start.search(source[index]):
            index += 1
            continue
        opener = source[index].strip()
        depth = 0
        for end in range(index, len(source)):
            word = source[end].strip()
            if opener.startswith("`if"):
                depth += word.startswith("`ifdef") or word.startswith("`ifndef")
                depth -= word.startswith("`endif")
            else:
                depth += bool(re.match(r"(\w+\s+)*function\b", word))
                depth -= word.startswith("endfunction")
            lines.add(end + 1)
            if depth == 0:
                break
        index = end + 1
    return lines


def excluded_lines(files, rules):
    result = collections.defaultdict(dict)
    for path in files:
        with open(path, errors="replace") as handle:
            source = handle.read().split("\n")
        for rule in rules:
            if not fnmatch.fnmatch(path, rule["glob"]):
                continue
            if rule["kind"] == "file":
                lines = set(range(1, len(source) + 1))
            elif rule["kind"] == "region":
                lines = region_lines(source, rule["pattern"])
            else:
                lines = {number + 1 for number, text in enumerate(source) if re.search(rule["pattern"], text)}
            for line in lines:
                result[path].setdefault(line, rule)
    return result


def summarize(points, root, rules):
    rtl = [point for point in points if point.file.startswith(root)]
    files = sorted({point.file for point in rtl})
    excluded = excluded_lines(files, rules)

    # merge module variants, a line or branch is hit if any variant hit it
    branches = collections.defaultdict(int)
    lines = collections.defaultdict(int)
    for point in rtl:
        rule = excluded[point.file].get(point.line)
        if rule:
            rule["hits"] += 1
            continue
        # arms of case and of if chains are line points in the data, counted here as branches too
        if point.kind == "branch" or point.label in ("if", "else", "elsif", "case"):
            key = (point.file, point.line, point.column, point.label)
            branches[key] = max(branches[key], point.count)
        if point.kind in ("line", "branch"):
            for line in point.lines:
                if line in excluded[point.file]:
                    continue
                lines[(point.file, line)] = max(lines[(point.file, line)], point.count)
    return files, lines, branches


def unit_of(path, root):
    parts = path[len(root):].split("/")
    return parts[0] if len(parts) > 1 else "."


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(arguments):
    if not os.path.exists(arguments.data):
        print(f"FAIL no coverage data at {arguments.data}")
        return 1
    rules = read_exclusions(arguments.exclusions)
    points = parse_data(arguments.data)
    files, lines, branches = summarize(points, arguments.root, rules)
    if not files:
        print(f"FAIL no coverage point in {arguments.root}")
        return 1

    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in lines.items():
        for row in (table[unit_of(path, arguments.root)], per_file[path], table["total"]):
            row[0] += count > 0
            row[1] += 1
    for (path, *_), count in branches.items():
        for row in (table[unit_of(path, arguments.root)], per_file[path], table["total"]):
            row[2] += count > 0
            row[3] += 1

    print(f"\n{'unit':10s} {'lines':>15s} {'%':>6s} {'branches':>15s} {'%':>6s}")
    for unit in sorted(table, key=lambda name: (name == "total", name)):
        hit, total, bhit, btotal = table[unit]
        print(f"{unit:10s} {hit:7d} / {total:5d} {percent(hit, total):6.1f} "
              f"{bhit:7d} / {btotal:5d} {percent(bhit, btotal):6.1f}")

    print(f"\nleast covered files (lines, branches)")
    ranked = sorted(per_file.items(), key=lambda item: percent(item[1][0], item[1][1])
                    + percent(item[1][2], item[1][3]))
    ranked = [item for item in ranked if item[1][0] < item[1][1] or item[1][2] < item[1][3]]
    for path, (hit, total, bhit, btotal) in ranked[:arguments.worst]:
        print(f"  {path:45s} {percent(hit, total):6.1f} {percent(bhit, btotal):6.1f}"
              f"  ({total - hit} lines, {btotal - bhit} branches missed)")

    print(f"\nlines never run, in the least covered files")
    for path, _ in ranked[:arguments.worst]:
        numbers = sorted(line for (name, line), count in lines.items() if name == path and count == 0)
        spans = []
        for number in numbers:
            if spans and number == spans[-1][1] + 1:
                spans[-1][1] = number
            else:
                spans.append([number, number])
        text = ",".join(f"{low}" if low == high else f"{low}-{high}" for low, high in spans)
        if text:
            print(f"  {path}:{text}")

    print(f"\nbranches never taken (first {arguments.worst * 2})")
    missed = sorted(key for key, count in branches.items() if count == 0)
    for path, line, _, label in missed[:arguments.worst * 2]:
        print(f"  {path}:{line} {label}")

    print("\nexclusions")
    stale = 0
    for rule in rules:
        print(f"  {rule['hits']:5d} points  {rule['kind']} {rule['glob']} {rule['pattern']}  ({rule['reason']})")
        if rule["hits"] == 0 and not any(fnmatch.fnmatch(path, rule["glob"]) for path in files):
            print(f"        no data for {rule['glob']} in this run")
        elif rule["hits"] == 0 and arguments.only:
            print(f"        matches nothing in this selection of tests")
        elif rule["hits"] == 0:
            stale += 1
            print(f"FAIL exclusion {rule['where']} matches no coverage point")

    user = [point for point in points if point.kind == "user"]
    print(f"\nuser cover points: {sum(point.count > 0 for point in user)} of {len(user)} hit")
    for point in user:
        if point.count == 0:
            print(f"  not hit: {point.file}:{point.line}")

    hit, total, bhit, btotal = table["total"]
    line_percent, branch_percent = percent(hit, total), percent(bhit, btotal)
    verdict = line_percent >= arguments.goal and branch_percent >= arguments.goal and not stale
    # cover statements of the formal checkers' simulation copies are reported, not required
    verdict = verdict and all(point.count > 0 for point in user if not point.file.startswith("formal/"))
    print(f"\n{'pass' if verdict else 'FAIL'} coverage: lines {line_percent:.1f} %, branches "
          f"{branch_percent:.1f} %, required {arguments.goal:.0f} % of each")
    if verdict:
        return 0
    # exit 3 tells a missed goal apart from a run that broke
    return 1 if stale else 3


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--workdir", default="build/cov")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--only", default="")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--root", default="rtl/")
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--worst", type=int, default=15)
    parser.add_argument("--report-only", action="store_true")
    arguments = parser.parse_args()
    arguments.data = os.path.join(arguments.workdir, "merged.dat")

    templates = {name: os.environ.get(variable, "") for name, variable in (
        ("build", "COV_BUILD"), ("run", "COV_RUN"), ("random", "COV_RANDOM"),
        ("merge", "COV_MERGE"), ("annotate", "COV_ANNOTATE"))}
    start = time.time()
    failures = 0
    if not arguments.report_only:
        missing = [name for name, text in templates.items() if not text]
        if missing:
            sys.exit(f"coverage commands not set: {', '.join(missing)}")
        tests = parse_list(arguments.list)
        if arguments.only:
            tests = [test for test in tests if arguments.only in test["name"]]
        # random start states stop on a RAM address assertion in this build only, a listed issue
        skipped = [test["name"] for test in tests if test["random"]]
        tests = [test for test in tests if not test["random"]]
        if skipped:
            print(f"skipped in the coverage build: {len(skipped)} tests from a random start state "
                  f"(doc/known_issues.rst)")
        if not tests:
            sys.exit("no test selected")
        failures = build_and_run(arguments, templates, tests)
        inputs = sorted(glob.glob(os.path.join(arguments.workdir, "data", "*.dat")))
        if os.path.exists(arguments.data):
            os.remove(arguments.data)
        if not inputs or subprocess.run(shlex.split(templates["merge"].format(out=arguments.data))
                                        + inputs).returncode != 0:
            print("FAIL merging the coverage data")
            return 1
        subprocess.run(shlex.split(templates["annotate"].format(
            dir=os.path.join(arguments.workdir, "annotated"), data=arguments.data)),
            stdout=subprocess.DEVNULL)
        print(f"{len(tests)} tests, {failures} failed, in {time.time() - start:.0f} s")

    code = report(arguments)
    if failures:
        print(f"FAIL {failures} test(s) failed in the coverage build")
    return 1 if failures else code


if __name__ == "__main__":
    sys.exit(main())
