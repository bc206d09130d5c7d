#!/usr/bin/env python3

import argparse
import fnmatch
import re
import sys

IDENT = r"(?:\\\S+|[A-Za-z_][A-Za-z0-9_$]*)"
DECL_RE = re.compile(r"^\s*(input|output|inout|wire)\s+(?:\[\s*(-?\d+)\s*:\s*(-?\d+)\s*\]\s*)?(.*)$", re.S)
ITEM_RE = re.compile(r"^(" + IDENT + r")\s*(?:\[\s*(-?\d+)\s*(?::\s*(-?\d+)\s*)?\])?$")
CONST_RE = re.compile(r"^(\d*)'([bBhHdDoO])([0-9a-fA-FxXzZ_]+)$")
INSTANCE_RE = re.compile(r"^\s*(" + IDENT + r")\s+(?:#\s*\(.*?\)\s*)?(" + IDENT + r")\s*\((.*)\)\s*$", re.S)


def fail(message):
    sys.exit(f"netlist_rebox: {message}")


def statements(text, top):
    """Statements of one module, split at semicolons, with their offsets in the text."""
    match = re.search(r"^\s*module\s+" + re.escape(top) + r"\b", text, re.M)
    if not match:
        fail(f"no module {top}")
    end = re.compile(r"^\s*endmodule\b", re.M).search(text, match.end())
    if not end:
        fail(f"module {top} has no end")
    result = []
    for part in re.finditer(r"[^;]*;", text[match.start():end.start()], re.S):
        result.append((match.start() + part.start(), match.start() + part.end(), part.group(0)))
    return result, end.start()


def declarations(parts):
    widths = {}
    ports = {}
    wires = set()
    for _, _, statement in parts:
        match = DECL_RE.match(statement.rstrip(";"))
        if not match:
            continue
        kind = match.group(1)
        rng = (int(match.group(2)), int(match.group(3))) if match.group(2) is not None else None
        for name in re.split(r"\s*,\s*", match.group(4).strip()):
            if not name:
                continue
            widths[name] = rng
            if kind == "wire":
                wires.add(name)
            else:
                ports[name] = kind
    return widths, ports, wires


def bit_names(name, rng):
    if rng is None:
        return [name]
    high, low = rng
    step = 1 if high >= low else -1
    return [f"{name}[{i}]" for i in range(high, low - step, -step)]


def constant_bits(size, base, digits):
    digits = digits.replace("_", "").lower()
    width = int(size) if size else 32
    if base in "bB":
        bits = digits
    elif base in "hH":
        bits = "".join(c * 4 if c in "xz" else format(int(c, 16), "04b") for c in digits)
    elif base in "oO":
        bits = "".join(c * 3 if c in "xz" else format(int(c, 8), "03b") for c in digits)
    else:
        bits = format(int(digits), "b")
    bits = bits[-width:].rjust(width, bits[0] if bits[0] in "xz" else "0")
    return [f"1'b{b}" for b in bits]


def expression_bits(expr, widths):
    """Bits of a connection, most significant first."""
    expr = expr.strip()
    if not expr:
        return []
    if expr.startswith("{"):
        if not expr.endswith("}"):
            fail(f"cannot read the connection {expr[:60]}")
        bits = []
        for item in split_top(expr[1:-1]):
            bits.extend(expression_bits(item, widths))
        return bits
    match = CONST_RE.match(expr)
    if match:
        return constant_bits(*match.groups())
    match = ITEM_RE.match(expr)
    if not match:
        fail(f"cannot read the connection {expr[:60]}")
    name = match.group(1)
    if match.group(2) is None:
        if name not in widths:
            fail(f"undeclared net {name}")
        return bit_names(name, widths[name])
    if match.group(3) is None:
        return [f"{name}[{match.group(2)}]"]
    return bit_names(name, (int(match.group(2)), int(match.group(3))))


def split_top(text):
    items, depth, start = [], 0, 0
    for index, char in enumerate(text):
        if char == "{":
            depth += 1
        elif char == "}":
            depth -= 1
        elif char == "," and depth == 0:
            items.append(text[start:index])
            start = index + 1
    items.append(text[start:])
    return [item for item in items if item.strip()]


def pins_of(body):
    pins = []
    for match in re.finditer(r"\.(\w+)\s*\(", body):
        start = position = match.end()
        depth = 1
        while depth:
            depth += {"(": 1, ")": -1}.get(body[position], 0)
            position += 1
        pins.append((match.group(1), body[start:position - 1]))
    return pins


def pin_direction(pin):
    """Directions follow the port suffixes of the RTL."""
    if pin.endswith("_o"):
        return "output"
    if pin.endswith("_i") or pin.endswith("_ni"):
        return "input"
    fail(f"pin {pin} follows no port naming rule")


def port_name(instance, pin, bit):
    """Name that the layout gives the port of one bit of a child's pin."""
    name = f"{instance.lstrip(chr(92))}__{pin}__{bit}"
    return name.replace(".", "_").replace("[", "_").replace("]", "")


def written(name):
    """An escaped name ends at white space."""
    return name + " " if name.startswith("\\") else name


def main():
    parser = argparse.ArgumentParser(
        description="Routed netlist of a layout unit with its children put back as black boxes")
    parser.add_argument("--routed", required=True, help="routed netlist of the unit")
    parser.add_argument("--synthesized", required=True, help="synthesized netlist, boxes in place")
    parser.add_argument("--top", required=True)
    parser.add_argument("--boxes", default="", help="modules laid out apart")
    parser.add_argument("--drop", action="append", default=[],
                        help="pattern of cells without pins that are dropped")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    boxes = args.boxes.replace(",", " ").split()

    routed = open(args.routed).read()
    routed_parts, routed_end = statements(routed, args.top)
    routed_widths, routed_ports, routed_wires = declarations(routed_parts)

    # BOX INSTANCES OF THE SYNTHESIZED NETLIST
    instances = []
    synth_widths, synth_ports = {}, {}
    if boxes:
        synthesized = open(args.synthesized).read()
        synth_parts, _ = statements(synthesized, args.top)
        synth_widths, synth_ports, _ = declarations(synth_parts)
        box_re = re.compile(r"^(" + "|".join(re.escape(b) for b in boxes) + r")(?:__\w+)?$")
        for _, _, statement in synth_parts:
            match = INSTANCE_RE.match(statement.rstrip(";"))
            if match and box_re.match(match.group(1)):
                pins = [(pin, expression_bits(expr, synth_widths)) for pin, expr in pins_of(match.group(3))]
                instances.append((match.group(1), match.group(2).strip(), pins))
        found = {box_re.match(cell).group(1) for cell, _, _ in instances}
        if found != set(boxes):
            fail(f"boxes without an instance in the synthesized netlist: {sorted(set(boxes) - found)}")
    added = set(routed_ports) - set(synth_ports) if boxes else set()
    turned = sorted(name for name in synth_ports
                    if name in routed_ports and routed_ports[name] != synth_ports[name])
    if turned:
        fail("ports whose direction differs after layout: " + ", ".join(
            f"{name} ({synth_ports[name]}, now {routed_ports[name]})" for name in turned[:8]))
    # Ports that only boxes used are left out of the unit, and come back here.
    restored = [name for name in synth_ports if name not in routed_ports]
    port_bits = {bit for name in synth_ports for bit in bit_names(name, synth_widths[name])}

    # BOX PINS TO ROUTED NETS
    # A net of the synthesized netlist keeps the port name that the layout gave it at one of
    # its box pins, a port of the unit keeps its own name, and a wire from box to box gets a
    # new name.
    routed_name = {}
    box_driven = set()
    for _, instance, pins in instances:
        for pin, bits in pins:
            for index, net in enumerate(reversed(bits)):
                name = port_name(instance, pin, index)
                if pin_direction(pin) == "output":
                    box_driven.add(net)
                if name in added:
                    if net in routed_name and routed_name[net] != name:
                        fail(f"{net} has two ports, {routed_name[net]} and {name}")
                    routed_name[net] = name

    used = set()
    new_wires = []
    assigns = []
    new_instances = []
    for cell, instance, pins in instances:
        connections = []
        for pin, bits in pins:
            routed_bits = []
            for index, net in enumerate(reversed(bits)):
                name = port_name(instance, pin, index)
                output = pin_direction(pin) == "output"
                if net.startswith("1'b"):
                    if output:
                        fail(f"{instance}.{pin}[{index}] drives a constant")
                    routed_bits.append(net)
                elif net in port_bits:
                    routed_bits.append(net)
                    if name in added:
                        # the unit's cells read the port through a port of their own
                        if not output:
                            fail(f"{instance}.{pin}[{index}] reads port {net} beside port {name}")
                        assigns.append((name, net))
                elif net in routed_name:
                    routed_bits.append(routed_name[net])
                elif net in box_driven:
                    wire = "rebox__" + re.sub(r"[^A-Za-z0-9_]", "_", net.lstrip("\\"))
                    if wire not in new_wires:
                        new_wires.append(wire)
                    routed_bits.append(wire)
                else:
                    fail(f"{instance}.{pin}[{index}] ({net}) has no net in the routed netlist")
                if name in added:
                    used.add(name)
            connections.append((pin, list(reversed(routed_bits))))
        new_instances.append((cell, instance, connections))
    if added - used:
        fail(f"ports of the routed netlist that no box pin takes: {sorted(added - used)[:8]}")

    # EDITS OF THE ROUTED NETLIST
    dropped = 0
    edits = []
    for start, end, statement in routed_parts:
        text = statement.rstrip(";")
        head = re.match(r"^\s*module\s+" + re.escape(args.top) + r"\s*\((.*)\)\s*$", text, re.S)
        if head:
            names = [n.strip() for n in head.group(1).split(",") if n.strip()]
            kept = [written(n) for n in names if n not in added] + [written(n) for n in restored]
            edits.append((start, end, f"\nmodule {args.top} (" + ",\n    ".join(kept) + ");"))
            continue
        match = DECL_RE.match(text)
        if match and match.group(1) in ("input", "output"):
            names = [n.strip() for n in re.split(r"\s*,\s*", match.group(4).strip()) if n.strip()]
            if any(n in added for n in names):
                if not all(n in added for n in names) or match.group(2) is not None:
                    fail(f"an added port is declared beside others: {text.strip()[:80]}")
                # a port that also has a net declaration keeps only that one
                names = [n for n in names if n not in routed_wires]
                edits.append((start, end, "\n wire " + ", ".join(names) + ";" if names else ""))
            continue
        match = INSTANCE_RE.match(text)
        if match and any(fnmatch.fnmatchcase(match.group(1), p) for p in args.drop):
            if match.group(3).strip():
                fail(f"{match.group(1)} {match.group(2)} has pins and cannot be dropped")
            edits.append((start, end, ""))
            dropped += 1

    known = set(routed_widths) | set(new_wires) | set(restored)
    for name in restored:
        for bit in bit_names(name, synth_widths[name]):
            known.add(bit)

    def reference(bit):
        if bit.startswith("1'b"):
            return bit
        if bit not in known and bit.split("[")[0] not in known:
            fail(f"unknown net {bit}")
        return written(bit)

    lines = []
    for name in restored:
        rng = synth_widths[name]
        width = f"[{rng[0]}:{rng[1]}] " if rng else ""
        lines.append(f" {synth_ports[name]} {width}{written(name)};\n")
    lines += [f" wire {name};\n" for name in new_wires]
    lines += [f" assign {name} = {written(net)};\n" for name, net in assigns]
    for cell, instance, connections in new_instances:
        pin_text = [f"    .{pin}({{" + ", ".join(reference(b) for b in bits) + "})"
                    for pin, bits in connections]
        lines.append(f" {cell} {written(instance)} (\n" + ",\n".join(pin_text) + ");\n")

    out = []
    position = 0
    for start, end, replacement in edits:
        out.append(routed[position:start])
        out.append(replacement)
        position = end
    out.append(routed[position:routed_end])
    out.append("".join(lines))
    out.append(routed[routed_end:])
    open(args.out, "w").write("".join(out))
    print(f"netlist_rebox: {args.top}: {len(new_instances)} boxes put back on {len(used)} ports, "
          f"{len(restored)} ports of the unit restored, {dropped} cells without pins dropped")


if __name__ == "__main__":
    main()
