#!/usr/bin/env python3

import argparse
import re
import sys

# Instances as synthesis writes them, one pin a line
INSTANCE_RE = re.compile(r"^  (\S+) (\\\S+ |\S+) \(\n(.*?)\n  \);\n", re.M | re.S)
PIN_RE = re.compile(r"\.(\w+)\((.*?)\)(?:,|$)", re.M)
RESET_PINS = ("RESETN", "SETN")


def fail(message):
    sys.exit(f"netlist_drop_reset: {message}")


def module_span(text, module):
    match = re.search(r"^module " + re.escape(module) + r"\(", text, re.M)
    if not match:
        fail(f"no module {module}")
    end = text.find("\nendmodule", match.start())
    if end < 0:
        fail(f"module {module} has no end")
    return match.start(), end


def main():
    parser = argparse.ArgumentParser(
        description="Copy of a netlist whose flop behind one output has no reset")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--module", required=True, help="module that drives the output")
    parser.add_argument("--port", required=True, help="output port of that module")
    parser.add_argument("--reset", default="rst_ni", help="reset net of the module")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    text = open(args.netlist).read()
    start, end = module_span(text, args.module)
    body = text[start:end]

    # DRIVERS
    drivers = {}
    for match in INSTANCE_RE.finditer(body):
        pins = dict((pin, net.strip()) for pin, net in PIN_RE.findall(match.group(3)))
        for pin in ("Y", "Q", "QN"):
            if pin in pins:
                drivers[pins[pin]] = (match, pins)

    # TRACE
    net = args.port
    for _ in range(16):
        if net not in drivers:
            fail(f"{net} in {args.module} has no cell driver")
        match, pins = drivers[net]
        if any(pin in pins for pin in RESET_PINS):
            break
        if set(pins) != {"A", "Y"}:
            fail(f"{net} is driven by {match.group(1)}, neither a buffer nor a flop with reset")
        net = pins["A"]
    else:
        fail(f"no flop found behind {args.port}")

    # PLANT
    cell, instance, connections = match.group(1), match.group(2).strip(), match.group(3)
    changed = connections
    for pin in RESET_PINS:
        if pins.get(pin) == args.reset:
            changed = changed.replace(f".{pin}({pins[pin]})", f".{pin}(1'b1)")
            print(f"netlist_drop_reset: {args.module}.{instance} ({cell}) pin {pin} tied to 1, "
                  f"was {pins[pin]}")
    if changed == connections:
        fail(f"{instance} behind {args.port} has no pin on {args.reset}")
    at = start + match.start(3)
    text = text[:at] + changed + text[at + len(connections):]
    open(args.out, "w").write(text)


if __name__ == "__main__":
    main()
