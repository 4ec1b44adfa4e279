#!/usr/bin/env python3
"""Reconnect the kept modules' unused input pins in a routed netlist before its check."""

# laypnr's buffering can leave the input pin of a kept module on an old net
# without a driver when the module reads nothing through that pin. Only such
# pins are moved, so the flat logic stays that of the layout.

import gzip
import re
import sys
from collections import defaultdict

TOKEN = re.compile(
    r"\\\S+|\d+'[bhdBHD][0-9a-fA-FxXzZ_]+|[A-Za-z_][\w$]*|\d+|[\[\]{}(),;:.=]|\S"
)


class NetlistError(Exception):
    pass


def liberty_outputs(paths):
    outputs = defaultdict(set)
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        cell = pin = None
        with opener(path, "rt") as handle:
            for line in handle:
                match = re.match(r'\s*cell\s*\(\s*"?(\w+)"?\s*\)', line)
                if match:
                    cell, pin = match.group(1), None
                    continue
                match = re.match(r'\s*(?:pin|bus)\s*\(\s*"?(\w+)"?\s*\)', line)
                if match:
                    pin = match.group(1)
                    continue
                match = re.match(r'\s*direction\s*:\s*"?(\w+)"?', line)
                if match and cell and pin and match.group(1) == "output":
                    outputs[cell].add(pin)
    if not outputs:
        raise NetlistError("no output pins read from the libraries")
    return outputs


def norm(token):
    # An escaped name keeps its closing space, so that the name "\a[1] " and
    # the bus bit "\a [1]" stay apart and are written back as they were read
    return token + " " if token.startswith("\\") else token


class Module:
    def __init__(self, name, start):
        self.name = name
        self.start = start
        self.end = None
        self.ports = []
        self.direction = {}
        self.range = {}
        self.instances = []

    def bits(self, name):
        if name not in self.range:
            return [name]
        high, low = self.range[name]
        step = -1 if high >= low else 1
        return [f"{name}[{index}]" for index in range(high, low + step, step)]


def parse(text):
    """Modules of a structural netlist, with each connection as a list of bits."""
    text = re.sub(r"/\*.*?\*/", lambda m: " " * len(m.group(0)), text, flags=re.S)
    text = re.sub(r"//[^\n]*", lambda m: " " * len(m.group(0)), text)
    tokens = [(m.group(0), m.start()) for m in TOKEN.finditer(text)]
    modules = {}
    module = None
    i = 0

    def expression(i):
        token = tokens[i][0]
        if token == "{":
            bits = []
            i += 1
            while tokens[i][0] != "}":
                part, i = expression(i)
                bits += part
                if tokens[i][0] == ",":
                    i += 1
            return bits, i + 1
        match = re.match(r"(\d+)'([bhdBHD])(.*)", token)
        if match:
            width = int(match.group(1))
            base = {"b": 2, "h": 16, "d": 10}[match.group(2).lower()]
            value = int(match.group(3).replace("_", ""), base)
            return [f"1'b{(value >> k) & 1}" for k in reversed(range(width))], i + 1
        name = norm(token)
        i += 1
        if tokens[i][0] == "[":
            high = int(tokens[i + 1][0])
            if tokens[i + 2][0] == ":":
                low = int(tokens[i + 3][0])
                step = -1 if high >= low else 1
                return [f"{name}[{k}]" for k in range(high, low + step, step)], i + 5
            return [f"{name}[{high}]"], i + 3
        return module.bits(name), i

    while i < len(tokens):
        token, offset = tokens[i]
        if token == "module":
            module = Module(norm(tokens[i + 1][0]), offset)
            modules[module.name] = module
            while tokens[i][0] != ";":
                i += 1
            i += 1
        elif token == "endmodule":
            module.end = offset + len(token)
            module = None
            i += 1
        elif token in ("input", "output", "inout", "wire"):
            kind = token
            i += 1
            span = None
            if tokens[i][0] == "[":
                span = (int(tokens[i + 1][0]), int(tokens[i + 3][0]))
                i += 5
            while True:
                name = norm(tokens[i][0])
                if span:
                    module.range[name] = span
                if kind != "wire":
                    module.ports.append(name)
                    module.direction[name] = kind
                i += 1
                if tokens[i][0] != ",":
                    break
                i += 1
            i += 1
        elif token == "assign":
            raise NetlistError(f"assign in {module.name} is not read")
        else:
            cell, name = norm(token), norm(tokens[i + 1][0])
            i += 2
            if tokens[i][0] != "(":
                raise NetlistError(f"cannot read the instance {name} in {module.name}")
            i += 1
            pins = {}
            while tokens[i][0] != ")":
                pin = norm(tokens[i + 1][0])
                i += 3
                if tokens[i][0] == ")":
                    pins[pin] = ([], tokens[i][1], tokens[i][1])
                else:
                    first = tokens[i][1]
                    bits, i = expression(i)
                    pins[pin] = (bits, first, tokens[i][1])
                i += 1
                if tokens[i][0] == ",":
                    i += 1
            module.instances.append((cell, name, pins))
            i += 2
    return modules


def connections(module, modules, outputs):
    """Drivers and loads of each bit of a module, by instance and pin."""
    drivers = defaultdict(list)
    loads = defaultdict(list)
    for port in module.ports:
        for bit in module.bits(port):
            if module.direction[port] == "input":
                drivers[bit].append(("", bit))
            else:
                loads[bit].append(("", bit))
    for cell, name, pins in module.instances:
        child = modules.get(cell)
        for pin, (bits, _, _) in pins.items():
            if child:
                pin_bits = child.bits(pin)
                output = child.direction.get(pin) == "output"
            else:
                pin_bits = [pin] * len(bits)
                output = pin in outputs.get(cell, ())
            for pin_bit, bit in zip(pin_bits, bits):
                (drivers if output else loads)[bit].append((name, pin_bit))
    return drivers, loads


def kept_pins(top, modules):
    """The net on each bit of each pin of the top's kept instances."""
    pins_of = {}
    for cell, name, pins in top.instances:
        if cell in modules:
            for pin, (bits, _, _) in pins.items():
                for pin_bit, bit in zip(modules[cell].bits(pin), bits):
                    pins_of[(name, pin_bit)] = bit
    return pins_of


def main(argv):
    if len(argv) < 6:
        print("usage: module_pins.py ROUTED.v SYNTH.v TOP OUT.v LIBERTY...", file=sys.stderr)
        return 2
    routed_path, synth_path, top_name, out_path = argv[1:5]
    outputs = liberty_outputs(argv[5:])
    with open(routed_path) as handle:
        routed_text = handle.read()
    with open(synth_path) as handle:
        synth_text = handle.read()
    routed = parse(routed_text)
    synth = parse(synth_text)
    if top_name not in routed or top_name not in synth:
        raise NetlistError(f"no module {top_name} in both netlists")
    top = routed[top_name]
    drivers, loads = connections(top, routed, outputs)
    synth_top = synth[top_name]
    synth_drivers, _ = connections(synth_top, synth, outputs)

    # Pin of each kept instance in both netlists
    routed_pins = kept_pins(top, routed)
    synth_pins = kept_pins(synth_top, synth)

    # Kept modules: bits that their own logic reads or drives
    inside = {}
    kept_cells = {cell for cell, _, _ in top.instances if cell in routed}
    for cell in kept_cells:
        inside[cell] = connections(routed[cell], routed, outputs)
    cell_of = {name: cell for cell, name, _ in top.instances}

    # Undriven outputs of kept modules, which a rewrite cannot give back
    for cell in sorted(kept_cells):
        child = routed[cell]
        child_drivers = inside[cell][0]
        missing = [bit for port in child.ports if child.direction[port] == "output"
                   for bit in child.bits(port) if not child_drivers.get(bit)]
        if missing:
            shown = ", ".join(missing[:8]) + (", ..." if len(missing) > 8 else "")
            print(f"module pins: {cell} leaves {len(missing)} output bits without a driver ({shown})")

    def resolve(name, pin_bit):
        net = synth_pins.get((name, pin_bit))
        if net is None:
            return None, "no such pin in the synthesized netlist"
        if net.startswith("1'b"):
            return net, "a constant"
        for source, source_pin in synth_drivers.get(net, []):
            if source == "":
                return source_pin, "an input port"
            if (source, source_pin) in routed_pins:
                target = routed_pins[(source, source_pin)]
                child_drivers = inside[cell_of[source]][0]
                if child_drivers.get(source_pin):
                    return target, f"{source}/{source_pin}"
                return None, f"{source}/{source_pin} has no driver in the routed module"
        return None, "its synthesized driver is not a port of a kept module"

    # Inputs of kept instances on nets without a driver
    moves = defaultdict(list)
    failures = []
    for (name, pin_bit), bit in sorted(routed_pins.items()):
        cell = cell_of[name]
        if routed[cell].direction.get(pin_bit.split("[")[0]) != "input":
            continue
        if bit.startswith("1'b") or drivers.get(bit):
            continue
        if inside[cell][1].get(pin_bit):
            failures.append(f"{name}/{pin_bit} on {bit}: the module reads it")
            continue
        target, why = resolve(name, pin_bit)
        if target is None:
            failures.append(f"{name}/{pin_bit} on {bit}: {why}")
            continue
        moves[bit].append((name, pin_bit, target, why))

    # Each old net goes to one new net, and nothing but these pins reads it
    edits = []
    for bit, pins in sorted(moves.items()):
        targets = {target for _, _, target, _ in pins}
        readers = set(loads.get(bit, []))
        if len(targets) != 1 or readers != {(name, pin_bit) for name, pin_bit, _, _ in pins}:
            failures.append(f"{bit}: its pins need different nets or it has other loads")
            continue
        target = targets.pop()
        for name, pin_bit, _, why in pins:
            print(f"module pins: {name}/{pin_bit} from {bit} to {target} ({why})")
        edits.append((bit, target))

    for failure in failures:
        print(f"module pins: not mended, {failure}")

    # Rewrite the connections of the top's instances
    text = routed_text
    if edits:
        new = {bit: target for bit, target in edits}
        spans = []
        for cell, name, pins in top.instances:
            if cell not in routed:
                continue
            for pin, (bits, first, last) in pins.items():
                if any(bit in new for bit in bits):
                    spans.append((first, last, [new.get(bit, bit) for bit in bits]))

        pieces = []
        cursor = 0
        for first, last, bits in sorted(spans):
            pieces.append(text[cursor:first])
            pieces.append("{" + ", ".join(bits) + "}")
            cursor = last
        pieces.append(text[cursor:])
        text = "".join(pieces)

    with open(out_path, "w") as handle:
        handle.write(text)
    print(f"module pins: {len(edits)} nets of {top_name} reconnected, "
          f"{len(failures)} left, written to {out_path}")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main(sys.argv))
    except (NetlistError, OSError, IndexError, ValueError) as error:
        print(f"module pins: error, {error}")
        sys.exit(1)
