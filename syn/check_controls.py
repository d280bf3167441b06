#!/usr/bin/env python3
"""Clock and reset nets of a flat netlist"""

import argparse
import gzip
import re
import sys


def fail(message):
    print(f"check_controls: FAILED: {message}")
    sys.exit(1)


def open_text(path):
    if path.endswith(".gz"):
        return gzip.open(path, "rt")
    return open(path)


def read_liberty(paths):
    """Return each cell's pins, clock pins, clear and preset pins and kind."""
    cells = {}
    for path in paths:
        with open_text(path) as handle:
            text = handle.read()
        text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
        text = text.replace("\\\n", " ")
        closing = match_braces(text)
        for match in re.finditer(r"\bcell\s*\(\s*\"?([\w]+)\"?\s*\)\s*\{", text):
            start = match.end() - 1
            cells[match.group(1)] = parse_cell(text, start, closing[start], closing)
    return cells


def match_braces(text):
    closing = {}
    stack = []
    for match in re.finditer(r"[{}]", text):
        if match.group() == "{":
            stack.append(match.start())
        elif not stack:
            fail("unbalanced braces in a Liberty file")
        else:
            closing[stack.pop()] = match.start()
    if stack:
        fail("unbalanced braces in a Liberty file")
    return closing


def top_level(text, start, end, closing):
    """Text of a group without its inner groups."""
    parts = []
    index = start + 1
    while True:
        brace = text.find("{", index, end)
        if brace < 0:
            parts.append(text[index:end])
            return "".join(parts)
        parts.append(text[index:brace])
        index = closing[brace] + 1


def parse_cell(text, start, end, closing):
    cell = {"pins": {}, "clocks": set(), "controls": set(), "sequential": False}
    body = top_level(text, start, end, closing)
    group = re.compile(r"\b(pin|bus|ff|latch|ff_bank|latch_bank|statetable|memory)\s*\(([^)]*)\)\s*\{")
    index = start + 1
    while True:
        match = group.search(text, index, end)
        if not match:
            break
        brace = match.end() - 1
        inner = top_level(text, brace, closing[brace], closing)
        kind = match.group(1)
        index = closing[brace] + 1

        # Record pins and buses with their direction, function and clock flag
        if kind in ("pin", "bus"):
            name = match.group(2).strip().strip('"')
            direction = re.search(r"\bdirection\s*:\s*\"?(\w+)\"?", inner)
            function = re.search(r"\bfunction\s*:\s*\"([^\"]*)\"", inner)
            cell["pins"][name] = {
                "direction": direction.group(1) if direction else "",
                "function": function.group(1).strip() if function else None,
            }
            if re.search(r"\bclock\s*:\s*true", inner):
                cell["clocks"].add(name)
            if kind == "bus":
                index = brace + 1
            continue

        # Take clock, clear and preset pins from flip-flop and latch groups
        cell["sequential"] = True
        if kind in ("latch", "latch_bank"):
            cell["latch"] = True
        for key in ("clocked_on", "enable"):
            found = re.search(rf"\b{key}\s*:\s*\"([^\"]*)\"", inner)
            if found:
                cell["clocks"].update(re.findall(r"[A-Za-z_]\w*", found.group(1)))
        for key in ("clear", "preset"):
            found = re.search(rf"\b{key}\s*:\s*\"([^\"]*)\"", inner)
            if found:
                cell["controls"].update(re.findall(r"[A-Za-z_]\w*", found.group(1)))
    if re.search(r"\bis_macro_cell\s*:\s*true", body):
        cell["sequential"] = True
    return cell


def read_netlist(path, top):
    """Return the top's ports and instances (cell, name, pin to net) of a flat netlist."""
    with open_text(path) as handle:
        text = handle.read()
    text = re.sub(r"//[^\n]*", "", text)
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)

    start = re.search(rf"\bmodule\s+{re.escape(top)}\b", text)
    if not start:
        fail(f"module {top} is not in {path}")
    if len(re.findall(r"^\s*module\b", text, re.M)) != 1:
        fail(f"{path} holds more than one module, so it is not flat")
    end = text.find("endmodule", start.end())
    body = text[start.end():end]

    inputs = set()
    for match in re.finditer(r"\binput\s+(?:wire\s+)?(\[[^\]]*\]\s*)?([^;]+);", body):
        for name in match.group(2).split(","):
            inputs.add(name.strip())

    aliases = {}
    for match in re.finditer(r"\bassign\s+(\S+(?:\s*\[\d+\])?)\s*=\s*(\S+(?:\s*\[\d+\])?)\s*;", body):
        aliases[normal(match.group(1))] = normal(match.group(2))

    instances = []
    statement = re.compile(r"^\s*([A-Za-z_]\w*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*)\)\s*$", re.S)
    statements = body.split(";")
    if not statements[0].strip().startswith("("):
        fail(f"module {top} has no port list")
    for raw in statements[1:]:
        raw = raw.strip()
        if not raw or re.match(r"(input|output|inout|wire|assign|reg)\b", raw):
            continue
        match = statement.match(raw)
        if not match:
            fail(f"unparsed statement in {path}: {raw[:80]}")
        cell, name, connections = match.groups()
        pins = {}
        for pin in re.finditer(r"\.(\w+)\s*\(\s*((?:\\\S+\s*)?[^()]*?)\s*\)", connections):
            pins[pin.group(1)] = normal(pin.group(2))
        instances.append((cell, name.lstrip("\\"), pins))
    return inputs, aliases, instances


def normal(net):
    net = net.strip()
    if net.startswith("\\"):
        parts = net[1:].split()
        net = parts[0] + ("".join(parts[1:]) if len(parts) > 1 else "")
    return re.sub(r"\s+", "", net)


def port_base(net):
    return re.sub(r"\[\d+\]$", "", net)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--clock", required=True)
    parser.add_argument("--reset", required=True)
    parser.add_argument("--synchronizer", required=True,
                        help="start of the instance names of the reset synchronizer")
    args = parser.parse_args()

    cells = read_liberty(args.lib)
    print(f"check_controls: {len(cells)} library cells read")
    inputs, aliases, instances = read_netlist(args.netlist, args.top)
    print(f"check_controls: {len(instances)} instances in {args.netlist}")

    # Find the driver of every net
    drivers = {}
    unknown = set()
    for cell, name, pins in instances:
        if cell not in cells:
            unknown.add(cell)
            continue
        for pin, net in pins.items():
            info = cells[cell]["pins"].get(pin)
            if info is None:
                bus = [p for p in cells[cell]["pins"] if re.match(rf"{re.escape(pin)}\[", p)]
                if bus:
                    info = cells[cell]["pins"][bus[0]]
                else:
                    fail(f"{name}: cell {cell} has no pin {pin}")
            if info["direction"] == "output" and net:
                if net in drivers:
                    fail(f"net {net} has two drivers")
                drivers[net] = (cell, name, pin)
    if unknown:
        fail("cells missing from the libraries: " + ", ".join(sorted(unknown)))

    def source(net):
        """Follow buffers and inverters back to the source of a net."""
        inverted = False
        seen = set()
        while True:
            if net in seen:
                fail(f"loop through buffers at {net}")
            seen.add(net)
            if net in aliases:
                net = aliases[net]
                continue
            if re.fullmatch(r"1'b[01]", net):
                return ("constant", int(net[-1]) ^ inverted)
            if port_base(net) in inputs:
                return ("input", net, inverted)
            if net not in drivers:
                fail(f"net {net} has no driver")
            cell, name, pin = drivers[net]
            function = cells[cell]["pins"][pin]["function"]
            input_pins = [p for p, info in cells[cell]["pins"].items() if info["direction"] == "input"]
            if function in ("1", "0") and not input_pins:
                return ("constant", int(function) ^ inverted)
            if cells[cell]["sequential"]:
                return ("register", name, inverted)
            inverts = None
            if len(input_pins) == 1 and function is not None:
                pin_name = input_pins[0]
                if re.fullmatch(rf"\(?\s*{pin_name}\s*\)?", function):
                    inverts = False
                elif re.fullmatch(rf"\(?\s*(!\s*{pin_name}|{pin_name}\s*')\s*\)?", function):
                    inverts = True
            if inverts is None:
                return ("logic", name, cell)
            inverted ^= inverts
            net = instances_by_name[name].get(input_pins[0], "")

    instances_by_name = {name: pins for _, name, pins in instances}

    # Let a unit without the synchronizer take its clears from the reset input
    synchronized = any(name.startswith(args.synchronizer) for _, name, _ in instances)
    if not synchronized:
        print(f"check_controls: no {args.synchronizer} instance, so clears come from {args.reset}")

    # Trace every clock pin back to the clock input
    clock_pins = 0
    control_pins = 0
    tied = 0
    problems = []
    for cell, name, pins in instances:
        info = cells[cell]
        if info.get("latch"):
            problems.append(f"{name} is a latch ({cell})")
        for pin in sorted(info["clocks"]):
            if not pins.get(pin):
                problems.append(f"clock pin {name}/{pin} is not connected")
                continue
            found = source(pins[pin])
            if found[0] != "input" or port_base(found[1]) != args.clock:
                problems.append(f"clock pin {name}/{pin} comes from {found}")
            clock_pins += 1

        # Trace clears and presets to the synchronizer, its input or a tie
        for pin in sorted(info["controls"]):
            if not pins.get(pin):
                problems.append(f"control pin {name}/{pin} is not connected")
                continue
            found = source(pins[pin])
            control_pins += 1
            if found[0] == "constant":
                tied += 1
                continue
            takes_input = name.startswith(args.synchronizer) or not synchronized
            if found[0] == "input" and port_base(found[1]) == args.reset and takes_input:
                continue
            if found[0] == "register" and found[1].startswith(args.synchronizer) and synchronized \
                    and not name.startswith(args.synchronizer):
                continue
            problems.append(f"control pin {name}/{pin} comes from {found}")

    for problem in problems[:20]:
        print(f"check_controls: {problem}")
    if clock_pins == 0 or control_pins == 0:
        fail("no clock or control pin was found")
    print(f"check_controls: {clock_pins} clock pins from {args.clock}, "
          f"{control_pins - tied} clear and preset pins from the reset synchronizer or {args.reset}, "
          f"{tied} tied")
    if problems:
        fail(f"{len(problems)} clock, clear or preset pins have another driver")
    print("check_controls: every clock and control pin is driven through buffers and inverters alone")


if __name__ == "__main__":
    main()
