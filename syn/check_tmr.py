#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict

DESCRIPTION = """\
Check a gate-level Verilog netlist for the triplicated registers. Every bit must
be held by three distinct flops, one in each copy, with three distinct output
nets that are read and meet in one cell within a few levels of logic (the voter
or the disagreement check). A missing copy, a shared flop or net, an unread copy,
a parse error or an empty result is a failure.
"""

EPILOG = """\
expected bits:
  N counts the bits that the register map of the interface specification holds
  in three copies, never the bits found in the RTL. A writable register counts
  its width once, or twice where its value in force waits in a staging register
  for a buffer reset or a link reset. The default build gives

    register             width  held as            bits
    Enable                   3  staged, active        6
    OutLanes                 4  staged, active        8
    RefLatency               4  staged, active        8
    LockGood                 4                        4
    LockBad                  4                        4
    Mode                     6                        6
    BcCount                  5                        5
    RptPeriod                8                        8
    Reservation[m]           9  staged, active   3 x 18
    Cap[m]                   9  staged, active   3 x 18
    Mask[m]                 48                   3 x 48
    Gain[i]                 12                 144 x 12
    Threshold[i]            22                 144 x 22
    total                                          5197

  so N = 5197, held by 15591 copy flops.

copies:
  A copy flop is found by its instance path, with levels joined by '.', matched
  against --copy-pattern (groups register, copy and bit). The suffix of a flop
  name from the first '$' on, and a '_reg' ending, are ignored.
"""

DEFAULT_COPY_PATTERN = r"^(?:(?P<register>.+)\.)?g_copy\[(?P<copy>\d+)\]\.u_copy\.(?P<bit>.+)$"
DEFAULT_FLOP_PATTERN = r"(?i)(^|_)s?df"
DEFAULT_OUTPUT_PINS = "Y,X,Z,ZN,Q,QN,Q_N,CO,S,SUM,COUT,HI,LO,L_HI,L_LO,GCLK"
COPIES = 3
REACH_LIMIT = 5000  # cells, bounds the search through wide read multiplexers
SHOWN_PROBLEMS = 20

TOKEN = re.compile(
    r"""
    (?P<space>\s+)
  | (?P<comment>//[^\n]*|/\*.*?\*/)
  | (?P<attribute>\(\*.*?\*\))
  | (?P<escaped>\\\S+)
  | (?P<number>\d*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|\d+)
  | (?P<name>[A-Za-z_][A-Za-z0-9_$]*)
  | (?P<symbol>[()\[\]{}:;,.=#])
  | (?P<other>.)
""",
    re.VERBOSE | re.DOTALL,
)

DIRECTIONS = ("input", "output", "inout")
NET_KINDS = ("wire", "tri", "wand", "wor", "reg", "logic", "supply0", "supply1")


class NetlistError(Exception):
    pass


class Module:
    def __init__(self, name):
        self.name = name
        self.ports = []
        self.direction = {}
        self.ranges = {}
        self.supplies = {}
        self.assigns = []
        self.instances = []


def tokenize(text):
    tokens = []
    for match in TOKEN.finditer(text):
        kind = match.lastgroup
        if kind in ("space", "comment", "attribute"):
            continue
        if kind == "other":
            line = text.count("\n", 0, match.start()) + 1
            raise NetlistError(f"line {line}: unexpected character {match.group()!r}")
        value = match.group()
        if kind == "escaped":
            value = value[1:]
            kind = "name"
        tokens.append((kind, value, match.start()))
    return tokens


def constant_bits(text):
    text = text.replace(" ", "").replace("_", "").lower()
    if "'" not in text:
        return [c for c in format(int(text), "032b")]
    width_text, rest = text.split("'", 1)
    rest = rest.lstrip("s")
    base, digits = rest[0], rest[1:]
    if base == "d":
        bits = list(format(int(digits), "b"))
    else:
        per_digit = {"b": 1, "o": 3, "h": 4}[base]
        bits = []
        for digit in digits:
            if digit in "xz?":
                bits.extend(["x"] * per_digit)
            else:
                bits.extend(format(int(digit, 16), "b").zfill(per_digit))
    width = int(width_text) if width_text else max(len(bits), 32)
    if len(bits) < width:
        fill = "x" if bits and bits[0] == "x" else "0"
        bits = [fill] * (width - len(bits)) + bits
    return bits[len(bits) - width :]


class Parser:
    def __init__(self, text):
        self.text = text
        self.tokens = tokenize(text)
        self.index = 0

    def fail(self, message):
        if self.index < len(self.tokens):
            position = self.tokens[self.index][2]
            line = self.text.count("\n", 0, position) + 1
            found = self.tokens[self.index][1]
        else:
            line, found = "end", "end of file"
        raise NetlistError(f"line {line}: {message}, found {found!r}")

    def peek(self, offset=0):
        position = self.index + offset
        if position < len(self.tokens):
            return self.tokens[position][1]
        return None

    def take(self, expected=None):
        if self.index >= len(self.tokens):
            self.fail(f"expected {expected or 'more text'}")
        value = self.tokens[self.index][1]
        if expected is not None and value != expected:
            self.fail(f"expected {expected!r}")
        self.index += 1
        return value

    def take_name(self):
        if self.index >= len(self.tokens) or self.tokens[self.index][0] != "name":
            self.fail("expected a name")
        return self.take()

    def take_int(self):
        if self.index >= len(self.tokens) or self.tokens[self.index][0] != "number":
            self.fail("expected a number")
        return int(self.take())

    def skip_group(self):
        self.take("(")
        depth = 1
        while depth:
            value = self.take()
            depth += {"(": 1, ")": -1}.get(value, 0)

    def parse(self):
        modules = {}
        while self.index < len(self.tokens):
            module = self.parse_module()
            modules[module.name] = module
        if not modules:
            raise NetlistError("no module in the netlist")
        return modules

    # MODULE
    def parse_module(self):
        if self.peek() not in ("module", "macromodule"):
            self.fail("expected module")
        self.take()
        module = Module(self.take_name())
        if self.peek() == "#":
            self.take()
            self.skip_group()
        if self.peek() == "(":
            self.parse_port_list(module)
        self.take(";")
        while self.peek() != "endmodule":
            keyword = self.peek()
            if keyword is None:
                self.fail("expected endmodule")
            if keyword in DIRECTIONS or keyword in NET_KINDS:
                self.parse_declaration(module)
                self.take(";")
            elif keyword == "assign":
                self.parse_assign(module)
            elif self.tokens[self.index][0] == "name" and keyword not in ("module", "endmodule"):
                self.parse_instances(module)
            else:
                self.fail("unexpected statement")
        self.take("endmodule")
        return module

    def parse_port_list(self, module):
        self.take("(")
        if self.peek() == ")":
            self.take()
            return
        while True:
            if self.peek() in DIRECTIONS:
                self.parse_declaration(module, in_header=True)
            else:
                module.ports.append(self.take_name())
            if self.peek() == ")":
                self.take()
                return
            self.take(",")

    def parse_range(self):
        self.take("[")
        msb = self.take_int()
        self.take(":")
        lsb = self.take_int()
        self.take("]")
        return (msb, lsb)

    def parse_declaration(self, module, in_header=False):
        keyword = self.take()
        direction = keyword if keyword in DIRECTIONS else None
        while self.peek() in NET_KINDS or self.peek() == "signed":
            kind = self.take()
            if kind in ("supply0", "supply1"):
                keyword = kind
        width = self.parse_range() if self.peek() == "[" else None
        while True:
            name = self.take_name()
            if self.peek() == "[":
                self.fail("arrays of nets are not taken")
            if direction:
                module.direction[name] = direction
                if in_header:
                    module.ports.append(name)
            if width is not None:
                module.ranges[name] = width
            if keyword in ("supply0", "supply1"):
                module.supplies[name] = keyword[-1]
            if self.peek() != ",":
                return
            if in_header and self.peek(1) in DIRECTIONS:
                return
            self.take(",")

    def parse_assign(self, module):
        self.take("assign")
        while True:
            target = self.parse_expression()
            self.take("=")
            source = self.parse_expression()
            module.assigns.append((target, source))
            if self.peek() == ";":
                self.take()
                return
            self.take(",")

    def parse_instances(self, module):
        cell_type = self.take_name()
        if self.peek() == "#":
            self.take()
            self.skip_group()
        while True:
            name = self.take_name()
            if self.peek() == "[":
                self.fail("arrays of instances are not taken")
            connections = self.parse_connections()
            module.instances.append((cell_type, name, connections))
            if self.peek() == ";":
                self.take()
                return
            self.take(",")

    def parse_connections(self):
        self.take("(")
        named = {}
        ordered = []
        if self.peek() == ")":
            self.take()
            return named
        while True:
            if self.peek() == ".":
                self.take()
                pin = self.take_name()
                self.take("(")
                named[pin] = None if self.peek() == ")" else self.parse_expression()
                self.take(")")
            else:
                ordered.append(self.parse_expression())
            if self.peek() == ")":
                self.take()
                break
            self.take(",")
        if ordered and named:
            self.fail("ports connected both by name and by order")
        return ordered if ordered else named

    # EXPRESSION
    def parse_expression(self):
        value = self.peek()
        if value == "{":
            self.take()
            if self.tokens[self.index][0] == "number" and self.peek(1) == "{":
                count = self.take_int()
                self.take("{")
                inner = self.parse_concat_items()
                self.take("}")
                self.take("}")
                return inner * count
            items = self.parse_concat_items()
            self.take("}")
            return items
        kind = self.tokens[self.index][0] if self.index < len(self.tokens) else None
        if kind == "number":
            return [("const", bit) for bit in constant_bits(self.take())]
        if kind == "name":
            name = self.take()
            if self.peek() == "[":
                self.take("[")
                msb = self.take_int()
                lsb = msb
                if self.peek() == ":":
                    self.take()
                    lsb = self.take_int()
                self.take("]")
                return [("select", name, msb, lsb)]
            return [("whole", name)]
        self.fail("expected an expression")
        return []

    def parse_concat_items(self):
        items = []
        while True:
            items.extend(self.parse_expression())
            if self.peek() != ",":
                return items
            self.take(",")


def read_liberty(paths):
    flops = set()
    outputs = defaultdict(set)
    cell_pattern = re.compile(r"^\s*cell\s*\(\s*\"?([^\s\")]+)\"?\s*\)")
    pin_pattern = re.compile(r"^\s*pin\s*\(\s*\"?([^\s\")]+)\"?\s*\)")
    direction_pattern = re.compile(r"^\s*direction\s*:\s*\"?(\w+)\"?")
    ff_pattern = re.compile(r"^\s*ff\s*\(")
    for path in paths:
        cell = None
        pin = None
        with open(path, encoding="utf-8", errors="replace") as handle:
            for line in handle:
                match = cell_pattern.match(line)
                if match:
                    cell, pin = match.group(1), None
                    continue
                if cell is None:
                    continue
                match = pin_pattern.match(line)
                if match:
                    pin = match.group(1)
                    continue
                match = direction_pattern.match(line)
                if match and pin is not None and match.group(1) == "output":
                    outputs[cell].add(pin)
                    continue
                if ff_pattern.match(line):
                    flops.add(cell)
    if not outputs:
        raise NetlistError(f"no cell found in {', '.join(paths)}")
    return flops, outputs


class Design:
    def __init__(self, modules, top):
        self.modules = modules
        self.parent = []
        self.constants = {}
        self.cells = []
        self.flatten(top)

    def new_net(self):
        self.parent.append(len(self.parent))
        return len(self.parent) - 1

    def find(self, net):
        root = net
        while self.parent[root] != root:
            root = self.parent[root]
        while self.parent[net] != root:
            self.parent[net], net = root, self.parent[net]
        return root

    def join(self, first, second):
        first, second = self.find(first), self.find(second)
        if first != second:
            self.parent[second] = first

    def constant(self, bit):
        if bit not in self.constants:
            self.constants[bit] = self.new_net()
        return self.constants[bit]

    def flatten(self, top):
        top_module = self.modules[top]
        self.visit(top_module, "", {})

    def visit(self, module, path, bound):
        nets = dict(bound)

        def net(name, index):
            key = (name, index)
            if key not in nets:
                if name in module.supplies:
                    nets[key] = self.constant(module.supplies[name])
                else:
                    nets[key] = self.new_net()
            return nets[key]

        def indexes(name):
            if name in module.ranges:
                msb, lsb = module.ranges[name]
                step = -1 if msb >= lsb else 1
                return list(range(msb, lsb + step, step))
            return [None]

        def expand(items):
            bits = []
            for item in items:
                if item[0] == "const":
                    bits.append(self.constant(item[1]))
                elif item[0] == "whole":
                    bits.extend(net(item[1], index) for index in indexes(item[1]))
                else:
                    _, name, msb, lsb = item
                    step = -1 if msb >= lsb else 1
                    bits.extend(net(name, index) for index in range(msb, lsb + step, step))
            return bits

        for target, source in module.assigns:
            for left, right in zip(reversed(expand(target)), reversed(expand(source))):
                self.join(left, right)

        for cell_type, name, connections in module.instances:
            instance_path = path + name
            child = self.modules.get(cell_type)
            if child is None:
                if isinstance(connections, list):
                    raise NetlistError(f"{instance_path}: cell pins connected by order")
                pins = {pin: expand(items) for pin, items in connections.items() if items}
                self.cells.append((instance_path, cell_type, pins))
                continue
            if isinstance(connections, list):
                connections = dict(zip(child.ports, connections))
            binding = {}
            for port, items in connections.items():
                if port not in child.direction:
                    raise NetlistError(f"{instance_path}: {cell_type} has no port {port}")
                if items is None:
                    continue
                port_bits = [(port, index) for index in self.port_indexes(child, port)]
                for key, outer in zip(reversed(port_bits), reversed(expand(items))):
                    binding[key] = outer
            self.visit(child, instance_path + "/", binding)

    @staticmethod
    def port_indexes(module, port):
        if port in module.ranges:
            msb, lsb = module.ranges[port]
            step = -1 if msb >= lsb else 1
            return list(range(msb, lsb + step, step))
        return [None]


def find_top(modules, requested):
    if requested:
        if requested not in modules:
            raise NetlistError(f"top module {requested} is not in the netlist")
        return requested
    used = {cell_type for module in modules.values() for cell_type, _, _ in module.instances}
    roots = [name for name in modules if name not in used]
    if len(roots) != 1:
        raise NetlistError(f"cannot tell the top module among {', '.join(sorted(roots))}: give --top")
    return roots[0]


def bit_key(text):
    text = text.split("$", 1)[0]
    text = text.replace("_reg[", "[")
    if text.endswith("_reg"):
        text = text[: -len("_reg")]
    return text


class Graph:
    def __init__(self, design, is_flop, outputs_of):
        self.readers = defaultdict(list)
        self.driven = []
        self.flops = []
        for number, (_, cell_type, pins) in enumerate(design.cells):
            outputs = outputs_of(cell_type)
            driven = []
            for pin, bits in pins.items():
                for bit in bits:
                    root = design.find(bit)
                    if pin in outputs:
                        driven.append(root)
                    else:
                        self.readers[root].append(number)
            self.driven.append(driven)
            if is_flop(cell_type):
                self.flops.append(number)
        self.flop_set = set(self.flops)

    def reach(self, nets, depth):
        seen = set()
        frontier = list(nets)
        for _ in range(depth):
            following = []
            for net in frontier:
                for reader in self.readers.get(net, ()):
                    if reader not in seen:
                        seen.add(reader)
                        if reader not in self.flop_set:
                            following.extend(self.driven[reader])
            frontier = following
            if len(seen) > REACH_LIMIT:
                break
        return seen


def judge_bit(graph, copies, depth):
    present = sorted(copies)
    if present != list(range(COPIES)):
        count = sum(len(cells) for cells in copies.values())
        return f"{count} flop(s) in copies {present}, expected copies 0 to {COPIES - 1}"
    outputs = [{net for number in copies[copy] for net in graph.driven[number]} for copy in range(COPIES)]
    if not all(outputs):
        return "a copy flop drives no net"
    if outputs[0] & outputs[1] or outputs[0] & outputs[2] or outputs[1] & outputs[2]:
        return "copies share an output net"
    for copy, nets in enumerate(outputs):
        if not any(graph.readers.get(net) for net in nets):
            return f"copy {copy} is never read"
    cones = [graph.reach(nets, depth) for nets in outputs]
    if not cones[0] & cones[1] & cones[2]:
        return f"the three copies meet in no cell within {depth} levels"
    return None


def cell_kinds(arguments):
    if arguments.liberty:
        flop_cells, liberty_outputs = read_liberty(arguments.liberty)

        def outputs_of(cell_type):
            if cell_type not in liberty_outputs:
                raise NetlistError(f"cell {cell_type} is not in the Liberty files")
            return liberty_outputs[cell_type]

        return (lambda cell_type: cell_type in flop_cells), outputs_of
    flop_pattern = re.compile(arguments.flop_pattern)
    output_pins = set(arguments.output_pins.split(","))
    return (lambda cell_type: bool(flop_pattern.search(cell_type))), (lambda cell_type: output_pins)


def check(arguments):
    with open(arguments.netlist, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
    modules = Parser(text).parse()
    top = find_top(modules, arguments.top)
    design = Design(modules, top)
    graph = Graph(design, *cell_kinds(arguments))

    # COPY FLOPS
    copy_pattern = re.compile(arguments.copy_pattern)
    registers = defaultdict(lambda: defaultdict(lambda: defaultdict(list)))
    for number in graph.flops:
        match = copy_pattern.match(design.cells[number][0].replace("/", "."))
        if match:
            register = match.group("register") or "(top)"
            registers[register][bit_key(match.group("bit"))][int(match.group("copy"))].append(number)

    # EVERY BIT
    problems = []
    copy_flops = 0
    good_bits = 0
    split_copies = 0
    for register in sorted(registers):
        for bit in sorted(registers[register]):
            copies = registers[register][bit]
            copy_flops += sum(len(cells) for cells in copies.values())
            if any(len(cells) > 1 for cells in copies.values()):
                split_copies += 1
            problem = judge_bit(graph, copies, arguments.meet_depth)
            if problem:
                problems.append(f"{register} {bit}: {problem}")
            else:
                good_bits += 1

    bits = sum(len(register_bits) for register_bits in registers.values())
    if not bits:
        problems.append("no copy flop of a triplicated register was found")
    if arguments.expect_bits is not None and bits != arguments.expect_bits:
        problems.append(f"{bits} triplicated bits found, {arguments.expect_bits} expected")

    # REPORT
    print(f"netlist {arguments.netlist}, top {top}")
    print(f"cells {len(design.cells)}, flops {len(graph.flops)}")
    print(f"registers {len(registers)}, triplicated bits {bits}, copy flops {copy_flops}")
    print(f"bits with three distinct flops read together: {good_bits}")
    if split_copies:
        print(f"bits with a copy held by more than one flop: {split_copies}")
    if arguments.list:
        for register in sorted(registers):
            count = sum(len(cells) for bit in registers[register].values() for cells in bit.values())
            print(f"  {register}: {len(registers[register])} bits, {count} flops")
    if problems:
        for problem in problems[:SHOWN_PROBLEMS]:
            print(f"FAIL {problem}")
        if len(problems) > SHOWN_PROBLEMS:
            print(f"FAIL ... {len(problems) - SHOWN_PROBLEMS} more")
        print(f"TMR CHECK FAILED: {len(problems)} problem(s)")
        return 1
    print("TMR CHECK PASSED")
    return 0


def main():
    parser = argparse.ArgumentParser(
        description=DESCRIPTION,
        epilog=EPILOG,
        formatter_class=argparse.RawDescriptionHelpFormatter,
    )
    parser.add_argument("netlist", help="gate-level Verilog netlist")
    parser.add_argument("--expect-bits", type=int, metavar="N", help="number of triplicated bits expected")
    parser.add_argument("--top", help="top module (default: the one module that nothing instantiates)")
    parser.add_argument(
        "--liberty",
        action="append",
        metavar="FILE",
        help="Liberty file that tells flops and output pins (repeat for more)",
    )
    parser.add_argument(
        "--flop-pattern",
        default=DEFAULT_FLOP_PATTERN,
        help="regular expression for flop cell names without --liberty (default: %(default)s)",
    )
    parser.add_argument(
        "--output-pins",
        default=DEFAULT_OUTPUT_PINS,
        help="output pin names without --liberty, comma separated (default: %(default)s)",
    )
    parser.add_argument(
        "--copy-pattern",
        default=DEFAULT_COPY_PATTERN,
        help="regular expression for the path of a copy flop (default: %(default)s)",
    )
    parser.add_argument(
        "--meet-depth",
        type=int,
        default=4,
        help="levels of logic within which the three copies must meet (default: %(default)s)",
    )
    parser.add_argument("--list", action="store_true", help="print every register with its bits")
    arguments = parser.parse_args()
    try:
        return check(arguments)
    except (NetlistError, OSError, ValueError) as error:
        print(f"TMR CHECK FAILED: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
