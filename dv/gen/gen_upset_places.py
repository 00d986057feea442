#!/usr/bin/env python3
"""Every flop of the design as an upset place, written into a testbench include.

Yosys (read_slang) elaborates the file list with the hierarchy kept and turns
the processes into flops and memories. Each flop bit is named by the variable
that holds it, and each element of a flop array by its index. RAM models
(mnc_ram_1r1w, mnc_ram_1rw) are left to the RAM places of the injector, and
their instances are only listed and counted here. The include is committed and
must be written again after an RTL change:

    python3 dv/gen/gen_upset_places.py
"""

import argparse
import collections
import json
import os
import re
import subprocess
import sys
import tempfile

FLOP_CELLS = {"$dff", "$adff", "$aldff", "$dffe", "$adffe", "$aldffe", "$sdff", "$sdffe",
              "$sdffce", "$dffsr", "$dffsre"}
UNSUPPORTED_CELLS = {"$dlatch", "$adlatch", "$dlatchsr", "$sr", "$mem", "$mem_v2"}
RAM_MODELS = {"mnc_ram_1r1w", "mnc_ram_1rw"}
TOP_INSTANCE = "u_dut"


def elaborate(filelist, top, workdir):
    netlist = os.path.join(workdir, "design.json")
    script = os.path.join(workdir, "places.ys")
    with open(script, "w") as handle:
        handle.write(f"read_slang -D SYNTHESIS --keep-hierarchy --unroll-limit=1000000 -f {filelist} --top {top}\n")
        handle.write(f"hierarchy -top {top}\n")
        handle.write("proc\n")
        # block-local temporaries of a clocked process come out of proc as flops that drive nothing
        handle.write("opt_clean\n")
        handle.write(f"write_json {netlist}\n")
    env = dict(os.environ, TMPDIR="/tmp")
    result = subprocess.run(["yosys", "-q", "-l", os.path.join(workdir, "places.log"), script],
                            env=env)
    if result.returncode != 0:
        sys.exit(f"yosys failed, see {workdir}/places.log")
    ast = os.path.join(workdir, "ast.json")
    result = subprocess.run(["slang", "-q", "-D", "SYNTHESIS", "-f", filelist, "--top", top,
                             "--ast-json", ast, "--ast-json-detailed-types"])
    if result.returncode != 0:
        sys.exit("slang failed to write the AST")
    return netlist, ast


def instance_path(module_name, top, instance):
    """mnc_crc$mnc_top.u_crc gives u_dut.u_crc, the block's own module gives u_dut."""
    root = f"{top}.{instance}" if instance else top
    base, _, path = module_name.partition("$")
    if module_name == top:
        path = top
    if path == root:
        return TOP_INSTANCE, base
    if not path.startswith(root + "."):
        return None, base
    return TOP_INSTANCE + path[len(root):], base


def preferred_name(candidates, ports):
    """Of the names that share a flop bit, the one the flop is assigned to."""
    def rank(name):
        leaf = name.rsplit(".", 1)[-1]
        return (not leaf.endswith("_q"), name in ports, leaf.endswith("_o"), len(name), name)
    return min(candidates, key=rank)


def ranges(offsets):
    runs = []
    for offset in sorted(offsets):
        if runs and runs[-1][0] + runs[-1][1] == offset:
            runs[-1][1] += 1
        else:
            runs.append([offset, 1])
    return runs


def unit_of(path):
    parts = path.split(".")
    if len(parts) < 3:
        return "top"
    # the encode units of the codec build sit in a generate block of the top
    if parts[1].startswith("g_") and len(parts) >= 4:
        return re.sub(r"^u_", "", parts[2])
    return re.sub(r"^u_", "", parts[1])


def unpacked_dimensions(ast, top, instance):
    """The unpacked dimensions of every variable of the design, by hierarchical path."""
    nodes = {}
    dimensions = {}

    def index_nodes(node):
        if isinstance(node, dict):
            if "addr" in node:
                nodes[str(node["addr"])] = node
            for value in node.values():
                index_nodes(value)
        elif isinstance(node, list):
            for value in node:
                index_nodes(value)

    # a node written once elsewhere is named by its address and name; a type parameter is not
    # written at all, and the simulator refuses the force if it was an unpacked type
    def resolve(node):
        return nodes.get(node.split(" ", 1)[0], {}) if isinstance(node, str) else node

    def dims_of(type_node):
        type_node = resolve(type_node)
        kind = type_node.get("kind")
        if kind == "TypeAlias":
            return dims_of(type_node["target"])
        if kind == "FixedSizeUnpackedArrayType":
            first, last = re.fullmatch(r"\[(-?\d+):(-?\d+)\]", type_node["range"]).groups()
            return [(int(first), int(last))] + dims_of(type_node["elementType"])
        if kind in ("UnpackedStructType", "UnpackedUnionType", "DynamicArrayType", "QueueType",
                    "AssociativeArrayType"):
            sys.exit(f"an upset cannot be forced into a variable of type {kind}")
        return []

    def members(node, path):
        node = resolve(node)
        for member in node.get("members", []):
            kind = member.get("kind")
            name = member.get("name", "")
            if kind == "Variable":
                dimensions[f"{path}.{name}"] = dims_of(member["type"])
            elif kind == "Instance":
                members(member["body"], f"{path}.{name}")
            elif kind == "InstanceArray":
                for index, element in enumerate(m for m in member.get("members", [])
                                                if m.get("kind") == "Instance"):
                    members(element["body"], f"{path}.{name}[{index}]")
            elif kind == "GenerateBlockArray":
                blocks = [m for m in member.get("members", []) if m.get("kind") == "GenerateBlock"]
                for index, block in enumerate(blocks):
                    members(block, f"{path}.{name}[{index}]")
            elif kind == "GenerateBlock" and not member.get("isUninstantiated"):
                members(member, f"{path}.{name}" if name else path)

    with open(ast) as handle:
        tree = json.load(handle)
    index_nodes(tree)
    for member in tree["design"].get("members", []):
        if member.get("kind") == "Instance" and member.get("name") == top:
            members(member["body"], "top")
    root = f"top.{instance}" if instance else "top"
    return {TOP_INSTANCE + path[len(root):]: dims for path, dims in dimensions.items()
            if path.startswith(root + ".")}


def unpacked_elements(dims):
    """Index suffixes of every element of an unpacked array, [""] for a packed variable."""
    suffixes = [""]
    for first, last in dims:
        step = 1 if last >= first else -1
        suffixes = [f"{suffix}[{index}]" for suffix in suffixes
                    for index in range(first, last + step, step)]
    return suffixes


def collect(netlist, top, instance):
    with open(netlist) as handle:
        design = json.load(handle)["modules"]
    variables = {}
    rams = []
    unnamed = collections.Counter()
    refused = collections.Counter()
    for module_name, module in design.items():
        path, base = instance_path(module_name, top, instance)
        if path is None:
            continue
        if base in RAM_MODELS:
            for name, memory in module.get("memories", {}).items():
                rams.append((path, name, memory["size"], memory["width"]))
        for cell in module["cells"].values():
            if cell["type"] in UNSUPPORTED_CELLS:
                refused[f"{path} {cell['type']}"] += 1

        # bits of every named net
        bit_names = collections.defaultdict(list)
        for name, net in module["netnames"].items():
            if name.startswith("$"):
                continue
            for offset, bit in enumerate(net["bits"]):
                if isinstance(bit, int):
                    bit_names[bit].append((name, offset))
        ports = set(module.get("ports", {}))

        # flops, grouped by the variable that holds them
        for cell in module["cells"].values():
            if cell["type"] not in FLOP_CELLS:
                continue
            for bit in cell["connections"]["Q"]:
                names = bit_names.get(bit, [])
                if not names:
                    unnamed[path] += 1
                    continue
                name = preferred_name([n for n, _ in names], ports)
                offset = next(o for n, o in names if n == name)
                width = len(module["netnames"][name]["bits"])
                key = f"{path}.{name}"
                variables.setdefault(key, [width, set()])[1].add(offset)

        # flop arrays that Yosys kept as memories
        if base not in RAM_MODELS:
            for name, memory in module.get("memories", {}).items():
                width = memory["width"] * memory["size"]
                variables[f"{path}.{name}"] = [width, set(range(width))]
    return variables, rams, unnamed, refused


def expand(variables, dimensions):
    """One entry per element of an unpacked array, since a force takes a whole element."""
    elements = {}
    partial = []
    for path, (width, bits) in variables.items():
        if path not in dimensions:
            sys.exit(f"no type for {path} in the AST")
        suffixes = unpacked_elements(dimensions[path])
        if width % len(suffixes) != 0:
            sys.exit(f"{path}: {width} bits do not split into {len(suffixes)} elements")
        element_width = width // len(suffixes)
        if len(suffixes) == 1:
            elements[path] = [width, bits]
            continue
        if len(bits) != width:
            partial.append(path)
        for suffix in suffixes:
            elements[path + suffix] = [element_width, set(range(element_width))]
    return elements, partial


def write_include(out, variables, rams, filelist, top):
    entries = sorted(variables.items())
    widest = max(width for width, _ in variables.values())
    total = sum(len(bits) for _, bits in variables.values())
    lines = [
        f"// generated by dv/gen/gen_upset_places.py from {filelist} with top {top}, do not edit",
        "",
        f"localparam int unsigned FlopVariables = {len(entries)};",
        f"localparam int unsigned FlopBits = {total};",
        f"localparam int unsigned MaxFlopWidth = {widest};",
        f"localparam int unsigned RamModels = {len(rams)};",
        "",
        "// RAM model instances, reached through the RAM places",
    ]
    for path, name, words, width in sorted(rams):
        lines.append(f"//   {path}.{name}, {words} words of {width} bits")
    lines += [
        "",
        "// variable, unit, width, first flop bit and number of flop bits",
        "function automatic void add_flop_places(ref flop_range_t ranges[$]);",
    ]
    for index, (path, (width, bits)) in enumerate(entries):
        for low, count in ranges(bits):
            lines.append(f"  ranges.push_back('{{{index}, \"{path}\", \"{unit_of(path)}\", "
                         f"{width}, {low}, {count}}});")
    lines += [
        "endfunction",
        "",
        "logic [MaxFlopWidth-1:0] flop_value;",
        "",
        "// the flipped value must still be there after the release, or the name is not the flop's",
        "task automatic flop_flip(input int unsigned index, input int unsigned bit_index,",
        "                         output bit held, output bit known);",
        "  held  = 1'b0;",
        "  known = 1'b0;",
        "  case (index)",
    ]
    for index, (path, _) in enumerate(entries):
        target = path
        lines += [
            f"    {index}: begin",
            f"      flop_value = MaxFlopWidth'({target});",
            "      known = !$isunknown(flop_value[bit_index]);",
            "      flop_value[bit_index] = ~flop_value[bit_index];",
            f"      force {target} = type({target})'(flop_value);",
            f"      release {target};",
            f"      held = MaxFlopWidth'({target}) === flop_value;",
            "    end",
        ]
    lines += [
        "    default: $fatal(1, \"no flop variable %0d\", index);",
        "  endcase",
        "endtask",
        "",
    ]
    with open(out, "w") as handle:
        handle.write("\n".join(lines))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filelist", default="rtl/mnc_decoder.f")
    parser.add_argument("--top", default="mnc_top")
    parser.add_argument("--instance", default="",
                        help="the instance of mnc_top inside a wrapper given as --top")
    parser.add_argument("--out", default="dv/tb/mnc_tb_upset_flops.svh")
    parser.add_argument("--workdir", default="build/upset_places")
    parser.add_argument("--reuse", action="store_true",
                        help="take the netlist and AST of an earlier run in the work folder")
    arguments = parser.parse_args()

    os.makedirs(arguments.workdir, exist_ok=True)
    if arguments.reuse:
        netlist = os.path.join(arguments.workdir, "design.json")
        ast = os.path.join(arguments.workdir, "ast.json")
    else:
        netlist, ast = elaborate(arguments.filelist, arguments.top, arguments.workdir)
    variables, rams, unnamed, refused = collect(netlist, arguments.top, arguments.instance)
    if refused:
        for name, count in sorted(refused.items()):
            print(f"cell the injector cannot reach: {name} ({count})")
        sys.exit(1)
    if unnamed:
        for path, count in sorted(unnamed.items()):
            print(f"{count} flop bits without a name in {path}")
        sys.exit(1)
    if not variables or not rams:
        sys.exit("no flops or no RAM models found")
    variables, partial = expand(variables, unpacked_dimensions(ast, arguments.top, arguments.instance))
    for path in partial:
        print(f"note: only part of {path} is flops, every element is drawn with its whole width")
    write_include(arguments.out, variables, rams, arguments.filelist, arguments.top)
    units = collections.Counter()
    for path, (_, bits) in variables.items():
        units[unit_of(path)] += len(bits)
    print(f"{len(variables)} flop variables, {sum(units.values())} flop bits, "
          f"{len(rams)} RAM models, written to {arguments.out}")
    for unit, bits in sorted(units.items()):
        print(f"  {unit}: {bits} flop bits")


if __name__ == "__main__":
    main()
