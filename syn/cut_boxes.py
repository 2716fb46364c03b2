#!/usr/bin/env python3
"""Black boxes of a unit's netlist cut out as ports, and put back"""

import argparse
import json
import re
import sys
from pathlib import Path

INSTANCE = re.compile(r"^\s*(?P<cell>[A-Za-z_]\w*)\s+(?P<parameters>#\s*\((?:[^()]|\([^()]*\))*\)\s*)?"
                      r"(?P<name>\\\S+|[A-Za-z_][\w$]*)\s*\((?P<body>.*)\)\s*$", re.S)
CONNECTION = re.compile(r"\.(\w+)\s*\(")
DECLARATION = re.compile(r"^\s*(input|output|inout|wire)\s+(\[(\d+):(\d+)\]\s+)?(\\\S+|[A-Za-z_][\w$]*)\s*$")
CONSTANT = re.compile(r"^\d*'[bhd][0-9a-fA-FxXzZ_]+$")


class NetlistError(Exception):
    pass


def split_statements(text):
    """Split a netlist body into statements, keeping escaped names whole"""
    statements = []
    start = 0
    position = 0
    while position < len(text):
        char = text[position]
        if char == "\\":
            while position < len(text) and not text[position].isspace():
                position += 1
            continue
        if char == "/" and text.startswith("/*", position):
            position = text.index("*/", position) + 2
            continue
        if char == "/" and text.startswith("//", position):
            position = text.index("\n", position)
            continue
        if char == ";":
            statements.append(text[start:position])
            start = position + 1
        position += 1
    return statements, text[start:]


def connections(body):
    """Pin name and connection text of each named connection"""
    found = []
    for match in CONNECTION.finditer(body):
        depth = 1
        position = match.end()
        while depth:
            char = body[position]
            if char == "\\":
                while not body[position].isspace():
                    position += 1
                continue
            if char == "(":
                depth += 1
            elif char == ")":
                depth -= 1
            position += 1
        found.append((match.group(1), body[match.end():position - 1].strip()))
    return found


def bits_of(text):
    """Bits of a connection, most significant first"""
    text = text.strip()
    if not text:
        return []
    if text.startswith("{"):
        return [item.strip() for item in text.strip("{} \n").split(",")]
    return [text]


def read_module(path):
    text = path.read_text()
    header = re.search(r"module\s+(\S+)\s*\((.*?)\)\s*;", text, re.S)
    if not header:
        raise NetlistError(f"{path}: no module header")
    if text.count("endmodule") != 1:
        raise NetlistError(f"{path}: expected exactly one module")
    body_start = header.end()
    body_end = text.rindex("endmodule")
    statements, rest = split_statements(text[body_start:body_end])
    if rest.strip():
        raise NetlistError(f"{path}: text after the last statement: {rest.strip()[:80]!r}")
    ports = {}
    for statement in statements:
        match = DECLARATION.match(statement)
        if match and match.group(1) != "wire":
            ports[match.group(5)] = match.group(1)
    return text, header, statements, ports, body_end


def port_name(instance, pin, bit, direction):
    base = re.sub(r"[^A-Za-z0-9]+", "_", instance.lstrip("\\")).strip("_")
    return f"{base}__{pin}_{bit}_{direction}"


def cut(args):
    text, header, statements, ports, body_end = read_module(args.netlist)
    boxes = set(args.box)
    identifier = re.compile(r"(?<![\w$\\])([A-Za-z_][\w$]*)(?![\w$])")

    # Split off the box instances, and find the nets that the rest reads or drives
    kept = []
    removed = []
    used = set()
    for statement in statements:
        match = INSTANCE.match(statement)
        if match and match.group("cell") in boxes:
            pins = connections(match.group("body"))
            parameters = (match.group("parameters") or "").strip()
            removed.append({"cell": match.group("cell"), "parameters": parameters,
                            "name": match.group("name"), "pins": pins})
            continue
        kept.append(statement)
        if not DECLARATION.match(statement):
            used.update(identifier.findall(statement))
    if not removed:
        raise NetlistError(f"{args.netlist}: no instance of {', '.join(sorted(boxes))}")

    # Check every bit of every box pin. The netlist gives no pin directions, so a
    # pin is taken as an output by the house suffix _o.
    driven = {}
    read = []
    order = {}
    for box in removed:
        for pin, connection in box["pins"]:
            bits = bits_of(connection)
            for index, net in enumerate(bits):
                place = (box["name"], pin, len(bits) - 1 - index)
                order[place] = len(order)
                if not (CONSTANT.match(net) or re.fullmatch(r"[A-Za-z_][\w$]*(\[\d+\])?", net)):
                    raise NetlistError(f"{place[0]}.{pin}[{place[2]}]: cannot cut the net {net!r}")
                if pin.endswith("_o"):
                    if CONSTANT.match(net) or ports.get(net.split("[")[0]) == "input" or net in driven:
                        raise NetlistError(f"{place[0]}.{pin}[{place[2]}] drives {net}, which has a driver")
                    driven[net] = place
                else:
                    read.append((net, place))

    # Box outputs become inputs of the unit, fed through a buffer where they drive a port
    renames = {}
    new_ports = []
    feeds = []
    fed = {}
    internal = []
    for net, place in driven.items():
        name, pin, bit = place
        new = port_name(name, pin, bit, "i")
        if net.split("[")[0] in ports:
            if not args.feed_buffer:
                raise NetlistError(f"{name}.{pin}[{bit}] drives the port bit {net}, and no --feed-buffer is given")
            cell, pin_in, pin_out = args.feed_buffer.split()
            feeds.append(f"\n  {cell} cut_feed_{len(feeds)} (.{pin_in}({new}), .{pin_out}({net}))")
            fed[place] = new
            new_ports.append((order[place], new, "input"))
        elif net in used:
            renames[net] = new
            new_ports.append((order[place], new, "input"))
        else:
            internal.append(net)

    # Box inputs driven by the unit's logic become outputs of the unit
    for net, place in read:
        if CONSTANT.match(net) or net.split("[")[0] in ports or net in driven or net in renames:
            continue
        new = port_name(*place, "o")
        renames[net] = new
        new_ports.append((order[place], new, "output"))
    new_ports = [(name, direction) for _, name, direction in sorted(new_ports)]

    # Rename the cut nets to their ports and drop their wire declarations
    def rename(found):
        return renames.get(found.group(1), found.group(1))

    body = []
    for statement in kept:
        declaration = DECLARATION.match(statement)
        if declaration and declaration.group(1) == "wire" and declaration.group(5) in renames:
            continue
        body.append(identifier.sub(rename, statement))
    body.extend(feeds)
    for name, direction in new_ports:
        body.append(f"\n  {direction} {name}")

    port_list = header.group(2).rstrip() + ", " + ", ".join(name for name, _ in new_ports)
    out = (text[:header.start()] + f"module {header.group(1)}({port_list});"
           + ";".join(body) + ";\n" + text[body_end:])
    args.output.write_text(out)

    # A box output fed through to a port drives its new input again when it is put back
    for box in removed:
        pins = []
        for pin, connection in box["pins"]:
            bits = bits_of(connection)
            if any((box["name"], pin, len(bits) - 1 - index) in fed for index in range(len(bits))):
                bits = [fed.get((box["name"], pin, len(bits) - 1 - index), net) for index, net in enumerate(bits)]
                connection = bits[0] if len(bits) == 1 else "{ " + ", ".join(bits) + " }"
            pins.append((pin, identifier.sub(rename, connection)))
        box["pins"] = pins
    record = {"ports": new_ports, "internal": internal, "boxes": removed}
    args.record.write_text(json.dumps(record, indent=1))
    inputs = sum(1 for _, direction in new_ports if direction == "input")
    print(f"cut {len(removed)} instances of {', '.join(sorted(boxes))}: {inputs} new inputs "
          f"({len(feeds)} fed through to ports), {len(new_ports) - inputs} new outputs, "
          f"{len(internal)} nets between boxes")


def box_modules(path):
    """Module names of parameterized boxes, from lines '// NAME: CELL #(PARAMETERS)'"""
    names = {}
    if path is None:
        return names
    for line in path.read_text().splitlines():
        match = re.match(r"^//\s*([A-Za-z_][\w$]*):\s*([A-Za-z_]\w*)\s*(#\s*\(.*\))\s*$", line)
        if match:
            names[(match.group(2), re.sub(r"\s+", "", match.group(3)))] = match.group(1)
    return names


def restore(args):
    text, header, statements, ports, body_end = read_module(args.netlist)
    record = json.loads(args.record.read_text())
    modules = box_modules(args.box_modules)
    cut_ports = {name for name, _ in record["ports"]}
    missing = cut_ports - set(ports)
    if missing:
        raise NetlistError(f"{args.netlist}: {len(missing)} cut ports missing, first {sorted(missing)[0]}")
    body = []
    for statement in statements:
        declaration = DECLARATION.match(statement)
        if declaration and declaration.group(5) in cut_ports:
            if declaration.group(2):
                raise NetlistError(f"cut port {declaration.group(5)} declared as a bus")
            body.append(f"\n  wire {declaration.group(5)}")
            continue
        body.append(statement)
    declared = {DECLARATION.match(statement).group(5) for statement in statements
                if DECLARATION.match(statement)}
    for net in record.get("internal", []):
        if net not in declared:
            body.append(f"\n  wire {net}")
    for box in record["boxes"]:
        pins = ",\n    ".join(f".{pin}({connection})" for pin, connection in box["pins"])
        cell = box["cell"]
        if box.get("parameters"):
            key = (cell, re.sub(r"\s+", "", box["parameters"]))
            if key not in modules:
                raise NetlistError(f"{box['name']}: no module name for {cell} {box['parameters']}")
            cell = modules[key]
        body.append(f"\n  {cell} {box['name']} (\n    {pins}\n  )")
    names = [name.strip() for name in header.group(2).split(",")]
    port_list = ", ".join(name for name in names if name not in cut_ports)
    out = (text[:header.start()] + f"module {header.group(1)}({port_list});"
           + ";".join(body) + ";\n" + text[body_end:])
    args.output.write_text(out)
    print(f"restored {len(record['boxes'])} instances over {len(cut_ports)} ports")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="step", required=True)
    cut_parser = sub.add_parser("cut", help="turn the pins of the named modules' instances into ports")
    cut_parser.add_argument("netlist", type=Path)
    cut_parser.add_argument("--box", action="append", required=True, help="module to cut out")
    cut_parser.add_argument("--output", type=Path, required=True)
    cut_parser.add_argument("--record", type=Path, required=True, help="JSON record of the cut")
    cut_parser.add_argument("--feed-buffer", help="'CELL IN OUT' of the buffer from a new input to an output port")
    restore_parser = sub.add_parser("restore", help="put the cut instances back, joined to their ports' nets")
    restore_parser.add_argument("netlist", type=Path)
    restore_parser.add_argument("--output", type=Path, required=True)
    restore_parser.add_argument("--record", type=Path, required=True)
    restore_parser.add_argument("--box-modules", type=Path,
                                help="file naming the module of each parameterized box, '// NAME: CELL #(...)'")
    args = parser.parse_args()
    sys.stdout.reconfigure(line_buffering=True)
    try:
        cut(args) if args.step == "cut" else restore(args)
    except NetlistError as error:
        print(f"cut_boxes: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
