#!/usr/bin/env python3
"""Check that the port budgets of the layout units add up across every crossing.

Each unit is timed alone against the budget that unit.sdc gives its ports, so no unit run
shows when the two ends of a crossing use different entries. This script evaluates unit.sdc
in tclsh for every unit, with stub commands on the port list of the unit netlist, and
follows every bit through the netlists of the parents, which hold their children as black
boxes, from the unit output that drives it to each unit input that receives it. A crossing
meets setup when the driver's valid time plus the wire and the skew is no later than the
receiver's arrival. It meets hold when the driver's hold time plus the least wire, less the
skew, is no earlier than the receiver's minimum input delay.

Exits 1 on a violation, a missing or unreadable netlist, a parent that holds a cell other
than its children and tie cells, an error in the Tcl, or a port bit without a single
driver. Ports of the block are listed with their budget, and unit outputs that no unit reads
are listed, neither of them judged. With --self-check, the check runs on copies of unit.sdc
that each lack one entry of a paired crossing, and fails unless the copy shows a new
violation on that entry's ports. With --wiring, only the netlist of one parent is read.
"""

import argparse
import fnmatch
import os
import re
import subprocess
import sys
import tempfile
from collections import defaultdict

# Entries that the self-check removes from its copy of unit.sdc. A lost entry breaks its
# crossing when it is an early output or a late input. A lost late output only tightens the
# budget of its own unit, so the flip plane is tested on the side of bf_core.
PLANTED = [
    ("dgn_ms_pass", "output_budget", "app_rdata_o*"),
    ("dgn_bf_core", "input_budget", "fp_rd_data_i*"),
]

# NETLIST SYNTAX
IDENT = r"(?:\\\S+\s|[A-Za-z_][A-Za-z0-9_$]*)"
BIT_RE = re.compile(r"^(.*?)\[(\d+)\]$")
PORT_RE = re.compile(r"^[ \t]*(input|output|inout)\b([^;]*);", re.M)
DECL_RE = re.compile(r"^(input|output|inout|wire)\s+(?:\[(\d+):(\d+)\]\s*)?(.*)$", re.S)
ITEM_RE = re.compile(r"^(" + IDENT + r")\s*(?:\[(\d+)(?::(\d+))?\])?$")
CONST_RE = re.compile(r"^(\d*)'[bB]([01_]+)$")
ASSIGN_RE = re.compile(r"^assign\s+(.*?)\s*=\s*(.*)$", re.S)
INSTANCE_RE = re.compile(r"^(" + IDENT + r")\s*(?:#\s*\(.*?\)\s*)?(" + IDENT + r")\s*\((.*)\)$", re.S)
# A constant that a parent ties to a pin of a child is written as a tie cell, which counts
# as a constant and not as logic of the parent.
TIE_RE = re.compile(r"^TIE(HI|LO)\w*$")

# Stub commands for unit.sdc, each unit in an interpreter of its own. A command without a
# stub is an error, so a new command in unit.sdc stops the check until it is modelled here.
TCL = r"""
set stubs {
  proc current_design {} { return $::budget_unit }
  proc get_name {object} { return $object }
  proc all_inputs {} { return $::budget_inputs }
  proc all_outputs {} { return $::budget_outputs }
  proc get_clocks {name} { return $name }
  proc get_pins {name} { return $name }
  foreach command {create_clock set_clock_latency set_driving_cell set_load} { proc $command {args} {} }
  proc delete_from_list {items removed} {
    set kept {}
    foreach item $items { if {$item ni $removed} { lappend kept $item } }
    return $kept
  }
  proc get_ports {args} {
    set quiet [expr {[lindex $args 0] eq "-quiet"}]
    if {[llength $args] != $quiet + 1} { error "get_ports $args: unexpected arguments" }
    set found {}
    foreach port [concat $::budget_inputs $::budget_outputs] {
      set bus [regsub {\[[0-9]+\]$} $port ""]
      foreach pattern [lindex $args $quiet] {
        if {[string match $pattern $port] || [string match $pattern $bus]} { lappend found $port; break }
      }
    }
    if {!$quiet && ![llength $found]} { error "get_ports [lindex $args 0] matches no port" }
    return $found
  }
  proc set_input_delay {args} { budget_delay input $args }
  proc set_output_delay {args} { budget_delay output $args }
  proc budget_delay {direction arguments} {
    set bounds {max min}
    set value {}
    for {set i 0} {$i < [llength $arguments] - 1} {incr i} {
      set word [lindex $arguments $i]
      switch -- $word {
        -clock - -reference_pin { incr i }
        -max - -min { set bounds [string range $word 1 end] }
        default {
          if {$value ne "" || ![string is double -strict $word]} { error "set_${direction}_delay $arguments" }
          set value $word
        }
      }
    }
    foreach port [lindex $arguments end] {
      if {![info exists ::budget_direction($port)] || $::budget_direction($port) ne $direction} {
        error "set_${direction}_delay on $port, which is no $direction"
      }
      foreach bound $bounds { set ::budget_delay($port,$bound) $value }
    }
  }
  proc budget_report {} {
    foreach list {output_budget input_budget} {
      foreach {patterns time reason} [expr {[info exists ::$list] ? [set ::$list] : {}}] {
        foreach port [get_ports -quiet $patterns] { set entry($port) "$list {$patterns}" }
        foreach pattern $patterns {
          if {![llength [get_ports -quiet [list $pattern]]]} { puts [join [list $::budget_unit ! $list $pattern] \t] }
        }
      }
    }
    foreach port [concat $::budget_inputs $::budget_outputs] {
      set line [list $::budget_unit $port]
      foreach bound {max min} {
        lappend line [expr {[info exists ::budget_delay($port,$bound)] ? $::budget_delay($port,$bound) : ""}]
      }
      puts [join [lappend line [expr {[info exists entry($port)] ? $entry($port) : "default"}]] \t]
    }
    foreach name {clock_period skew wire_max wire_min} { puts [join [list $::budget_unit = $name [set ::$name]] \t] }
  }
}

foreach {unit ports} [lrange $argv 1 end] {
  set child [interp create]
  $child eval $stubs
  set file [open $ports]
  set lists {input {} output {}}
  foreach {direction port} [read $file] {
    dict lappend lists $direction $port
    $child eval [list set ::budget_direction($port) $direction]
  }
  close $file
  $child eval [list set ::budget_unit $unit]
  $child eval [list set ::budget_inputs [dict get $lists input]]
  $child eval [list set ::budget_outputs [dict get $lists output]]
  if {[catch {$child eval [list source [lindex $argv 0]]; $child eval budget_report} message]} {
    puts stderr "$unit: $message"
    exit 1
  }
  interp delete $child
}
"""


class CheckError(Exception):
    pass


def fail(message):
    raise CheckError(message)


def read_units(path):
    """Top module of every unit, and the children of every parent."""
    text = re.sub(r"\\\n", " ", open(path).read())
    values = {}
    for line in text.splitlines():
        line = line.split("#")[0].strip()
        match = re.match(r"^(\w+)\s*[?:]?=\s*(.*)$", line)
        if line and not match:
            fail(f"{path}: cannot read '{line}'")
        if match:
            values[match.group(1)] = match.group(2).split()
    units = {}
    for unit in values.get("PNR_UNITS", []):
        if len(values.get(f"PNR_TOP_{unit}", [])) != 1:
            fail(f"{path}: no single PNR_TOP_{unit}")
        units[unit] = values[f"PNR_TOP_{unit}"][0]
    parents = {parent: values.get(f"PNR_CHILDREN_{parent}", []) for parent in values.get("PNR_PARENTS", [])}
    if not units or not parents or not all(parents.values()):
        fail(f"{path}: no PNR_UNITS, no PNR_PARENTS, or a parent without PNR_CHILDREN")
    return units, parents


def read_netlist(path):
    try:
        text = open(path).read()
    except OSError as error:
        fail(f"cannot read the netlist {path}: {error.strerror}")
    if not text.rstrip().endswith("endmodule"):
        fail(f"the netlist {path} ends early")
    return text


def net_bits(name, widths):
    if widths.get(name) is None:
        return [name]
    high, low = widths[name]
    step = 1 if high >= low else -1
    return [f"{name}[{index}]" for index in range(high, low - step, -step)]


def declare(match, widths, ports):
    """Widths of the names of one declaration, and the direction of each port bit."""
    kind, high, low, names = match.groups()
    for name in names.split(","):
        name = name.strip()
        widths[name] = (int(high), int(low)) if high is not None else None
        if kind != "wire":
            ports.update(dict.fromkeys(net_bits(name, widths), kind))


def unit_ports(text):
    """Direction of every port bit of a unit netlist, and the widths of its ports."""
    widths, ports = {}, {}
    for match in PORT_RE.finditer(text):
        declaration = DECL_RE.match(" ".join(match.group(0).split()).rstrip(";"))
        if not declaration:
            fail(f"cannot read the declaration '{match.group(0).strip()[:80]}'")
        declare(declaration, widths, ports)
    return widths, ports


def expression_bits(expr, widths):
    """Bits of a connection, most significant first. None stands for a constant bit."""
    expr = expr.strip()
    if not expr:
        return []
    if expr.startswith("{") and expr.endswith("}"):
        return [bit for item in expr[1:-1].split(",") if item.strip() for bit in expression_bits(item, widths)]
    match = CONST_RE.match(expr)
    if match:
        return [None] * int(match.group(1) or len(match.group(2).replace("_", "")))
    match = ITEM_RE.match(expr + (" " if expr.startswith("\\") else ""))
    if not match or match.group(1).strip() not in widths:
        fail(f"cannot read the connection '{expr[:60]}'")
    name, high, low = match.group(1).strip(), match.group(2), match.group(3)
    if high is None:
        return net_bits(name, widths)
    return net_bits(name, {name: (int(high), int(low if low is not None else high))})


def pins_of(body):
    pins = {}
    for match in re.finditer(r"\.(\w+)\s*\(", body):
        position, depth = match.end(), 1
        while depth:
            depth += {"(": 1, ")": -1}.get(body[position], 0)
            position += 1
        pins[match.group(1)] = body[match.end():position - 1]
    return pins


class Parent:
    """Netlist of a parent that holds only its children as black boxes, ties and wires."""

    def __init__(self, path, top, children):
        text = read_netlist(path)
        modules = re.findall(r"^module\s+(" + IDENT + r")", text, re.M)
        if [module.strip() for module in modules] != [top]:
            fail(f"{path}: expected the single module {top}, found {modules}")
        statements = [" ".join(part.split()) for part in text[text.index(";") + 1:text.rindex("endmodule")].split(";")]
        self.widths, self.ports = {}, {}
        self.instances, self.assigns, self.ties = [], [], []
        for statement in filter(None, statements):
            match = DECL_RE.match(statement)
            if match:
                declare(match, self.widths, self.ports)
        for statement in filter(None, statements):
            assign, instance = ASSIGN_RE.match(statement), INSTANCE_RE.match(statement)
            if DECL_RE.match(statement):
                continue
            if assign:
                self.assigns.append([expression_bits(side, self.widths) for side in assign.groups()])
            elif instance and instance.group(1).strip() in children:
                cell, name, body = (group.strip() for group in instance.groups())
                self.instances.append((cell, name, {pin: expression_bits(expr, self.widths)
                                                    for pin, expr in pins_of(body).items()}))
            elif instance and TIE_RE.match(instance.group(1)) and len(pins_of(instance.group(3))) == 1:
                self.ties += [(instance.group(2).strip(), net)
                              for net in expression_bits(*pins_of(instance.group(3)).values(), self.widths)]
            else:
                fail(f"{top} holds '{statement[:80]}', which is neither a child, a tie cell nor a wire")
        placed = sorted(cell for cell, _, _ in self.instances)
        if placed != sorted(children):
            fail(f"{top} places {placed}, and its children are {sorted(children)}")
        if any(len(left) != len(right) for left, right in self.assigns):
            fail(f"{top} assigns nets of different widths")

    def summary(self, top):
        return (f"{top} only wires: {len(self.instances)} children, {len(self.assigns)} assigns, "
                f"{len(self.ties)} tie cells")


def evaluate_sdc(sdc, design):
    """Input or output delays and the entry of every unit port, and the constants of the sums."""
    with tempfile.TemporaryDirectory() as folder:
        arguments = []
        for unit, ports in design.ports.items():
            with open(os.path.join(folder, unit), "w") as file:
                file.writelines(f"{direction} {{{bit}}}\n" for bit, direction in ports.items())
            arguments += [design.tops[unit], os.path.join(folder, unit)]
        with open(os.path.join(folder, "stubs.tcl"), "w") as file:
            file.write(TCL)
        try:
            result = subprocess.run(["tclsh", os.path.join(folder, "stubs.tcl"), sdc] + arguments,
                                    capture_output=True, text=True)
        except OSError as error:
            fail(f"cannot run tclsh: {error.strerror}")
    if result.returncode or result.stderr:
        fail(f"tclsh on {sdc}: {result.stderr.strip() or 'exit ' + str(result.returncode)}")
    unit_of = {top: unit for unit, top in design.tops.items()}
    budgets, constants, unmatched = defaultdict(dict), defaultdict(dict), []
    for line in result.stdout.splitlines():
        fields = line.split("\t")
        if len(fields) == 4 and fields[1] == "=":
            constants[fields[0]][fields[2]] = float(fields[3])
        elif len(fields) == 4 and fields[1] == "!":
            unmatched.append((unit_of[fields[0]], fields[2], fields[3]))
        elif len(fields) == 5 and fields[1] != "clk_i":
            if not fields[2] or not fields[3]:
                fail(f"{sdc} gives {fields[1]} of {fields[0]} no max or min delay")
            budgets[unit_of[fields[0]]][fields[1]] = (float(fields[2]), float(fields[3]), fields[4])
        elif len(fields) != 5:
            fail(f"tclsh: cannot read '{line}'")
    sums = {tuple(sorted(values.items())) for values in constants.values()}
    if len(sums) != 1 or len(budgets) != len(design.ports):
        fail(f"{sdc}: not every unit was evaluated, or not with the same constants")
    return budgets, dict(sums.pop()), unmatched


class Design:
    """Port bits of every unit netlist, joined into nets through the parents' netlists."""

    def __init__(self, build, units, parents):
        self.tops = units
        unit_of = {top: unit for unit, top in units.items()}
        self.ports, widths = {}, {}
        for unit, top in units.items():
            widths[top], self.ports[unit] = unit_ports(read_netlist(f"{build}/{unit}/syn/{top}.v"))
        netlists = {parent: Parent(f"{build}/wiring/{parent}/{parent}.v", parent, children)
                    for parent, children in parents.items()}
        for parent, netlist in netlists.items():
            widths[parent] = netlist.widths
        self.leader, self.roles = {}, {}

        # HIERARCHY
        placed = [child for children in parents.values() for child in children]
        roots = [parent for parent in parents if parent not in placed]
        for child in set(placed) | set(unit_of):
            if child not in unit_of and child not in parents or placed.count(child) != 1:
                fail(f"{child} is placed {placed.count(child)} times, and must be a unit or a parent placed once")
        if len(roots) != 1:
            fail(f"the parents {roots} are children of no parent, one is expected")

        def key(module, bit):
            return ("port", unit_of[module], bit) if module in unit_of else ("net", module, bit)

        # NETS OF THE PARENTS
        for parent, netlist in netlists.items():
            for left, right in netlist.assigns:
                for target, source in zip(left, right):
                    self.union(("net", parent, target), self.constant(parent, "assign", target)
                               if source is None else ("net", parent, source))
            for cell, net in netlist.ties:
                self.union(("net", parent, net), self.constant(parent, cell, net))
            for cell, instance, pins in netlist.instances:
                for pin, nets in pins.items():
                    if pin not in widths[cell]:
                        fail(f"{parent}: {instance} connects {pin}, which {cell} does not declare")
                    bits = net_bits(pin, widths[cell])
                    if nets and len(nets) != len(bits):
                        fail(f"{parent}: {instance}.{pin} has {len(bits)} bits, {len(nets)} connected")
                    for bit, net in zip(bits, nets):
                        self.union(key(cell, bit), self.constant(parent, instance, bit)
                                   if net is None else ("net", parent, net))

        # DRIVERS AND RECEIVERS
        for unit, ports in self.ports.items():
            for bit, direction in ports.items():
                if bit != "clk_i":
                    self.roles[("port", unit, bit)] = "driver" if direction == "output" else "receiver"
        for bit, direction in netlists[roots[0]].ports.items():
            if bit != "clk_i":
                self.union(("block", bit), ("net", roots[0], bit))
                self.roles[("block", bit)] = "driver" if direction == "input" else "receiver"

        self.groups = defaultdict(list)
        for member in self.roles:
            self.groups[self.find(member)].append(member)

    def constant(self, parent, cell, bit):
        member = ("constant", parent, cell, bit)
        self.roles[member] = "driver"
        return member

    def find(self, member):
        self.leader.setdefault(member, member)
        while self.leader[member] != member:
            self.leader[member] = self.leader[self.leader[member]]
            member = self.leader[member]
        return member

    def union(self, first, second):
        self.leader[self.find(first)] = self.find(second)


def check(design, budgets, constants):
    """Setup and hold of every crossing bit, the block ports, and the bits in no crossing."""
    result = defaultdict(list, pairs={}, tied=0)
    hop_max = constants["wire_max"] + constants["skew"]
    hop_min = constants["wire_min"] - constants["skew"]
    for members in design.groups.values():
        drivers = [key for key in members if design.roles[key] == "driver"]
        receivers = [key for key in members if design.roles[key] == "receiver"]
        if len(drivers) != 1:
            result["unplaced"] += [(key, f"{len(drivers)} drivers") for key in members if key[0] != "constant"]
            continue
        driver = drivers[0]
        if driver[0] == "constant":
            result["tied"] += sum(key[0] == "port" for key in receivers)
            continue
        if not receivers:
            result["unread"].append(driver)
            continue
        if driver[0] == "block":
            for kind, unit, *bit in receivers:
                if kind == "block":
                    result["block"].append(("input", "wired to the block output", "no unit", driver[1], kind, unit))
                    continue
                arrival, minimum, entry = budgets[unit][bit[0]]
                result["block"].append(("input", f"arrives {arrival:g}, min {minimum:g}", entry, driver[1],
                                        unit, bit[0]))
            continue
        output_max, output_min, driver_entry = budgets[driver[1]][driver[2]]
        valid = constants["clock_period"] - output_max
        for receiver in receivers:
            if receiver[0] == "block":
                result["block"].append(("output", f"valid {valid:g}, holds {-output_min:g}", driver_entry,
                                        receiver[1], driver[1], driver[2]))
                continue
            arrival, minimum, receiver_entry = budgets[receiver[1]][receiver[2]]
            setup = arrival - (valid + hop_max)
            hold = -output_min + hop_min - minimum
            pair = result["pairs"].setdefault((driver[1], receiver[1]), [0, setup, hold])
            pair[:] = [pair[0] + 1, min(pair[1], setup), min(pair[2], hold)]
            for kind, margin, sent, received in (("setup", setup, f"valid {valid:g}", f"arrives {arrival:g}"),
                                                 ("hold", hold, f"holds {-output_min:g}", f"min {minimum:g}")):
                if margin < 0:
                    result["violations"].append((kind, margin, driver[1], sent, driver_entry, receiver[1],
                                                 received, receiver_entry, driver[2], receiver[2]))
    return result


def buses(bits):
    """Bit names gathered into buses, with runs of indices."""
    indices = defaultdict(set)
    for bit in bits:
        match = BIT_RE.match(bit)
        if match:
            indices[match.group(1)].add(int(match.group(2)))
        else:
            indices[bit]
    names = []
    for bus, values in sorted(indices.items()):
        runs = []
        for value in sorted(values, reverse=True):
            if runs and runs[-1][1] == value + 1:
                runs[-1][1] = value
            else:
                runs.append([value, value])
        text = "[" + ",".join(f"{high}:{low}" if high != low else f"{high}" for high, low in runs) + "]"
        if len(runs) > 4:
            text = f"[{runs[0][0]}..{runs[-1][1]}] ({len(values)} bits in {len(runs)} runs)"
        names.append(bus + text if values else bus)
    return ", ".join(names)


def gather(rows, columns):
    """Rows merged over their last columns, which hold bit names, printed as buses."""
    merged = defaultdict(lambda: [set() for _ in range(columns)])
    for row in rows:
        for bits, bit in zip(merged[row[:-columns]], row[-columns:]):
            bits.add(bit)
    return sorted((key, [buses(bits) for bits in value]) for key, value in merged.items())


def violation_lines(violations):
    return [f"{kind} {margin:g} ps: {driver} {driver_bits} {sent} ({driver_entry}) -> "
            f"{receiver} {receiver_bits} {received} ({receiver_entry})"
            for (kind, margin, driver, sent, driver_entry, receiver, received, receiver_entry),
            (driver_bits, receiver_bits) in gather(violations, 2)]


def report(design, result, sdc, constants, unmatched):
    print(f"Port budget of {len(design.tops)} units by {sdc}: period {constants['clock_period']:g}, "
          f"wire {constants['wire_max']:g} (least {constants['wire_min']:g}), skew {constants['skew']:g} ps")
    print(f"{sum(pair[0] for pair in result['pairs'].values())} crossing bits, from driver to receiver, "
          f"between {len(result['pairs'])} pairs of units. {result['tied']} unit inputs are tied to constants.\n")
    print(f"{'Driver':<15} {'Receiver':<15} {'Bits':>6} {'Worst setup':>12} {'Worst hold':>11}")
    for (driver, receiver), (bits, setup, hold) in sorted(result["pairs"].items()):
        print(f"{driver:<15} {receiver:<15} {bits:>6} {setup:>12g} {hold:>11g}")

    rows = [(direction, BIT_RE.sub(r"\1", block_bit), budget, entry, block_bit, f"{unit} {bit}")
            for direction, budget, entry, block_bit, unit, bit in result["block"]]
    section("Block ports, not judged", [f"{direction} {block_bits}: {unit_bits}, {budget} ({entry})" for
                                        (direction, _, budget, entry), (block_bits, unit_bits) in gather(rows, 2)])
    section("Unit outputs that no unit reads, not timed",
            [f"{unit} {bits}" for (unit,), (bits,) in gather([(owner(key), key[-1]) for key in result["unread"]], 1)])
    section(f"Patterns of special budgets that match no port of their unit, which {sdc} allows",
            [" ".join(row) for row in unmatched])
    section(f"Violations: {len(result['violations'])}", violation_lines(result["violations"]))
    rows = [(owner(key), reason, key[-1]) for key, reason in result["unplaced"]]
    section(f"Port bits without a single driver: {len(result['unplaced'])}",
            [f"{unit} {bits}: {reason}" for (unit, reason), (bits,) in gather(rows, 1)])


def owner(key):
    return key[1] if key[0] == "port" else key[0]


def section(title, lines):
    print(f"\n{title}")
    for line in lines or ["none"]:
        print(f"  {line}")


def planted_copy(text, top, listname, pattern):
    """unit.sdc without one entry of one unit."""
    entry_re = re.compile(r"^[ \t]*lappend " + listname + r" \{" + re.escape(pattern) + r"\}(?:[^\n]*\\\n)*[^\n]*\n",
                          re.M)
    found = list(entry_re.finditer(text))
    arms = re.findall(r"^  (\w+) \{$", text[:found[0].start()], re.M) if len(found) == 1 else []
    if not arms or arms[-1] != top:
        fail(f"the entry {listname} {{{pattern}}} of {top} is not in the SDC exactly once")
    return text[:found[0].start()] + text[found[0].end():]


def self_check(design, sdc, baseline):
    unit_of = {top: unit for unit, top in design.tops.items()}
    caught = 0
    for top, listname, pattern in PLANTED:
        print(f"Self-check with a planted bug: {listname} {{{pattern}}} of {top} removed from a temporary "
              f"copy of {sdc}. {sdc} itself is not changed.")
        with tempfile.NamedTemporaryFile("w", suffix=".sdc") as copy:
            copy.write(planted_copy(open(sdc).read(), top, listname, pattern))
            copy.flush()
            budgets, constants, _ = evaluate_sdc(copy.name, design)
        result = check(design, budgets, constants)

        def planted(unit, bit):
            return unit == unit_of[top] and any(fnmatch.fnmatchcase(name, pattern)
                                                for name in (bit, BIT_RE.sub(r"\1", bit)))
        new = [violation for violation in result["violations"] if violation not in baseline["violations"]
               and (planted(violation[2], violation[8]) or planted(violation[5], violation[9]))]
        print(f"  {'caught' if new else 'NOT CAUGHT'}: {len(new)} new violations on its ports")
        print("".join(f"    {line}\n" for line in violation_lines(new)), end="")
        caught += bool(new)
    print(f"budget_check: self-check {'PASS' if caught == len(PLANTED) else 'FAIL'}")
    return 0 if caught == len(PLANTED) else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--build", required=True, help="folder of the layout, holding <unit>/syn/ and wiring/")
    parser.add_argument("--units", default="syn/pnr/units.mk")
    parser.add_argument("--sdc", default="syn/pnr/unit.sdc")
    parser.add_argument("--self-check", action="store_true")
    parser.add_argument("--wiring", metavar="PARENT", help="only check that the netlist of PARENT just wires")
    args = parser.parse_args()
    try:
        units, parents = read_units(args.units)
        if args.wiring:
            if args.wiring not in parents:
                fail(f"{args.wiring} is not in PNR_PARENTS of {args.units}")
            path = f"{args.build}/wiring/{args.wiring}/{args.wiring}.v"
            print(f"budget_check: {Parent(path, args.wiring, parents[args.wiring]).summary(args.wiring)}")
            return 0
        design = Design(args.build, units, parents)
        budgets, constants, unmatched = evaluate_sdc(args.sdc, design)
        result = check(design, budgets, constants)
        if args.self_check:
            return self_check(design, args.sdc, result)
        report(design, result, args.sdc, constants, unmatched)
    except CheckError as error:
        print(f"budget_check: FAIL: {error}")
        return 1
    failed = result["violations"] or result["unplaced"]
    print(f"\nbudget_check: {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
