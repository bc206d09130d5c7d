#!/usr/bin/env python3
"""Turn the black-box instances of a synthesized unit into ports of the unit.

A box output that the unit's cells read becomes an input of the unit, and a box input that
the unit's cells drive becomes an output, each named <instance>__<pin>__<bit>. Constants,
the unit's own ports and wires from box to box need no port, because those wires run
between the units. Ports of the unit that only boxes use are left out.
"""

import argparse
import re
import sys

IDENT = r"(?:\\\S+\s|[A-Za-z_][A-Za-z0-9_$]*)"
DECL_RE = re.compile(r"^\s*(input|output|inout|wire)\s+(\[(\d+):(\d+)\]\s+)?(" + IDENT + r"(?:\s*,\s*" + IDENT + r")*)\s*;")
ITEM_RE = re.compile(r"^(" + IDENT + r")\s*(?:\[(\d+)(?::(\d+))?\])?$")
CONST_RE = re.compile(r"^\d*'[bBhHdD][0-9a-fA-FxXzZ_]+$|^\d+$")


def fail(message):
    sys.exit(f"pnr_ports: {message}")


def net_bits(name, msb, lsb, widths):
    if msb is None:
        if name in widths and widths[name] is not None:
            high, low = widths[name]
            step = 1 if high >= low else -1
            return [f"{name}[{i}]" for i in range(high, low - step, -step)]
        return [name]
    if lsb is None:
        return [f"{name}[{msb}]"]
    step = 1 if msb >= lsb else -1
    return [f"{name}[{i}]" for i in range(msb, lsb - step, -step)]


def expression_bits(expr, widths):
    """Bits of a connection, most significant first; None stands for a constant bit."""
    expr = expr.strip()
    if not expr:
        return []
    if expr.startswith("{"):
        if not expr.endswith("}"):
            fail(f"cannot read the connection {expr[:60]}")
        bits = []
        for item in expr[1:-1].split(","):
            bits.extend(expression_bits(item, widths))
        return bits
    if CONST_RE.match(expr):
        size = expr.split("'")[0] if "'" in expr else "32"
        return [None] * int(size or 32)
    match = ITEM_RE.match(expr + (" " if expr.startswith("\\") else ""))
    if not match:
        fail(f"cannot read the connection {expr[:60]}")
    name = match.group(1).strip()
    msb = int(match.group(2)) if match.group(2) else None
    lsb = int(match.group(3)) if match.group(3) else None
    return net_bits(name, msb, lsb, widths)


def parse_connections(body):
    connections = {}
    for match in re.finditer(r"\.(\w+)\s*\(", body):
        start = match.end()
        depth = 1
        position = start
        while depth:
            if body[position] == "(":
                depth += 1
            elif body[position] == ")":
                depth -= 1
            position += 1
        connections[match.group(1)] = body[start:position - 1]
    return connections


def port_name(instance, pin, bit):
    return f"{instance.strip().lstrip(chr(92))}__{pin}__{bit}".replace(".", "_").replace("[", "_").replace("]", "")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--boxes", default="")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    boxes = args.boxes.split()
    text = open(args.netlist).read()
    modules = re.findall(r"^module\s+([^\s(]+)", text, re.M)
    if modules != [args.top]:
        fail(f"expected the single module {args.top}, found {modules}")
    if not boxes:
        open(args.out, "w").write(text)
        return

    widths = {}
    ports = set()
    for line in text.splitlines():
        match = DECL_RE.match(line)
        if not match:
            continue
        kind = match.group(1)
        rng = (int(match.group(3)), int(match.group(4))) if match.group(2) else None
        for name in match.group(5).split(","):
            name = name.strip()
            widths[name] = rng
            if kind != "wire":
                ports.update(net_bits(name, None, None, widths))

    instance_re = re.compile(r"^  (" + "|".join(re.escape(b) for b in boxes)
                             + r")(?:__\w+)?\s+(?:#\(.*?\)\s+)?(" + IDENT + r")\s*\((.*?)\n  \);\n", re.M | re.S)
    found = list(instance_re.finditer(text))
    if not found:
        fail(f"no instance of {boxes} in {args.top}")

    body = text
    for match in reversed(found):
        body = body[:match.start()] + body[match.end():]

    token_re = re.compile(r"\\\S+\s|[A-Za-z_][A-Za-z0-9_$]*(?:\[\d+\])?")
    head_end = body.index(";") + 1
    head, rest = body[:head_end], body[head_end:]

    # Bits that the unit's own cells still connect, after the boxes are gone
    used = set()
    for line in rest.splitlines():
        if DECL_RE.match(line) or line.strip() == "endmodule":
            continue
        for token in token_re.finditer(line):
            name = token.group(0).strip()
            if "[" in name:
                used.add(name)
            elif name in widths:
                used.update(net_bits(name, None, None, widths))

    box_driven = set()
    for match in found:
        for pin, expr in parse_connections(match.group(3)).items():
            if pin_direction(match.group(1), pin) == "output":
                box_driven.update(net for net in expression_bits(expr, widths) if net is not None)

    new_inputs = []
    new_outputs = []
    renames = {}
    for match in found:
        box, instance = match.group(1), match.group(2).strip()
        for pin, expr in parse_connections(match.group(3)).items():
            direction = pin_direction(box, pin)
            for index, net in enumerate(reversed(expression_bits(expr, widths))):
                if net is None or net in renames or net not in used:
                    continue
                name = port_name(instance, pin, index)
                if direction == "output":
                    new_inputs.append(name)
                    renames[net] = name
                elif net not in ports and net not in box_driven:
                    new_outputs.append(name)
                    renames[net] = name

    # Rename the nets bit by bit, then declare the new ports.
    def replace(match):
        token = match.group(0)
        key = token.strip()
        if key in renames:
            return renames[key] + (" " if token.endswith(" ") else "")
        return token

    # Declarations keep their names, so a unit output that a box drives is dropped below
    # rather than turned into a second declaration of the new input.
    rest = "".join(line if DECL_RE.match(line) else token_re.sub(replace, line)
                   for line in rest.splitlines(keepends=True))

    # Ports of the unit that only a box used go, because the box reaches them itself. A
    # vector goes only when none of its bits is left.
    kept_bits = {net for net in used if net not in renames or net in box_driven}
    dropped = set()
    for line in rest.splitlines():
        match = DECL_RE.match(line)
        if not match or match.group(1) == "wire":
            continue
        for name in match.group(5).split(","):
            name = name.strip()
            bits = net_bits(name, None, None, widths)
            if match.group(1) == "output":
                bits = [bit for bit in bits if bit not in box_driven or bit in renames]
                live = [bit for bit in bits if bit in kept_bits and bit not in box_driven]
            else:
                live = [bit for bit in bits if bit in kept_bits]
            if not live and name not in ("clk_i", "rst_ni"):
                dropped.add(name)
    lines = []
    for line in rest.splitlines(keepends=True):
        match = DECL_RE.match(line)
        if match and match.group(1) != "wire" and match.group(5).strip() in dropped:
            continue
        lines.append(line)
    rest = "".join(lines)
    header_names = [name.strip() for name in head[head.index("(") + 1:head.rindex(")")].split(",")]
    head = head[:head.index("(") + 1] + ", ".join(name for name in header_names if name not in dropped) + ");"

    # A renamed bit of a vector must never be used through the whole vector.
    vectors = {net.split("[")[0] for net in renames if "[" in net}
    for line in rest.splitlines():
        if DECL_RE.match(line):
            continue
        for token in token_re.finditer(line):
            if token.group(0).strip() in vectors:
                fail(f"the vector {token.group(0).strip()} is used whole: {line.strip()[:80]}")
    new_ports = new_inputs + new_outputs
    if new_ports:
        head = head[:-2] + (", " if not head.endswith("();") else "") + ", ".join(new_ports) + ");"
    declarations = "".join(f"  input {name};\n" for name in new_inputs)
    declarations += "".join(f"  output {name};\n" for name in new_outputs)
    open(args.out, "w").write(head + "\n" + declarations + rest)
    print(f"pnr_ports: {args.top}: {len(found)} boxes, {len(new_inputs)} inputs and "
          f"{len(new_outputs)} outputs added, {len(dropped)} ports left to the boxes")


def pin_direction(box, pin):
    """Directions follow the port suffixes of the RTL."""
    if pin.endswith("_o"):
        return "output"
    if pin.endswith("_i") or pin.endswith("_ni"):
        return "input"
    fail(f"pin {pin} of {box} follows no port naming rule")


if __name__ == "__main__":
    main()
