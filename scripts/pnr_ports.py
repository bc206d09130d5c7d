#!/usr/bin/env python3
"""Turn the black-box instances of a synthesized unit into ports of the unit.

A box output becomes an input of the unit and a box input becomes an output, each named
<instance>__<pin>__<bit>. Constants, the unit's own ports and nets that another box drives
need no port, because the wire runs between the units. A box output that drives an output
of the unit straight gets a buffer from the new input.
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
    parser.add_argument("--buffer", required=True, help="buffer cell with pins A and Y")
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

    new_inputs = []
    new_outputs = []
    renames = {}
    buffers = []
    box_driven = set()
    for match in found:
        box, instance, conn_text = match.group(1), match.group(2).strip(), match.group(3)
        connections = parse_connections(conn_text)
        for pin, expr in connections.items():
            if pin_direction(box, pin) == "output":
                box_driven.update(net for net in expression_bits(expr, widths) if net is not None)
    for match in found:
        box, instance, conn_text = match.group(1), match.group(2).strip(), match.group(3)
        connections = parse_connections(conn_text)
        for pin, expr in connections.items():
            direction = pin_direction(box, pin)
            bits = expression_bits(expr, widths)
            for index, net in enumerate(reversed(bits)):
                if net is None:
                    continue
                name = port_name(instance, pin, index)
                if direction == "output":
                    if net in renames or net in (pair[1] for pair in buffers):
                        fail(f"{net} is driven by two box pins")
                    new_inputs.append(name)
                    if net in ports:
                        buffers.append((name, net))
                    else:
                        renames[net] = name
                elif net not in ports and net not in box_driven and net not in renames:
                    new_outputs.append(name)
                    renames[net] = name

    # Rename the nets bit by bit, then declare the new ports.
    def replace(match):
        token = match.group(0)
        key = token.strip()
        if key in renames:
            return renames[key] + (" " if token.endswith(" ") else "")
        return token

    token_re = re.compile(r"\\\S+\s|[A-Za-z_][A-Za-z0-9_$]*(?:\[\d+\])?")
    head_end = body.index(";") + 1
    head, rest = body[:head_end], body[head_end:]
    rest = token_re.sub(replace, rest)

    # A renamed bit of a vector must never be used through the whole vector.
    vectors = {net.split("[")[0] for net in renames if "[" in net}
    for line in rest.splitlines():
        if DECL_RE.match(line):
            continue
        for token in token_re.finditer(line):
            if token.group(0).strip() in vectors:
                fail(f"the vector {token.group(0).strip()} is used whole: {line.strip()[:80]}")
    new_ports = new_inputs + new_outputs
    head = head.rstrip(");") + ", " + ", ".join(new_ports) + ");"
    declarations = "".join(f"  input {name};\n" for name in new_inputs)
    declarations += "".join(f"  output {name};\n" for name in new_outputs)
    cells = "".join(f"  {args.buffer} {name}__buffer (\n    .A({name}),\n    .Y({net})\n  );\n"
                    for name, net in buffers)
    rest = rest.replace("endmodule", cells + "endmodule", 1)
    open(args.out, "w").write(head + "\n" + declarations + rest)
    print(f"pnr_ports: {args.top}: {len(found)} boxes, {len(new_inputs)} inputs and "
          f"{len(new_outputs)} outputs added, {len(buffers)} buffers")


def pin_direction(box, pin):
    """Directions follow the port suffixes of the RTL."""
    if pin.endswith("_o"):
        return "output"
    if pin.endswith("_i") or pin.endswith("_ni"):
        return "input"
    fail(f"pin {pin} of {box} follows no port naming rule")


if __name__ == "__main__":
    main()
