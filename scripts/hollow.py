#!/usr/bin/env python3
# =============================================================================
# hollow.py : cut a unit's own logic from its slices
# =============================================================================

import argparse
import json
import re
import sys
from collections import defaultdict


class NetlistError(Exception):
    pass


# -----------------------------------------------------------------------------
# Structural Verilog reader
# -----------------------------------------------------------------------------

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<comment>//[^\n]*|/\*.*?\*/)
  | (?P<attribute>\(\*.*?\*\))
  | (?P<escaped>\\\S+)
  | (?P<number>\d*'[sS]?[bBhHdDoO][0-9a-fA-FxXzZ_?]+|\d+)
  | (?P<name>[A-Za-z_][A-Za-z0-9_$]*)
  | (?P<symbol>[()\[\]{},;:.=#])
""", re.VERBOSE | re.DOTALL)


def tokenize(text):
    tokens = []
    position = 0
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            raise NetlistError(f"unreadable text at offset {position}: {text[position:position + 40]!r}")
        position = match.end()
        kind = match.lastgroup
        if kind in ("space", "comment", "attribute"):
            continue
        value = match.group()
        if kind == "escaped":
            # An escaped name is the same net as the plain name it spells
            plain = value[1:]
            value = plain if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", plain) else value
            kind = "name"
        tokens.append((kind, value))
    return tokens


def constant_bits(text):
    """Bits of a sized or plain number, lowest first."""
    match = re.fullmatch(r"(\d*)'[sS]?([bBhHdDoO])([0-9a-fA-FxXzZ_?]+)", text)
    if not match:
        value = int(text)
        return [str((value >> bit) & 1) for bit in range(32)]
    size, base, digits = match.groups()
    digits = digits.replace("_", "").lower().replace("?", "z")
    base = base.lower()
    if base == "d":
        if any(digit in "xz" for digit in digits):
            raise NetlistError(f"decimal constant with x or z: {text}")
        value = int(digits)
        width = int(size) if size else 32
        return [str((value >> bit) & 1) for bit in range(width)]
    step = {"b": 1, "o": 3, "h": 4}[base]
    bits = []
    for digit in reversed(digits):
        if digit in "xz":
            bits += [digit] * step
        else:
            value = int(digit, 1 << step)
            bits += [str((value >> bit) & 1) for bit in range(step)]
    width = int(size) if size else len(bits)
    fill = bits[-1] if bits[-1] in "xz" else "0"
    return (bits + [fill] * width)[:width]


class Module:
    def __init__(self, name):
        self.name = name
        self.port_order = []
        self.ports = {}          # name -> direction
        self.ranges = {}         # name -> (msb, lsb) or None
        self.instances = []      # (type, name, {pin: [bit, ..] lowest first})
        self.assigns = []        # ([bit, ..], [bit, ..]) lowest first

    def bits_of(self, name):
        if name not in self.ranges:
            raise NetlistError(f"{self.name}: undeclared net {name}")
        span = self.ranges[name]
        if span is None:
            return [(name, None)]
        msb, lsb = span
        step = 1 if msb >= lsb else -1
        return [(name, index) for index in range(lsb, msb + step, step)]


class Parser:
    def __init__(self, tokens):
        self.tokens = tokens
        self.position = 0

    def peek(self, offset=0):
        index = self.position + offset
        return self.tokens[index] if index < len(self.tokens) else (None, None)

    def take(self, value=None):
        kind, text = self.peek()
        if kind is None:
            raise NetlistError("unexpected end of netlist")
        if value is not None and text != value:
            raise NetlistError(f"expected {value!r}, found {text!r}")
        self.position += 1
        return text

    def modules(self):
        found = {}
        while self.peek()[0] is not None:
            word = self.take()
            if word != "module":
                raise NetlistError(f"expected module, found {word!r}")
            module = self.module()
            found[module.name] = module
        return found

    def module(self):
        module = Module(self.take())
        if self.peek()[1] == "(":
            self.take("(")
            while self.peek()[1] != ")":
                module.port_order.append(self.take())
                if self.peek()[1] == ",":
                    self.take(",")
            self.take(")")
        self.take(";")
        while True:
            word = self.take()
            if word == "endmodule":
                return module
            if word in ("input", "output", "inout", "wire", "reg"):
                self.declaration(module, word)
            elif word == "assign":
                left = self.expression(module)
                self.take("=")
                right = self.expression(module)
                self.take(";")
                if len(left) != len(right):
                    raise NetlistError(f"{module.name}: assign of {len(right)} bits to {len(left)}")
                module.assigns.append((left, right))
            else:
                self.instance(module, word)

    def declaration(self, module, kind):
        if kind == "inout":
            raise NetlistError(f"{module.name}: inout ports are not handled")
        if kind in ("input", "output") and self.peek()[1] in ("wire", "reg"):
            self.take()
        span = None
        if self.peek()[1] == "[":
            self.take("[")
            msb = int(self.take())
            self.take(":")
            lsb = int(self.take())
            self.take("]")
            span = (msb, lsb)
        while True:
            name = self.take()
            if kind in ("input", "output"):
                module.ports[name] = kind
                module.ranges[name] = span
            elif name not in module.ports:
                module.ranges[name] = span
            if self.peek()[1] == ",":
                self.take(",")
                continue
            self.take(";")
            return

    def instance(self, module, cell):
        if self.peek()[1] == "#":
            raise NetlistError(f"{module.name}: parameters on instance of {cell}")
        name = self.take()
        pins = {}
        self.take("(")
        while self.peek()[1] != ")":
            self.take(".")
            pin = self.take()
            self.take("(")
            pins[pin] = self.expression(module) if self.peek()[1] != ")" else []
            self.take(")")
            if self.peek()[1] == ",":
                self.take(",")
        self.take(")")
        self.take(";")
        module.instances.append((cell, name, pins))

    def expression(self, module):
        """Bits of a net expression, lowest first. A bit is (net, index) or a
        constant character."""
        kind, text = self.peek()
        if text == "{":
            self.take("{")
            parts = []
            while True:
                parts.append(self.expression(module))
                if self.peek()[1] == ",":
                    self.take(",")
                    continue
                self.take("}")
                break
            bits = []
            for part in reversed(parts):
                bits += part
            return bits
        if kind == "number":
            return constant_bits(self.take())
        name = self.take()
        if self.peek()[1] != "[":
            return module.bits_of(name)
        self.take("[")
        high = int(self.take())
        if self.peek()[1] == ":":
            self.take(":")
            low = int(self.take())
            self.take("]")
            step = 1 if high >= low else -1
            return [(name, index) for index in range(low, high + step, step)]
        self.take("]")
        return [(name, high)]


def read_netlist(path):
    with open(path) as handle:
        return Parser(tokenize(handle.read())).modules()


def read_boxes(path):
    """Pin directions and widths of every box module of a .boxes file."""
    boxes = {}
    for name, module in read_netlist(path).items():
        boxes[name] = {pin: (module.ports[pin], len(module.bits_of(pin))) for pin in module.port_order}
    return boxes


# -----------------------------------------------------------------------------
# Net classes
# -----------------------------------------------------------------------------

class Classes:
    def __init__(self):
        self.parent = {}

    def find(self, bit):
        self.parent.setdefault(bit, bit)
        root = bit
        while self.parent[root] != root:
            root = self.parent[root]
        while self.parent[bit] != root:
            self.parent[bit], bit = root, self.parent[bit]
        return root

    def join(self, first, second):
        first, second = self.find(first), self.find(second)
        if first != second:
            self.parent[second] = first


def bit_text(bit):
    if isinstance(bit, str):
        return {"0": "1'b0", "1": "1'b1", "x": "1'bx", "z": "1'bz"}[bit]
    name, index = bit
    base = name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name) else f"{name} "
    return base if index is None else f"{base}[{index}]"


def plain_name(text):
    name = re.sub(r"[^A-Za-z0-9_]+", "_", text).strip("_")
    return name if re.match(r"[A-Za-z_]", name) else f"n_{name}"


# -----------------------------------------------------------------------------
# Cut
# -----------------------------------------------------------------------------

def cut(options):
    modules = read_netlist(options.netlist)
    if options.top not in modules:
        raise NetlistError(f"{options.netlist}: no module {options.top}")
    top = modules[options.top]
    boxes = read_boxes(options.boxes)

    # Modules synthesized in place with the unit stand beside the boxes, and
    # their netlists go to the proof as they are
    kept = sorted(set(modules) - {options.top})
    for name in kept:
        module = modules[name]
        boxes[name] = {pin: (module.ports[pin], len(module.bits_of(pin))) for pin in module.port_order}
    if kept and not options.kept_out:
        raise NetlistError(f"{options.netlist}: modules beside the top ({', '.join(kept)}) need --kept-out")
    if options.kept_out:
        with open(options.netlist) as handle:
            text = handle.read()
        bodies = {match.group(1): match.group(0) for match in re.finditer(
            r"^module\s+(\S+?)\s*\(.*?^endmodule\b", text, re.DOTALL | re.MULTILINE)}
        with open(options.kept_out, "w") as handle:
            handle.write("".join(bodies[name] + "\n" for name in kept))
    glue_name = options.glue or f"{top.name}_glue"

    classes = Classes()
    for left, right in top.assigns:
        for first, second in zip(left, right):
            classes.join(first, second)

    # Every pin bit of every instance, and what sits on each class
    port_bits = defaultdict(list)    # class -> original port bits
    box_outputs = defaultdict(list)  # class -> (instance, pin, index)
    box_inputs = defaultdict(list)
    glue_pins = defaultdict(int)
    constants = defaultdict(set)

    for name in top.port_order:
        for bit in top.bits_of(name):
            port_bits[classes.find(bit)].append(bit)

    box_instances = []
    glue_cells = []
    for cell, name, pins in top.instances:
        if cell in boxes:
            box_instances.append((cell, name, pins))
            for pin, bits in pins.items():
                if pin not in boxes[cell]:
                    raise NetlistError(f"{name}: pin {pin} is not a pin of box {cell}")
                direction, width = boxes[cell][pin]
                if not bits and direction == "output":
                    continue
                if len(bits) != width:
                    raise NetlistError(f"{name}.{pin}: {len(bits)} bits on a pin of {width}")
                for index, bit in enumerate(bits):
                    target = box_outputs if direction == "output" else box_inputs
                    target[classes.find(bit)].append((name, pin, index))
        else:
            glue_cells.append((cell, name, pins))
            for bits in pins.values():
                for bit in bits:
                    glue_pins[classes.find(bit)] += 1

    for left, right in top.assigns:
        for bit in left + right:
            if isinstance(bit, str):
                constants[classes.find(bit)].add(bit)
    for cell, name, pins in box_instances:
        for bits in pins.values():
            for bit in bits:
                if isinstance(bit, str):
                    constants[classes.find(bit)].add(bit)

    used = {name for name in top.ranges if name not in top.ports}
    glue_ports = []                  # (name, direction, original port bit or None)
    class_port = {}                  # class -> glue port name
    taken = set()

    def new_port(text):
        name = plain_name(text)
        candidate, count = name, 1
        while candidate in taken or candidate in used:
            count += 1
            candidate = f"{name}_{count}"
        taken.add(candidate)
        return candidate

    def port_bit_name(bit):
        name, index = bit
        return new_port(name if index is None else f"{name}_{index}")

    # Glue ports, in the order of the original ports, then of the boxes
    for name in top.port_order:
        for bit in top.bits_of(name):
            root = classes.find(bit)
            if not glue_pins[root] or root in class_port:
                continue
            direction = top.ports[name]
            drivers = [other for other in port_bits[root] if top.ports[other[0]] == "input"]
            if direction == "output" and (drivers or box_outputs[root]):
                continue
            if direction == "input" and bit != drivers[0]:
                continue
            class_port[root] = port_bit_name(bit)
            glue_ports.append((class_port[root], direction, bit))

    for cell, instance, pins in box_instances:
        for pin, bits in pins.items():
            direction = boxes[cell][pin][0]
            for index, bit in enumerate(bits):
                root = classes.find(bit)
                if isinstance(bit, str) or not glue_pins[root] or root in class_port:
                    continue
                if direction == "output":
                    class_port[root] = new_port(f"{instance}_{pin}_{index}")
                    glue_ports.append((class_port[root], "input", None))
                elif not box_outputs[root] and not any(
                        top.ports[other[0]] == "input" for other in port_bits[root]):
                    class_port[root] = new_port(f"{instance}_{pin}_{index}")
                    glue_ports.append((class_port[root], "output", None))

    # One driver on every class that leaves the glue or feeds a box
    for root in set(port_bits) | set(box_inputs) | set(box_outputs):
        drivers = len(box_outputs[root]) + len(constants[root]) + sum(
            1 for bit in port_bits[root] if top.ports[bit[0]] == "input")
        if drivers > 1:
            raise NetlistError(f"net of {bit_text(root) if not isinstance(root, str) else root} has {drivers} drivers")
        if constants[root] and glue_pins[root] and (box_outputs[root] or port_bits[root]):
            raise NetlistError(f"constant net {root} joins a port or box")

    # Source of a class as the wrapper sees it
    def source(root):
        if root in class_port:
            return f"glue:{class_port[root]}"
        inputs = [bit for bit in port_bits[root] if top.ports[bit[0]] == "input"]
        if inputs:
            return f"port:{bit_text(inputs[0])}"
        if box_outputs[root]:
            instance, pin, index = box_outputs[root][0]
            return f"box:{instance}/{pin}/{index}"
        if constants[root]:
            return f"const:{next(iter(constants[root]))}"
        if isinstance(root, str):
            return f"const:{root}"
        return "open"

    outputs = {}
    for name in top.port_order:
        if top.ports[name] != "output":
            continue
        for bit in top.bits_of(name):
            outputs[bit_text(bit)] = source(classes.find(bit))

    box_map = []
    for cell, instance, pins in box_instances:
        pin_map = {}
        for pin, bits in pins.items():
            direction = boxes[cell][pin][0]
            if direction == "output":
                pin_map[pin] = {"direction": "output",
                                "bits": [class_port.get(classes.find(bit)) for bit in bits]}
            else:
                pin_map[pin] = {"direction": "input",
                                "bits": [source(classes.find(bit)) for bit in bits]}
        box_map.append({"instance": instance, "module": cell, "kept": cell in kept, "pins": pin_map})

    for bit, text in outputs.items():
        if text == "open":
            raise NetlistError(f"output {bit} has no driver")

    # Glue module: the unit's own cells, every net bit by one name
    def glue_text(bit):
        if isinstance(bit, str):
            return bit_text(bit)
        root = classes.find(bit)
        if root in class_port:
            return class_port[root]
        if isinstance(root, str):
            return bit_text(root)
        if constants[root]:
            return bit_text(next(iter(constants[root])))
        if port_bits[root]:
            raise NetlistError(f"{bit_text(bit)} joins a port but has no glue port")
        return bit_text(root)

    lines = [f"module {glue_name}(", ",\n".join(f"    {port[0]}" for port in glue_ports), ");"]
    for name, direction, _ in glue_ports:
        lines.append(f"  {direction} {name};")
    wires = set()
    for cell, name, pins in glue_cells:
        for bits in pins.values():
            for bit in bits:
                text = glue_text(bit)
                if not text.startswith("1'b") and text not in taken:
                    wires.add(re.sub(r"\[\d+\]$", "", text).rstrip())
    for wire in sorted(wires):
        span = top.ranges.get(wire.lstrip("\\"), top.ranges.get(wire))
        declared = wire if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", wire) else f"{wire} "
        lines.append(f"  wire [{span[0]}:{span[1]}] {declared};" if span else f"  wire {declared};")
    for cell, name, pins in glue_cells:
        connections = []
        for pin, bits in pins.items():
            texts = [glue_text(bit) for bit in bits]
            if not texts:
                connections.append(f"    .{pin}()")
            elif len(texts) == 1:
                connections.append(f"    .{pin}({texts[0]})")
            else:
                connections.append(f"    .{pin}({{{', '.join(reversed(texts))}}})")
        instance = name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name) else f"{name} "
        lines.append(f"  {cell} {instance}(")
        lines.append(",\n".join(connections))
        lines.append("  );")
    lines.append("endmodule")
    with open(options.glue_out, "w") as handle:
        handle.write("\n".join(lines) + "\n")

    ports = []
    for name in top.port_order:
        span = top.ranges[name]
        ports.append({"name": name, "direction": top.ports[name], "range": list(span) if span else None})
    mapping = {
        "module": top.name,
        "glue": glue_name,
        "cells": len(glue_cells),
        "ports": ports,
        "glue_ports": [{"name": name, "direction": direction,
                        "port_bit": bit_text(bit) if bit else None}
                       for name, direction, bit in glue_ports],
        "outputs": outputs,
        "boxes": box_map,
        "kept_boxes": sum(1 for name in kept for cell, _, _ in modules[name].instances
                          if cell in boxes and cell not in kept),
    }
    with open(options.map, "w") as handle:
        json.dump(mapping, handle, indent=1)

    print(f"hollow cut {top.name}: {len(glue_cells)} cells, {len(glue_ports)} ports "
          f"({sum(1 for port in glue_ports if port[2] is None)} at boxes), "
          f"{len(box_instances)} boxes")
    return 0


# -----------------------------------------------------------------------------
# Fill
# -----------------------------------------------------------------------------

def fill(options):
    with open(options.map) as handle:
        mapping = json.load(handle)

    def name_text(name):
        return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name) else f"{name} "

    box_wire = {}
    for box in mapping["boxes"]:
        for pin, entry in box["pins"].items():
            if entry["direction"] != "output":
                continue
            for index, glue in enumerate(entry["bits"]):
                key = f"{box['instance']}/{pin}/{index}"
                box_wire[key] = glue if glue else plain_name(f"box_{box['instance']}_{pin}_{index}")

    def wire_of(text):
        kind, _, value = text.partition(":")
        if kind == "glue":
            port = glue_ports[value]
            return port["port_bit"] or value
        if kind == "port":
            return value
        if kind == "box":
            return box_wire[value]
        if kind == "const":
            return {"0": "1'b0", "1": "1'b1", "x": "1'bx", "z": "1'bz"}[value]
        raise NetlistError(f"unmapped source {text!r}")

    glue_ports = {port["name"]: port for port in mapping["glue_ports"]}

    lines = [f"module {mapping['module']}(",
             ",\n".join(f"    {port['name']}" for port in mapping["ports"]), ");"]
    for port in mapping["ports"]:
        span = f"[{port['range'][0]}:{port['range'][1]}] " if port["range"] else ""
        lines.append(f"  {port['direction']} {span}{port['name']};")

    declared = set()
    for port in mapping["glue_ports"]:
        if port["port_bit"] is None:
            declared.add(port["name"])
    declared |= set(box_wire.values())
    for wire in sorted(declared):
        lines.append(f"  wire {wire};")

    # A unit without cells of its own is only wiring between its boxes, and
    # the wrapper holds no glue
    if mapping.get("cells", 1):
        lines.append(f"  {mapping['glue']} u_glue (")
        lines.append(",\n".join(f"    .{port['name']}({port['port_bit'] or port['name']})"
                                for port in mapping["glue_ports"]))
        lines.append("  );")

    for box in mapping["boxes"]:
        connections = []
        for pin, entry in box["pins"].items():
            if entry["direction"] == "output":
                texts = [box_wire[f"{box['instance']}/{pin}/{index}"] for index in range(len(entry["bits"]))]
            else:
                texts = [wire_of(text) for text in entry["bits"]]
            connections.append(f"    .{name_text(pin)}({{{', '.join(reversed(texts))}}})")
        lines.append(f"  {box['module']} {name_text(box['instance'])}(")
        lines.append(",\n".join(connections))
        lines.append("  );")

    for bit, text in mapping["outputs"].items():
        wire = wire_of(text)
        if wire != bit:
            lines.append(f"  assign {bit} = {wire};")
    lines.append("endmodule")

    with open(options.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    around = mapping["glue"] if mapping.get("cells", 1) else "no glue"
    print(f"hollow fill {mapping['module']}: {len(mapping['boxes'])} boxes around {around}")
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    command = commands.add_parser("cut")
    command.add_argument("--netlist", required=True, help="netlist with the slices as boxes")
    command.add_argument("--boxes", required=True, help="ports of the boxes")
    command.add_argument("--top", required=True)
    command.add_argument("--glue", help="name of the glue module, TOP_glue unless given")
    command.add_argument("--glue-out", required=True, help="glue netlist written")
    command.add_argument("--map", required=True, help="port map written")
    command.add_argument("--kept-out", help="netlist of the modules kept beside the boxes")

    command = commands.add_parser("fill")
    command.add_argument("--map", required=True)
    command.add_argument("--out", required=True, help="wrapper written")

    options = parser.parse_args()
    try:
        return cut(options) if options.command == "cut" else fill(options)
    except (NetlistError, OSError, KeyError, ValueError) as error:
        print(f"hollow {options.command}: {error}", file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())
