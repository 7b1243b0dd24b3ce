#!/usr/bin/env python3
"""Shell netlist of a module, its own logic without its lanes."""

import argparse
import json
import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))
import synth  # noqa: E402

# Lanes boxed besides those of make synth, where the tree has them
MORE_BOXES = ["msl_eq_adder_tree", "msl_cdc_ted_term"]
STD_SUFFIX = "_ASAP7_75t_R"
TIE_CELLS = {"TIEHIx1" + STD_SUFFIX, "TIELOx1" + STD_SUFFIX}

TOKEN = re.compile(r"""
    (?P<space>\s+|/\*.*?\*/|//[^\n]*)
  | (?P<name>\\\S+|[A-Za-z_][A-Za-z0-9_$]*)
  | (?P<const>\d+'[bB][01xzXZ]+)
  | (?P<number>-?\d+)
  | (?P<punct>[()\[\]{}:;,.=])
""", re.X | re.S)


class Parser:
    """Reader of the structural Verilog that write_verilog -noattr -noexpr gives."""

    def __init__(self, path):
        self.path = path
        self.text = open(path).read()
        self.pos = 0
        self.advance()

    def fail(self, message):
        line = self.text.count("\n", 0, self.start) + 1
        sys.exit(f"{self.path}:{line}: {message} at {self.text[self.start:self.start + 60]!r}")

    def advance(self):
        while True:
            self.start = self.pos
            if self.pos == len(self.text):
                self.kind, self.word = "end", ""
                return
            match = TOKEN.match(self.text, self.pos)
            if not match:
                self.fail("unknown token")
            self.pos = match.end()
            if match.lastgroup != "space":
                self.kind, self.word = match.lastgroup, match.group()
                return

    def take(self, kind=None, word=None):
        if (kind and self.kind != kind) or (word and self.word != word):
            self.fail(f"expected {word or kind}")
        taken = self.word
        self.advance()
        return taken

    def modules(self):
        found = {}
        while self.kind != "end":
            module = self.module()
            found[module["name"]] = module
        return found

    def module(self):
        self.take("name", "module")
        module = {"name": self.take("name"), "header": [], "dirs": {}, "ranges": {},
                  "decls": [], "assigns": [], "cells": []}
        self.take("punct", "(")
        while self.word != ")":
            module["header"].append(self.take("name"))
            if self.word == ",":
                self.advance()
        self.take("punct", ")")
        self.take("punct", ";")
        while self.word != "endmodule":
            start = self.start
            if self.word in ("input", "output", "inout", "wire"):
                self.declaration(module)
                module["decls"].append(self.text[start:self.start])
            elif self.word == "assign":
                self.advance()
                left = self.bits(module)
                self.take("punct", "=")
                right = self.bits(module)
                self.take("punct", ";")
                if len(left) != len(right):
                    self.fail("assign of unequal widths")
                module["assigns"].append((left, right, self.text[start:self.start]))
            elif self.kind == "name":
                module["cells"].append(self.cell(module) + (self.text[start:self.start],))
            else:
                self.fail("unknown statement")
        self.advance()
        return module

    def declaration(self, module):
        kind = self.take("name")
        if self.word == "signed":
            self.advance()
        bounds = None
        if self.word == "[":
            self.advance()
            first = int(self.take("number"))
            self.take("punct", ":")
            bounds = (first, int(self.take("number")))
            self.take("punct", "]")
        name = self.take("name")
        self.take("punct", ";")
        if kind != "wire":
            module["dirs"][name] = kind
        if module["ranges"].get(name, bounds) != bounds:
            self.fail(f"{name} declared with two ranges")
        module["ranges"][name] = bounds

    def cell(self, module):
        cell_type = self.take("name")
        name = self.take("name")
        pins = []
        self.take("punct", "(")
        while self.word != ")":
            self.take("punct", ".")
            pin = self.take("name")
            self.take("punct", "(")
            pins.append((pin, self.bits(module) if self.word != ")" else []))
            self.take("punct", ")")
            if self.word == ",":
                self.advance()
        self.take("punct", ")")
        self.take("punct", ";")
        return cell_type, name, pins

    def bits(self, module):
        """Bits of one expression, most significant first."""
        if self.word == "{":
            self.advance()
            bits = self.bits(module)
            while self.word == ",":
                self.advance()
                bits += self.bits(module)
            self.take("punct", "}")
            return bits
        if self.kind == "const":
            width, digits = self.take().split("'")
            width = int(width)
            digits = digits[1:].lower()
            pad = digits[0] if digits[0] in "xz" else "0"
            digits = (pad * width + digits)[-width:]
            return [("'", digit) for digit in digits]
        name = self.take("name")
        if name not in module["ranges"]:
            self.fail(f"undeclared {name}")
        bounds = module["ranges"][name] or (0, 0)
        if self.word == "[":
            self.advance()
            first = last = int(self.take("number"))
            if self.word == ":":
                self.advance()
                last = int(self.take("number"))
            self.take("punct", "]")
            if not all(min(bounds) <= index <= max(bounds) for index in (first, last)):
                self.fail(f"select outside {name}")
        else:
            first, last = bounds
        step = 1 if last >= first else -1
        return [(name, index) for index in range(first, last + step, step)]


class Nets:
    """Union of the bits that assigns join."""

    def __init__(self):
        self.parent = {}

    def find(self, bit):
        root = bit
        while self.parent.get(root, root) != root:
            root = self.parent[root]
        while bit != root:
            self.parent[bit], bit = root, self.parent.get(bit, root)
        return root

    def join(self, first, second):
        first, second = self.find(first), self.find(second)
        if first != second:
            self.parent[first] = second


def reference(module, bit):
    name, index = bit
    text = name + " " if name.startswith("\\") else name
    return text if module["ranges"][name] is None else f"{text}[{index}]"


def mangle(name):
    return re.sub(r"[^A-Za-z0-9]+", "_", name).strip("_")


def cut(module, lane_types, directions):
    """Replace the lane instances of a module by ports and tally what was cut."""
    nets = Nets()
    for left, right, _ in module["assigns"]:
        for pair in zip(left, right):
            nets.join(*pair)

    # Mark each net with what it reaches besides lanes
    reaches = {}
    for left, right, _ in module["assigns"]:
        for bit in left + right:
            if bit[0] == "'":
                reaches.setdefault(nets.find(bit), set()).add("tie")
    for name in module["dirs"]:
        for bit in bits_of(module, name):
            reaches.setdefault(nets.find(bit), set()).add("clock" if name == "clk" else "port")
    for cell_type, name, pins, _ in module["cells"]:
        if cell_type in lane_types:
            continue
        if not (cell_type.endswith(STD_SUFFIX) or cell_type.startswith("fake")):
            sys.exit(f"{name} is of the unknown type {cell_type}")
        mark = "tie" if cell_type in TIE_CELLS else "logic"
        for _, bits in pins:
            for bit in bits:
                reaches.setdefault(nets.find(bit), set()).add("tie" if bit[0] == "'" else mark)

    # Give each lane output that meets logic or a port a port of its own, and each net that feeds
    # lane inputs one port. The fan-out of such a net to its lanes is set by the lane placement,
    # which only the parent has, so the shell ends the net at one pin.
    ports = []
    shared = set()
    tally = {"lanes": 0, "dropped": 0, "tied": 0, "clock": 0, "shared": 0}
    for cell_type, name, pins, _ in module["cells"]:
        if cell_type not in lane_types:
            continue
        tally["lanes"] += 1
        lane_dirs = directions[lane_types[cell_type]]
        for pin, bits in pins:
            direction = lane_dirs.get(pin)
            if direction not in ("input", "output"):
                sys.exit(f"pin {pin} of {name} ({lane_types[cell_type]}) has no direction")
            for offset, bit in enumerate(bits):
                found = {"tie"} if bit[0] == "'" else reaches.get(nets.find(bit), set())

                # Leave the clock pins of the lanes to the parent's clock tree. Port buffering
                # would put a buffer on a clock net that drives ports, and CTS skips such a net.
                if "clock" in found:
                    tally["clock"] += 1
                    continue
                if "tie" in found:
                    if direction == "output":
                        sys.exit(f"output {pin} of {name} drives a constant")
                    tally["tied"] += 1
                    continue
                if not found:
                    tally["dropped"] += 1
                    continue
                if direction == "input":
                    if nets.find(bit) in shared:
                        tally["shared"] += 1
                        continue
                    shared.add(nets.find(bit))
                port = mangle(f"{name}_{pin}")
                if len(bits) > 1:
                    port += f"_{len(bits) - 1 - offset}"
                ports.append((port, "output" if direction == "input" else "input", bit))

    names = [port for port, _, _ in ports]
    taken = set(module["ranges"])
    if len(set(names)) != len(names) or taken & set(names):
        sys.exit("two shell ports would have the same name")

    # Keep the tie cells that still drive logic or a port
    kept = []
    for cell in module["cells"]:
        if cell[0] in lane_types:
            continue
        if cell[0] in TIE_CELLS and not any(
                reaches.get(nets.find(bit), set()) & {"logic", "port"}
                for _, bits in cell[2] for bit in bits):
            continue
        kept.append(cell)
    return ports, kept, tally


def bits_of(module, name):
    bounds = module["ranges"][name] or (0, 0)
    step = 1 if bounds[1] >= bounds[0] else -1
    return [(name, index) for index in range(bounds[0], bounds[1] + step, step)]


def write_shell(path, module, ports, kept):
    lines = ["// Shell of " + module["name"].lstrip("\\"), "",
             f"module {module['name']}(" + ",\n    ".join(
                 [name + " " if name.startswith("\\") else name for name in module["header"]]
                 + [port for port, _, _ in ports]) + ");"]
    lines += ["  " + text.strip() for text in module["decls"]]
    lines += [f"  {direction} {port};" for port, direction, _ in ports]
    lines += ["  " + text.strip() for _, _, text in module["assigns"]]
    for port, direction, bit in ports:
        if direction == "output":
            lines.append(f"  assign {port} = {reference(module, bit)};")
        else:
            lines.append(f"  assign {reference(module, bit)} = {port};")
    lines += ["  " + cell[3].strip() for cell in kept]
    lines.append("endmodule")
    with open(path + ".part", "w") as handle:
        handle.write("\n".join(lines) + "\n")
    os.rename(path + ".part", path)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("module")
    parser.add_argument("--build", default="large", help="large, small or p32")
    parser.add_argument("-G", dest="params", action="append", default=[], metavar="NAME=VALUE")
    parser.add_argument("--out", default="build/shells")
    parser.add_argument("--name", help="name of the shell files, the module by default")
    parser.add_argument("--synth-limit", type=int, default=1500,
                        help="processor seconds for the synthesis run")
    parser.add_argument("--gigabytes", type=int, default=synth.GIGABYTES,
                        help="memory of the synthesis run, in GB")
    args = parser.parse_args()

    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    base = os.path.join(out, args.name or args.module)
    flow = synth.Flow(out, 1, args.synth_limit, 0, gigabytes=args.gigabytes)
    boxes = synth.BOXES + [box for box in MORE_BOXES
                           if box in flow.declared and box not in synth.BOXES]

    # Synthesize the module with its lanes as boxes, and write the boxes with their ports
    synth.log(f"synthesizing {args.module} of the {args.build} build with its lanes as boxes")
    problem = flow.run("yosys", [
        "yosys", "-q", "-l", base + ".synth.log", "-c", "syn/synth.tcl",
        "-p", f"select =A:blackbox; write_verilog -noattr -blackboxes -selected {base}.boxes.v"], {
        "MSL_FLIST": f"rtl/msl_{args.build}.f",
        "MSL_TOP": args.module,
        "MSL_PARAMS": " ".join(args.params),
        "MSL_BOXES": " ".join(boxes),
        "MSL_OUT": base + ".synth",
        "MSL_LIB_DIR": flow.lib_dir,
        "MSL_PERIOD_PS": str(synth.PERIOD_PS),
    }, base + ".synth.out")
    if problem:
        sys.exit(problem)

    # Read the netlist and the port directions of the lanes
    synth.log("reading the netlist")
    module = Parser(base + ".synth.v").modules().get(args.module)
    if module is None:
        sys.exit(f"{base}.synth.v has no module {args.module}")
    directions = {name.lstrip("\\"): box["dirs"]
                  for name, box in Parser(base + ".boxes.v").modules().items()}
    lane_types = {}
    for line in open(base + ".synth.lanes"):
        unique, lane_type = line.split()[:2]
        lane_types[unique] = lane_type
    missing = sorted(set(lane_types.values()) - set(directions))
    if missing:
        sys.exit("no ports for the lanes " + " ".join(missing))

    # Cut the lanes and write the shell
    ports, kept, tally = cut(module, lane_types, directions)
    write_shell(base + ".v", module, ports, kept)
    stat = json.load(open(base + ".synth.stat"))["modules"]["\\" + args.module]
    summary = {
        "module": args.module,
        "build": args.build,
        "cells": sum(cell[0].endswith(STD_SUFFIX) for cell in kept),
        "macros": sum(cell[0].startswith("fake") for cell in kept),
        "area": round(stat.get("area", 0.0), 1),
        "module_ports": sum(len(bits_of(module, name)) for name in module["dirs"]),
        "shell_inputs": sum(direction == "input" for _, direction, _ in ports),
        "shell_outputs": sum(direction == "output" for _, direction, _ in ports),
        "cut_instances": tally["lanes"],
        "dropped_bits": tally["dropped"],
        "tied_bits": tally["tied"],
        "clock_bits": tally["clock"],
        "shared_bits": tally["shared"],
    }
    with open(base + ".summary.json", "w") as handle:
        json.dump(summary, handle, indent=1)
    synth.log(f"{args.module}: {summary['cells']} cells, {summary['macros']} macros, "
              f"{summary['area']} um2, {summary['module_ports']} module port bits, "
              f"{len(ports)} shell ports ({summary['shell_inputs']} in, "
              f"{summary['shell_outputs']} out), {tally['lanes']} instances cut, "
              f"{tally['dropped']} lane-to-lane, {tally['tied']} tied and {tally['clock']} clock pin "
              f"bits dropped, {tally['shared']} lane inputs on a net that has a port, see {base}.v")


if __name__ == "__main__":
    main()
