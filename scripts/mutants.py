#!/usr/bin/env python3
"""Draw one-line RTL mutants into a table, and run the table's mutants against their tests.

draw: picks lines with shuf from the units' RTL, half of them control lines,
and takes each line's fault from a fixed list of operators. Later draws only
add rows. run: applies each mutant of an active unit to a copy of rtl/ and
runs the row's test there. A mutant that does not build is reported, never
counted as killed; a wall-clock time-out is not a kill either. equiv: proves
one mutant equal to the original RTL, with eqy, with the equivalence passes of
Yosys, or by synthesizing the mutated module and checking that netlist against
the original. Only a finished proof passes.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shlex
import shutil
import subprocess
import sys

FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "note"]

# operator list, tried in order after a seeded shuffle
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", None),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r">=", ">"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"\^", "|"),
    (r"(?<![&|])&(?![&])", "|"),
]

CONTROL_WORDS = re.compile(r"\b(if|case|state|valid|ready|done|busy|stall|count|ptr|en|enable|last|first)\w*")
SKIP = re.compile(r"^\s*(//|`|module\b|endmodule|import\b|input\b|output\b|parameter\b|localparam\b|typedef\b|"
                  r"logic\b|end\b|begin\b|else\b|endcase|endfunction|function\b|assert|a_\w+:|property|default:)")


def candidate_lines(units):
    lines = []
    for unit in units:
        folder = os.path.join("rtl", unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv"):
                continue
            path = os.path.join(folder, name)
            in_assertions = False
            with open(path) as handle:
                for number, text in enumerate(handle, 1):
                    if "`ifndef SYNTHESIS" in text:
                        in_assertions = True
                    if in_assertions:
                        if "`endif" in text:
                            in_assertions = False
                        continue
                    stripped = text.split("//", 1)[0].rstrip()
                    if not stripped.strip() or SKIP.match(stripped):
                        continue
                    if not any(re.search(pattern, stripped) for pattern, _ in OPERATORS):
                        continue
                    # a flipped reset test makes a flop that synthesis refuses, never a live fault
                    if "rst_ni" in stripped:
                        continue
                    kind = "control" if CONTROL_WORDS.search(stripped) else "data"
                    lines.append(dict(unit=unit, file=path, line=number, kind=kind, text=stripped))
    return lines


def shuffled(items, seed):
    data = "\n".join(str(index) for index in range(len(items))) + "\n"
    source = f"<(yes {seed})"
    result = subprocess.run(["bash", "-c", f"shuf --random-source={source}"], input=data, text=True,
                            capture_output=True, check=True)
    return [items[int(word)] for word in result.stdout.split()]


def mutate(text, seed_index):
    order = list(range(len(OPERATORS)))
    order = order[seed_index % len(order):] + order[:seed_index % len(order)]
    for index in order:
        pattern, replacement = OPERATORS[index]
        match = re.search(pattern, text)
        if not match:
            continue
        if replacement is None:
            # a nonblocking assignment is no operator, a less-or-equal is
            if re.match(r"^\s*[\w\[\]\.:+ ]+\s*<=", text) and text.count("<=") == 1:
                continue
            replacement = "<"
        new = text[:match.start()] + replacement + text[match.end():]
        if new != text:
            return new
    return None


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(path, rows):
    with open(path, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow({key: row.get(key, "") for key in FIELDS})


def draw(arguments):
    rows = read_table(arguments.table)
    taken = {(row["file"], row["line"]) for row in rows}
    units = arguments.units.split(",")
    tests = dict(item.split("=", 1) for item in arguments.tests.split(","))
    pool = [line for line in candidate_lines(units) if (line["file"], str(line["line"])) not in taken]
    control = shuffled([line for line in pool if line["kind"] == "control"], arguments.seed)
    data = shuffled([line for line in pool if line["kind"] == "data"], arguments.seed + 1)
    wanted_control = {"half": arguments.count // 2, "control": arguments.count, "data": 0}[arguments.kind]
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    added = 0
    for lines, wanted in ((control, wanted_control), (data, arguments.count - wanted_control)):
        taken_here = 0
        for index, line in enumerate(lines):
            if taken_here == wanted:
                break
            new = mutate(line["text"], arguments.seed + index)
            if new is None:
                continue
            rows.append(dict(id=next_id, unit=line["unit"], file=line["file"], line=line["line"],
                             kind=line["kind"], old=line["text"].strip(), new=new.strip(),
                             test=tests.get(line["unit"], ""), note=""))
            next_id += 1
            taken_here += 1
        added += taken_here
    write_table(arguments.table, rows)
    print(f"{added} mutants drawn, table has {len(rows)} rows")
    return 0


def make_copy(row, workdir):
    shutil.rmtree(workdir, ignore_errors=True)
    os.makedirs(workdir)
    shutil.copytree("rtl", os.path.join(workdir, "rtl"))
    for name in ("dv", "scripts", "doc"):
        os.symlink(os.path.abspath(name), os.path.join(workdir, name))
    path = os.path.join(workdir, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or row["old"] not in lines[number - 1]:
        # the line may have moved since the draw; follow it only when its text is unique
        places = [index + 1 for index, text in enumerate(lines) if row["old"] in text]
        if len(places) != 1:
            return None
        number = places[0]
    shutil.copyfile(path, path + ".orig")
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.writelines(lines)
    return path


def run_one(row, arguments, template, lint_template, tests):
    workdir = os.path.join(arguments.workdir, f"m{int(row['id']):03d}")
    if make_copy(row, workdir) is None:
        return row, "line gone"

    test = tests.get(row["test"])
    if test is None:
        return row, "no such test"
    log = os.path.join(workdir, "run.log")
    lint = lint_template.format(filelist=test["filelist"], top=test["top"])
    with open(log, "w") as out:
        built = subprocess.run(shlex.split(lint), cwd=workdir, stdout=out, stderr=subprocess.STDOUT)
    for check in arguments.elab:
        if built.returncode != 0:
            break
        with open(log, "a") as out:
            built = subprocess.run(shlex.split(check), cwd=workdir, stdout=out, stderr=subprocess.STDOUT)
    if built.returncode != 0:
        return row, "does not build"
    command = template.format(filelist=test["filelist"], top=test["top"], seed=test["seed"],
                              args=" ".join(shlex.quote(word) for word in test["args"]))
    try:
        with open(log, "a") as out:
            result = subprocess.run(shlex.split(command), cwd=workdir, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=arguments.timeout)
    except subprocess.TimeoutExpired:
        return row, "survived (wall-clock time-out)"
    with open(log, errors="replace") as handle:
        text = handle.read()
    if result.returncode != 0 or f"PASS {row['test'].split('@')[0]}" not in text:
        return row, "killed"
    return row, "survived"


def run(arguments):
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    from run_tests import parse_list

    template = os.environ.get("SIM_TEMPLATE")
    lint_template = os.environ.get("SIM_LINT_TEMPLATE")
    if not template or not lint_template:
        sys.exit("SIM_TEMPLATE and SIM_LINT_TEMPLATE must be set")
    rows = read_table(arguments.table)
    with open(arguments.units) as handle:
        active = {word.strip() for word in handle.read().split() if word.strip()}
    tests = {test["name"]: test for test in parse_list(arguments.tests)}
    selected = [row for row in rows if row["unit"] in active]
    if arguments.ids:
        wanted = {word.strip() for word in arguments.ids.split(",")}
        selected = [row for row in selected if row["id"] in wanted]
    if not selected:
        sys.exit("no mutant of an active unit")
    os.makedirs(arguments.workdir, exist_ok=True)
    killed = survived = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = [pool.submit(run_one, row, arguments, template, lint_template, tests) for row in selected]
        for future in concurrent.futures.as_completed(futures):
            row, verdict = future.result()
            settled = row["note"].startswith(("waived", "equivalent"))
            if verdict == "killed":
                killed += 1
            elif settled and verdict == "survived":
                verdict += ", " + row["note"].split(":", 1)[0]
                killed += 1
            else:
                survived += 1
            print(f"mutant {int(row['id']):3d} {row['unit']:8s} {row['file']}:{row['line']:5s} {verdict}",
                  flush=True)
    print(f"{killed} passed, {survived} failed")
    return 1 if survived else 0


EQUIV_TEMPLATE = """[gold]
read_slang {gold} --top {module} -DSYNTHESIS
prep -top {module}
memory_map
flatten

[gate]
read_slang {gate} --top {module} -DSYNTHESIS
prep -top {module}
memory_map
flatten

[strategy sat]
use sat
depth 5
"""


# each side is elaborated by slang and reduced to the proved module, with its RAMs cut out; the
# split of rate recovery unrolls past the default loop limit
YOSYS_SIDE = """read_slang {files} --top {top} -DSYNTHESIS --keep-hierarchy --unroll-limit 100000
hierarchy -top {module}
setattr -mod -unset keep_hierarchy
proc
{cut}flatten
{expose}async2sync
opt_clean
tee -q -o {side}.outputs select -list o:*
rename {module} {side}
write_rtlil {side}.il
design -reset
"""

# a cut RAM keeps only its pins, so its read data become inputs shared by both sides and every
# other pin, tied ones included, an output to compare
YOSYS_CUT = """setattr -set keep 1 -set mnc_cut_in 1 {box}*/i:*
setattr -set keep 1 -set mnc_cut_out 1 {box}*/o:*
delete {box}*/c:* {box}*/m:*
"""

YOSYS_EXPOSE = """expose -input a:mnc_cut_out
expose a:mnc_cut_in
"""

YOSYS_PROOF = """read_rtlil gold.il
read_rtlil gate.il
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct -icells
equiv_induct
equiv_simple
equiv_status -assert
"""


def equiv(arguments):
    rows = {row["id"]: row for row in read_table(arguments.table)}
    row = rows[str(arguments.id)]
    copy = os.path.abspath(os.path.join(arguments.workdir, f"e{int(row['id']):03d}"))
    mutated = make_copy(row, copy)
    if mutated is None:
        sys.exit(f"mutant {row['id']}: line gone")
    gate = []
    for filelist in arguments.lists.split(","):
        with open(filelist) as handle:
            gate += [os.path.join(copy, word) for word in handle.read().split() if word.endswith(".sv")]
    files = [path + ".orig" if path == mutated else path for path in gate]
    folder = os.path.abspath(os.path.join(arguments.workdir, f"equiv{int(row['id']):03d}"))
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    if arguments.checker == "netlist":
        result = prove_netlist(arguments, folder, files, gate)
    elif arguments.checker == "yosys":
        if any(os.path.basename(mutated) == box + ".sv" for box in arguments.cut):
            sys.exit(f"mutant {row['id']}: a RAM that is cut out cannot hold the mutant")
        result = prove_yosys(arguments, folder, files, gate)
    else:
        result = prove_eqy(arguments, folder, files, gate)
    verdict = "equivalent" if result.returncode == 0 else f"not proved (exit {result.returncode})"
    print(f"mutant {row['id']}: {verdict}", flush=True)
    return 0 if result.returncode == 0 else 1


def prove_eqy(arguments, folder, files, gate):
    config = os.path.join(folder, "proof.eqy")
    with open(config, "w") as handle:
        handle.write(EQUIV_TEMPLATE.format(gold=" ".join(files), gate=" ".join(gate), module=arguments.module))
        # nets whose width the mutant changed cannot be matched by name, so they are left to the outputs
        if arguments.nomatch:
            handle.write(f"\n[match {arguments.module}]\n")
            for pattern in arguments.nomatch:
                handle.write(f"gold-nomatch {pattern}\ngate-nomatch {pattern}\n")
    result = subprocess.run(["eqy", "-f", "-j", str(arguments.jobs), "proof.eqy"], cwd=folder,
                            capture_output=True, text=True)
    with open(os.path.join(folder, "eqy.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    return result


def prove_yosys(arguments, folder, files, gate):
    # a module below the top is named by slang after its instance path, for example u_buf of mnc_ratrec
    top = arguments.within.split(".")[0] if arguments.within else arguments.module
    module = f"{arguments.module}${arguments.within}" if arguments.within else arguments.module
    cut = "".join(YOSYS_CUT.format(box=box) for box in arguments.cut)
    expose = YOSYS_EXPOSE if arguments.cut else ""
    with open(os.path.join(folder, "sides.ys"), "w") as handle:
        for side, paths in (("gold", files), ("gate", gate)):
            handle.write(YOSYS_SIDE.format(files=" ".join(paths), top=top, module=module, side=side, cut=cut,
                                           expose=expose))
    with open(os.path.join(folder, "proof.ys"), "w") as handle:
        handle.write(YOSYS_PROOF)
    result = subprocess.run(["yosys", "-q", "-l", "sides.log", "sides.ys"], cwd=folder, capture_output=True,
                            text=True)
    if result.returncode == 0:
        result = subprocess.run(["yosys", "-q", "-l", "proof.log", "proof.ys"], cwd=folder, capture_output=True,
                                text=True)
    with open(os.path.join(folder, "yosys.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    if result.returncode != 0:
        print((result.stdout + result.stderr)[-3000:], end="")
        return result
    # an output bit that equiv_make skips as undriven would go unchecked
    with open(os.path.join(folder, "gold.outputs")) as handle:
        outputs = {line.strip().split("/", 1)[-1] for line in handle if line.strip()}
    with open(os.path.join(folder, "proof.log")) as handle:
        log = handle.read()
    skipped = set(re.findall(r"Skipping signal bit (\S+?)_g(?:old|ate)(?=[\s:\[])", log))
    if skipped & outputs or "Equivalence successfully proven!" not in log:
        print(f"outputs left unchecked or no proof: {sorted(skipped & outputs)}")
        result.returncode = 1
    else:
        print("\n".join(line.strip() for line in log.splitlines()
                        if line.strip().startswith(("Found", "Proved", "Of those", "Equivalence"))))
    return result


def prove_netlist(arguments, folder, files, gate):
    # the mutated module is synthesized and proved equal to the original RTL of the same module
    template = os.environ.get("EQUIV_TEMPLATE")
    if not template:
        sys.exit("EQUIV_TEMPLATE must be set")
    lists = {}
    for name, paths in (("gold", files), ("gate", gate)):
        lists[name] = os.path.join(folder, f"{name}.f")
        with open(lists[name], "w") as handle:
            handle.write("\n".join(paths) + "\n")
    command = template.format(folder=os.path.join(folder, "run"), module=arguments.module,
                              gold=lists["gold"], gate=lists["gate"])
    result = subprocess.run(shlex.split(command), capture_output=True, text=True)
    with open(os.path.join(folder, "proof.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    print(result.stdout + result.stderr, end="")
    return result


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--table", required=True)
    draw_parser.add_argument("--units", required=True)
    draw_parser.add_argument("--tests", required=True, help="unit=test,...")
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--kind", choices=["half", "control", "data"], default="half",
                             help="replacement draws keep the kind of the rows they replace")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--table", required=True)
    run_parser.add_argument("--units", required=True, help="file listing the units whose mutants run")
    run_parser.add_argument("--tests", default="dv/tests.list")
    run_parser.add_argument("--workdir", required=True)
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("--timeout", type=int, default=300)
    run_parser.add_argument("--ids", default="", help="only these rows, comma separated")
    run_parser.add_argument("--elab", action="append", default=[],
                            help="a further build check of the copy, such as lint or the synthesis read")
    equiv_parser = commands.add_parser("equiv")
    equiv_parser.add_argument("--table", required=True)
    equiv_parser.add_argument("--id", type=int, required=True)
    equiv_parser.add_argument("--module", required=True)
    equiv_parser.add_argument("--lists", required=True, help="file lists, comma separated")
    equiv_parser.add_argument("--workdir", required=True)
    equiv_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    equiv_parser.add_argument("--checker", choices=["eqy", "yosys", "netlist"], default="eqy",
                              help="eqy or the equivalence passes of Yosys on the RTL, or the synthesized "
                              "mutant against the original RTL")
    equiv_parser.add_argument("--within", default="",
                              help="instance path of the module below the elaborated top, for example mnc_ratrec.u_buf")
    equiv_parser.add_argument("--cut", action="append", default=[],
                              help="RAM wrapper whose instances are cut out of a Yosys proof")
    equiv_parser.add_argument("--nomatch", action="append", default=[],
                              help="net pattern left unmatched, for a mutant that changes a width")
    arguments = parser.parse_args()
    if arguments.command == "draw":
        return draw(arguments)
    if arguments.command == "equiv":
        return equiv(arguments)
    return run(arguments)


if __name__ == "__main__":
    sys.exit(main())
