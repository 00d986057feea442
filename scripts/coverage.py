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
import shutil
import signal
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import parse_list  # noqa: E402

Point = collections.namedtuple("Point", "file line column kind label lines count hier")
Measure = collections.namedtuple("Measure", "code wall cpu memory")
SOURCE_ROOTS = ("rtl", "dv", "formal")
# every command runs in a session of its own, so a stopped run must end them itself
ACTIVE = set()
SOURCE_TYPES = (".sv", ".svh", ".v", ".vh", ".f", ".vlt")


def run_measured(command, log, timeout=None):
    """Run a command into a log, return its exit code, wall and CPU seconds and peak memory."""
    start = time.time()
    with open(log, "w") as out:
        try:
            process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
        except OSError as error:
            out.write(f"{error}\n")
            return Measure(f"not started, {error.strerror}", time.time() - start, 0.0, 0.0)
        ACTIVE.add(process.pid)
        timer = None
        expired = threading.Event()
        if timeout:
            def expire():
                expired.set()
                try:
                    os.killpg(process.pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass
            timer = threading.Timer(timeout, expire)
            timer.start()
        # wait4 gives the CPU time of the whole tree and the peak memory of its largest process
        _, status, usage = os.wait4(process.pid, 0)
        ACTIVE.discard(process.pid)
        process.returncode = os.waitstatus_to_exitcode(status)
        if timer:
            timer.cancel()
        if expired.is_set():
            out.write(f"\ntime-out after {timeout} s\n")
    code = "timeout" if expired.is_set() else process.returncode
    return Measure(code, time.time() - start, usage.ru_utime + usage.ru_stime, usage.ru_maxrss / 1e6)


def split_files(folder, size):
    # a function that Verilator could not split, such as the coroutine of a large initial block,
    # is compiled with the options of the cold code, because the compiler's time grows fast with
    # the size of a function at higher levels
    return sorted(os.path.basename(path)[:-4] for path in glob.glob(os.path.join(folder, "*.cpp"))
                  if os.path.getsize(path) > size and not path.endswith("__Slow.cpp"))


def build(key, templates, workdir, jobs, reuse):
    filelist, top = key
    name = os.path.basename(os.path.dirname(filelist)) or "tb"
    stem = os.path.splitext(os.path.basename(filelist))[0]
    folder = os.path.join(workdir, "obj", f"{name}_{stem}_{top}")
    waivers = " ".join(sorted(glob.glob(os.path.join(os.path.dirname(filelist), "*.vlt"))))
    fields = dict(filelist=filelist, top=top, dir=folder, waivers=waivers, jobs=jobs)
    recipe = templates["verilate"].format(**fields) + "\n" + templates["compile"] + "\n"
    if reuse and up_to_date(folder, recipe):
        return key, folder, None, None, []
    if os.path.isdir(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    verilate = run_measured(shlex.split(templates["verilate"].format(**fields)), folder + ".verilate.log")
    if verilate.code != 0:
        return key, folder, verilate, None, []
    large = split_files(folder, int(templates["large_size"]))
    extra = os.path.join(folder, "coverage_opt.mk")
    with open(extra, "w") as handle:
        # the precompiled header must be built with the same options as the file that takes it, and
        # private keeps the fast header, a prerequisite too, from inheriting the slow options
        for object_name in large:
            handle.write(f"{object_name}.o: V{top}__pch.h.slow.gch\n"
                         f"{object_name}.o: private override OPT_FAST = $(OPT_SLOW)\n"
                         f"{object_name}.o: private override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)\n")
    # the large files are named first, so that they start beside the others instead of last
    goals = [f"{object_name}.o" for object_name in large] + ["default"]
    compile_ = run_measured(shlex.split(templates["compile"].format(extra=os.path.abspath(extra), **fields))
                            + goals, folder + ".compile.log")
    if compile_.code == 0:
        with open(os.path.join(folder, "recipe.txt"), "w") as handle:
            handle.write(recipe)
    return key, folder, verilate, compile_, large


def up_to_date(folder, recipe):
    # a build is kept when its commands are the same and no source is newer than its binary
    binary = os.path.join(folder, "sim")
    try:
        with open(os.path.join(folder, "recipe.txt")) as handle:
            if handle.read() != recipe:
                return False
        built = os.path.getmtime(binary)
    except OSError:
        return False
    for root in SOURCE_ROOTS:
        for path in glob.glob(os.path.join(root, "**", "*"), recursive=True):
            if path.endswith(SOURCE_TYPES) and os.path.getmtime(path) > built:
                return False
    return True


def test_kind(test):
    for word in test["args"]:
        if word.startswith("+test="):
            return word.split("=", 1)[1]
    return ""


def run_one(test, folder, templates, workdir, timeout):
    data = os.path.join(workdir, "data", test["name"] + ".dat")
    log = os.path.join(workdir, "log", test["name"] + ".log")
    command = templates["run"].format(dir=folder, seed=test["seed"], data=data)
    words = shlex.split(command) + list(test["args"])
    if test["random"]:
        words += shlex.split(templates["random"])
    measure = run_measured(words, log, timeout)
    with open(os.path.join(workdir, "log", test["name"] + ".cpu"), "w") as handle:
        handle.write(f"{measure.cpu:.1f}\n")
    with open(log, errors="replace") as handle:
        text = handle.read()
    passed = measure.code == 0 and f"PASS {test['name'].split('@')[0]}" in text and os.path.exists(data)
    if not passed and os.path.exists(data):
        # a failed test adds nothing to the coverage
        os.remove(data)
    first = next((line for line in text.splitlines() if "%Error" in line or "%Fatal" in line), "")
    return test, passed, measure, log, first


def build_and_run(arguments, templates, tests):
    os.makedirs(os.path.join(arguments.workdir, "data"), exist_ok=True)
    os.makedirs(os.path.join(arguments.workdir, "log"), exist_ok=True)
    if not arguments.keep:
        for stale in glob.glob(os.path.join(arguments.workdir, "data", "*.dat")):
            os.remove(stale)
    keys = sorted({(test["filelist"], test["top"]) for test in tests})
    failures = 0
    totals = collections.Counter()

    # One testbench is built at a time with every job, and the tests run after the last build.
    # Builds beside tests would need more processes than the job count allows.
    folders = {}
    for key in keys:
        key, folder, verilate, compile_, large = build(key, templates, arguments.workdir, arguments.jobs,
                                                       arguments.reuse)
        if verilate is None:
            print(f"{'kept':14s} {key[0]:28s} the build is newer than every source  {folder}", flush=True)
            folders[key] = folder
            continue
        totals["build wall"] += verilate.wall + (compile_.wall if compile_ else 0)
        totals["build cpu"] += verilate.cpu + (compile_.cpu if compile_ else 0)
        built = compile_ is not None and compile_.code == 0
        stage = "built" if built else "BUILD FAILED"
        text = f"{stage:14s} {key[0]:28s} verilate {verilate.wall:6.0f} s {verilate.memory:5.1f} GB"
        if compile_:
            text += (f", compile {compile_.wall:6.0f} s wall {compile_.cpu:6.0f} s CPU "
                     f"{compile_.memory:5.1f} GB")
        if large:
            text += f", {len(large)} large file(s) as cold code"
        print(f"{text}  {folder}", flush=True)
        if built:
            folders[key] = folder
            continue
        for test in tests:
            if (test["filelist"], test["top"]) == key:
                failures += 1
                print(f"{'not built':14s} {test['name']}", flush=True)

    runnable = [test for test in tests if (test["filelist"], test["top"]) in folders]
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as runners:
        futures = [runners.submit(run_one, test, folders[(test["filelist"], test["top"])], templates,
                                  arguments.workdir, arguments.timeout) for test in runnable]
        for future in concurrent.futures.as_completed(futures):
            test, passed, measure, log, first = future.result()
            totals["test wall"] += measure.wall
            totals["test cpu"] += measure.cpu
            if passed:
                verdict = "pass"
            elif test["known"]:
                verdict = "fail (known issue)"
            else:
                verdict = f"FAIL (exit {measure.code})"
                failures += 1
            print(f"{verdict:20s} {test['name']:30s} {measure.wall:7.1f} s {measure.cpu:7.1f} s CPU  {log}",
                  flush=True)
            if not passed and first:
                print(f"{'':20s} {first.strip()[:150]}", flush=True)
    print(f"builds {totals['build wall'] / 60:.1f} min wall, {totals['build cpu'] / 60:.1f} min CPU; "
          f"tests {totals['test cpu'] / 60:.1f} min CPU", flush=True)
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
                                fields.get("t", ""), fields.get("o", ""), lines, int(count),
                                fields.get("h", "")))
    return points


def plain_name(name):
    # Verilator's escapes of generate scopes, such as g_mode__BRA__*__KET____DOT__c_fresh
    name = name.replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")
    return re.sub(r"__0([0-9a-f]{2})", lambda match: chr(int(match.group(1), 16)), name)


def user_points(points):
    """Cover properties and covergroup bins, each under the name that the report prints."""
    named = {}
    for point in points:
        if point.kind not in ("user", "covergroup"):
            continue
        # an unnamed cover property carries only the scope that holds it
        name = plain_name(point.hier)
        if point.kind == "user" and point.label in ("", "cover"):
            name = f"{name}:{point.file}:{point.line}"
        if name in named:
            named[name] = named[name]._replace(count=named[name].count + point.count)
        else:
            named[name] = point
    return named


def required(point):
    # cover statements of the formal checkers' simulation copies are reported, not required
    return not point.file.startswith("formal/")


def read_waivers(path):
    rules = []
    if not path:
        return rules
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|", 1)]
            if len(fields) != 2 or not fields[0] or not fields[1]:
                sys.exit(f"{path}:{number}: expected point pattern | reason")
            rules.append(dict(pattern=fields[0], reason=fields[1], where=f"{path}:{number}", hits=0))
    return rules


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
    absent = [unit for unit in arguments.units.split() if not any(unit_of(path, arguments.root) == unit
                                                                  for path in files)]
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

    user = user_points(points)
    waivers = read_waivers(arguments.waivers)
    print(f"\nuser cover points: {sum(point.count > 0 for point in user.values())} of {len(user)} hit")
    unwaived = 0
    for name, point in sorted(user.items()):
        for rule in waivers:
            if fnmatch.fnmatchcase(name, rule["pattern"]):
                rule["hits"] += 1
        if point.count > 0:
            continue
        rule = next((rule for rule in waivers if fnmatch.fnmatchcase(name, rule["pattern"])), None)
        if rule:
            print(f"  waived:  {name}  ({rule['reason']})")
        elif not required(point):
            print(f"  not hit: {name}  (not required)")
        else:
            unwaived += 1
            print(f"FAIL not hit: {name}  ({point.file}:{point.line})")
    unused = 0
    for rule in waivers:
        if rule["hits"] == 0 and arguments.only:
            print(f"  waiver {rule['where']} matches no point in this selection of tests")
        elif rule["hits"] == 0:
            unused += 1
            print(f"FAIL waiver {rule['where']} matches no cover point: {rule['pattern']}")

    hit, total, bhit, btotal = table["total"]
    line_percent, branch_percent = percent(hit, total), percent(bhit, btotal)
    for unit in absent:
        print(f"FAIL no coverage data for {arguments.root}{unit}")
    verdict = line_percent >= arguments.goal and branch_percent >= arguments.goal and not stale and not absent
    verdict = verdict and not unwaived and not unused
    print(f"\n{'pass' if verdict else 'FAIL'} coverage: lines {line_percent:.1f} %, branches "
          f"{branch_percent:.1f} %, required {arguments.goal:.0f} % of each")
    if verdict:
        return 0
    # exit 3 tells a missed goal apart from a run that broke
    return 1 if stale or absent or unused else 3


def points_of(path, root, rules, excluded):
    """The line and branch keys of the RTL that one test's data hit."""
    hit = set()
    points = parse_data(path)
    # user cover points count in the ranking, so a test that alone hits one is kept
    hit.update(("user", name) for name, point in user_points(points).items() if point.count > 0 and required(point))
    for point in points:
        if not point.file.startswith(root) or point.count == 0:
            continue
        if point.file not in excluded:
            excluded[point.file] = excluded_lines([point.file], rules).get(point.file, {})
        if point.line in excluded[point.file]:
            continue
        if point.kind == "branch" or point.label in ("if", "else", "elsif", "case"):
            hit.add(("branch", point.file, point.line, point.column, point.label))
        if point.kind in ("line", "branch"):
            hit.update(("line", point.file, line) for line in point.lines if line not in excluded[point.file])
    return hit


def rank(arguments):
    # greedy choice of the tests that add the most lines and branches per CPU second
    rules = read_exclusions(arguments.exclusions)
    merged = parse_data(arguments.data)
    _, lines, branches = summarize(merged, arguments.root, rules)
    total_lines, total_branches = len(lines), len(branches)
    total_user = sum(1 for point in user_points(merged).values() if required(point))
    excluded = {}
    tests = {}
    for path in sorted(glob.glob(os.path.join(arguments.workdir, "data", "*.dat"))):
        name = os.path.basename(path)[:-4]
        try:
            with open(os.path.join(arguments.workdir, "log", name + ".cpu")) as handle:
                cpu = float(handle.read())
        except (OSError, ValueError):
            print(f"FAIL no CPU time for {name}")
            return 1
        tests[name] = (cpu, points_of(path, arguments.root, rules, excluded))
    if not tests:
        print(f"FAIL no test data in {arguments.workdir}/data")
        return 1
    taken = set()
    cpu_sum = 0.0
    print(f"{'test':32s} {'CPU s':>7s} {'lines %':>8s} {'branches %':>10s} {'user points':>11s}")
    while tests:
        name, (cpu, hit) = max(tests.items(), key=lambda item: len(item[1][1] - taken) / max(item[1][0], 1.0))
        if not hit - taken:
            break
        taken |= hit
        cpu_sum += cpu
        del tests[name]
        line_hits = sum(1 for key in taken if key[0] == "line")
        user_hits = sum(1 for key in taken if key[0] == "user")
        print(f"{name:32s} {cpu_sum:7.0f} {percent(line_hits, total_lines):8.1f} "
              f"{percent(len(taken) - line_hits - user_hits, total_branches):10.1f} "
              f"{user_hits:5d} of {total_user:<3d}")
    return 0


def point_tests(arguments):
    """Every user cover point with its count and the tests of the run that hit it."""
    if not os.path.exists(arguments.data):
        print(f"FAIL no coverage data at {arguments.data}")
        return 1
    user = user_points(parse_data(arguments.data))
    if not user:
        print(f"FAIL no user cover point in {arguments.data}")
        return 1
    hitters = collections.defaultdict(list)
    paths = sorted(glob.glob(os.path.join(arguments.workdir, "data", "*.dat")))
    if not paths:
        print(f"FAIL no test data in {arguments.workdir}/data")
        return 1
    for path in paths:
        name = os.path.basename(path)[:-4]
        for point_name, point in user_points(parse_data(path)).items():
            if point.count > 0:
                hitters[point_name].append(name)
    for point_name, point in sorted(user.items()):
        tests = " ".join(hitters[point_name]) or "-"
        print(f"{point_name}\t{point.count}\t{tests}")
    return 0


def stop(number, _frame):
    for pid in list(ACTIVE):
        try:
            os.killpg(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    sys.exit(128 + number)


def main():
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)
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
    parser.add_argument("--rank", action="store_true",
                        help="order the tests of a finished run by the coverage they add per CPU second")
    parser.add_argument("--points", action="store_true",
                        help="print each user cover point with its count and the tests that hit it")
    parser.add_argument("--waivers", default="", help="user cover points that may be missed, with reasons")
    parser.add_argument("--units", default="", help="units under the root that must have data")
    parser.add_argument("--reuse", action="store_true", help="keep a build that is newer than its sources")
    parser.add_argument("--keep", action="store_true", help="add to the data of earlier runs")
    parser.add_argument("--flop-tests", default="",
                        help="top-level tests (+test= names) that need flop upsets and are not run")
    arguments = parser.parse_args()
    arguments.data = os.path.join(arguments.workdir, "merged.dat")

    templates = {name: os.environ.get(variable, "") for name, variable in (
        ("verilate", "COV_VERILATE"), ("compile", "COV_COMPILE"), ("large_size", "COV_LARGE_SIZE"),
        ("run", "COV_RUN"), ("random", "COV_RANDOM"),
        ("merge", "COV_MERGE"), ("annotate", "COV_ANNOTATE"))}
    if arguments.rank:
        return rank(arguments)
    if arguments.points:
        return point_tests(arguments)
    start = time.time()
    failures = 0
    if not arguments.report_only:
        missing = [name for name, text in templates.items() if not text]
        if missing:
            sys.exit(f"coverage commands not set: {', '.join(missing)}")
        tests = parse_list(arguments.list)
        if arguments.only:
            tests = [test for test in tests if arguments.only in test["name"]]
        flop_tests = set(arguments.flop_tests.split())
        left_out = [test for test in tests if test_kind(test) in flop_tests]
        tests = [test for test in tests if test not in left_out]
        for test in left_out:
            print(f"{'not run':14s} {test['name']:30s} flop upsets, which this build leaves out", flush=True)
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
        print(f"{len(tests)} tests, {failures} failed, {len(left_out)} not run, in {time.time() - start:.0f} s")

    code = report(arguments)
    if failures:
        print(f"FAIL {failures} test(s) failed in the coverage build")
    return 1 if failures else code


if __name__ == "__main__":
    sys.exit(main())
