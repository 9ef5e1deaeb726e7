#!/usr/bin/env python3
# ============================================================================
# tmr_count.py : copies and voters of triplicated registers in a netlist
# ============================================================================

import argparse
import itertools
import re
import sys
from collections import defaultdict

CELL_START = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(\s*$")
PIN = re.compile(r"\.(\w+)\(\s*(\\\S+\s|[^()\s]+)?\s*\)")
LIB_CELL = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)")
LIB_PIN = re.compile(r"^\s*(pin|bus)\s*\(\s*\"?([\w$]+)\"?\s*\)")
LIB_DIRECTION = re.compile(r"^\s*direction\s*:\s*\"?(\w+)\"?")
LIB_FUNCTION = re.compile(r"^\s*function\s*:\s*\"([^\"]*)\"")
LIB_FF = re.compile(r"^\s*(ff|latch)\s*\(\s*\"?(\w+)\"?\s*,\s*\"?(\w+)\"?\s*\)")


# ---- Library ----------------------------------------------------------------

class Cell:
    def __init__(self):
        self.outputs = {}
        self.sequential = False
        self.state = None
        self.state_inverted = None


def read_liberty(paths):
    cells = {}
    for path in paths:
        cell = None
        pin = None
        with open(path) as handle:
            for line in handle:
                match = LIB_CELL.match(line)
                if match:
                    cell = cells.setdefault(match.group(1), Cell())
                    pin = None
                    continue
                if cell is None:
                    continue
                match = LIB_PIN.match(line)
                if match:
                    pin = match.group(2)
                    continue
                match = LIB_FF.match(line)
                if match:
                    cell.sequential = True
                    cell.state, cell.state_inverted = match.group(2), match.group(3)
                    continue
                match = LIB_DIRECTION.match(line)
                if match and pin and match.group(1) == "output":
                    cell.outputs.setdefault(pin, None)
                    continue
                match = LIB_FUNCTION.match(line)
                if match and pin and pin in cell.outputs:
                    cell.outputs[pin] = match.group(1)
    return cells


def to_python(function):
    text = function.replace("!", " not ").replace("*", " and ").replace("+", " or ")
    if "^" in text:
        if re.search(r"[^(\s]\s*\^|\^\s*[^)\s]", function) and not re.fullmatch(r"!?\(\w+\^\w+\)", function):
            raise ValueError(f"function '{function}' not understood")
        text = text.replace("^", " != ")
    return compile(text.strip(), function, "eval")


# ---- Netlist ----------------------------------------------------------------

# A flat netlist joins the path of a kept module to the names inside it with '/'.
def clean(name):
    name = name.strip()
    name = name[1:] if name.startswith("\\") else name
    return name.replace("/", ".")


def read_netlist(path):
    instances = {}
    current = None
    text = []
    with open(path) as handle:
        for line in handle:
            if current is None:
                match = CELL_START.match(line)
                if match and match.group(1) not in ("module", "input", "output", "wire", "inout"):
                    current = (match.group(1), clean(match.group(2)))
                    text = []
                continue
            text.append(line)
            if line.strip().endswith(");"):
                pins = {pin: clean(net) for pin, net in PIN.findall("".join(text)) if net}
                instances[current[1]] = (current[0], pins)
                current = None
    return instances


# ---- Count ------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("instances", help="instance and width of each triplicated register (TSV)")
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("-o", "--report", required=True)
    args = parser.parse_args()

    library = read_liberty(args.lib)
    netlist = read_netlist(args.netlist)
    if not netlist:
        sys.exit(f"error: no cells read from {args.netlist}")
    unknown = sorted({kind for kind, _ in netlist.values() if kind not in library})
    if unknown:
        sys.exit(f"error: cells without a library entry: {', '.join(unknown[:5])}")

    driver = {}
    for name, (kind, pins) in netlist.items():
        for pin, net in pins.items():
            if pin in library[kind].outputs:
                driver[net] = (name, pin)

    cell_index = defaultdict(list)
    for name in netlist:
        base = name.split("$", 1)[0]
        cell_index[base].append(name)

    registers = []
    with open(args.instances) as handle:
        header = handle.readline().split()
        if header != ["instance", "width"]:
            sys.exit(f"error: {args.instances}: unexpected header")
        for line in handle:
            instance, width = line.split()
            registers.append((instance, int(width)))
    if not registers:
        sys.exit(f"error: no triplicated registers in {args.instances}")

    # Each vote bit must be a majority of its own three copies, whatever lies between.
    def cone(net, leaves, gates, depth=0):
        if net in ("1'b0", "1'b1"):
            return True
        if net not in driver or depth > 64:
            return False
        name, pin = driver[net]
        kind, pins = netlist[name]
        if library[kind].sequential:
            leaves[net] = (name, pin)
            return True
        gates.append((name, pin))
        return all(cone(pins[input_pin], leaves, gates, depth + 1)
                   for input_pin in pins if input_pin not in library[kind].outputs)

    def evaluate(net, memo):
        if net in memo:
            return memo[net]
        if net in ("1'b0", "1'b1"):
            return net == "1'b1"
        name, pin = driver[net]
        kind, pins = netlist[name]
        scope = {input_pin: evaluate(pins[input_pin], memo)
                 for input_pin in pins if input_pin not in library[kind].outputs}
        if (kind, pin) not in functions:
            functions[(kind, pin)] = to_python(library[kind].outputs[pin])
        memo[net] = bool(eval(functions[(kind, pin)], {}, scope))
        return memo[net]

    functions = {}

    readers = defaultdict(list)
    for name, (kind, pins) in netlist.items():
        for pin, net in pins.items():
            if pin not in library[kind].outputs:
                readers[net].append(name)

    def is_majority(vote, flops):
        leaves, gates = {}, []
        if not cone(vote, leaves, gates) or not gates:
            return False
        by_flop = defaultdict(list)
        for net, (name, pin) in leaves.items():
            by_flop[name].append((net, pin))
        if set(by_flop) != set(flops):
            return False
        for values in itertools.product([False, True], repeat=3):
            state = dict(zip(flops, values))
            memo = {}
            for flop, pins in by_flop.items():
                cell = library[netlist[flop][0]]
                for net, pin in pins:
                    inverted = cell.outputs.get(pin) == cell.state_inverted
                    memo[net] = state[flop] != inverted
            if evaluate(vote, memo) != (sum(values) >= 2):
                return False
        return True

    def nets_after(flops, depth):
        found = []
        frontier = [net for flop in flops for pin, net in netlist[flop][1].items()
                    if pin in library[netlist[flop][0]].outputs]
        seen = set(frontier)
        for _ in range(depth):
            following = []
            for net in frontier:
                for name in readers[net]:
                    kind, pins = netlist[name]
                    if library[kind].sequential:
                        continue
                    for pin, output in pins.items():
                        if pin in library[kind].outputs and output not in seen:
                            seen.add(output)
                            following.append(output)
            found.extend(following)
            frontier = following
        return found

    rows = []
    short = 0
    renamed = 0
    for instance, width in registers:
        copies_found = 0
        voters_found = 0
        problems = []
        for bit in range(width):
            flops = []
            for letter in "abc":
                base = f"{instance}.copy_{letter}_reg"
                names = cell_index.get(f"{base}[{bit}]", []) + (cell_index.get(base, []) if width == 1 else [])
                names = [n for n in names if library[netlist[n][0]].sequential]
                if len(names) == 1:
                    flops.append(names[0])
                elif not names:
                    problems.append(f"copy_{letter}[{bit}] missing")
                else:
                    problems.append(f"copy_{letter}[{bit}] has {len(names)} cells")
            copies_found += len(flops)

            if len(flops) != 3:
                continue
            names = [f"{instance}.vote[{bit}]"] + ([f"{instance}.vote"] if width == 1 else [])
            vote = next((name for name in names if name in driver), None)
            if vote is not None:
                if is_majority(vote, flops):
                    voters_found += 1
                else:
                    problems.append(f"vote[{bit}] is not the majority of its copies")
                continue

            # A vote that drives a port takes the port's name, so look for it behind the copies
            if any(is_majority(net, flops) for net in nets_after(flops, 4)):
                voters_found += 1
                renamed += 1
            else:
                problems.append(f"vote[{bit}] not found")

        complete = copies_found == 3 * width and voters_found == width
        short += not complete
        rows.append((instance, width, copies_found, voters_found, complete, problems))

    with open(args.report, "w") as handle:
        handle.write(f"{'instance':<72} {'width':>5} {'copies':>6} {'voters':>6}  result\n")
        for instance, width, copies_found, voters_found, complete, problems in rows:
            result = "complete" if complete else "SHORT " + "; ".join(problems[:4])
            handle.write(f"{instance:<72} {width:>5} {copies_found:>6} {voters_found:>6}  {result}\n")
        bits = sum(width for _, width, *_ in rows)
        copies = sum(row[2] for row in rows)
        voters = sum(row[3] for row in rows)
        handle.write(f"\n{len(rows)} registers, {bits} bits: {copies} of {3 * bits} copies, "
                     f"{voters} of {bits} voters ({renamed} under another name), {short} registers short\n")

    print(f"{len(rows)} triplicated registers, {sum(r[1] for r in rows)} bits: "
          f"{sum(r[2] for r in rows)} copies and {sum(r[3] for r in rows)} voters found, "
          f"{short} registers short (report {args.report})")
    sys.exit(1 if short else 0)


if __name__ == "__main__":
    main()
