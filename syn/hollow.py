#!/usr/bin/env python3
# ==============================================================================
# hollow.py : glue netlist without its black boxes, and its wrapper
# ==============================================================================
"""Split a synthesized glue netlist for layout and equivalence.

The hollow netlist is the glue with every black box instance removed. Each pin
of a removed box becomes a port of the hollow module in the other direction,
unless the pin reads only input ports of the glue, which the wrapper then
connects straight to the box. The wrapper has the glue's name and ports and
holds the hollow module beside the boxes, so that it can be proved against a
reference of the glue in which the boxes stay.
"""

import argparse
import re
import sys
from pathlib import Path

NAME = r"(?:\\\S+\s|[A-Za-z_][\w$]*)"
DECLARATION = re.compile(rf"^\s*(input|output|inout|wire)\s*(?:\[(-?\d+):(-?\d+)\])?\s*({NAME})\s*;", re.M)
CONSTANT = re.compile(r"^(\d+)'([bhdo])([0-9a-fA-FxXzZ_]+)$")
SELECT = re.compile(rf"^({NAME})\s*\[(-?\d+)(?::(-?\d+))?\]$")


def fail(message):
    print(f"hollow: {message}", file=sys.stderr)
    sys.exit(1)


def clean(name):
    return name.strip()


# ------------------------------------------------------------------------------
# Parsing
# ------------------------------------------------------------------------------
def box_modules(text):
    boxes = {}
    for found in re.finditer(rf"^module\s+({NAME})\s*\(.*?\);(.*?)^endmodule", text, re.M | re.S):
        pins = []
        for direction, msb, lsb, name in DECLARATION.findall(found.group(2)):
            if direction == "wire":
                continue
            pins.append((clean(name), direction, msb, lsb))
        boxes[clean(found.group(1))] = pins
    return boxes


def module_span(text, top):
    found = re.search(rf"^module\s+{re.escape(top)}\s*\(", text, re.M)
    if not found:
        fail(f"no module {top}")
    end = text.find("\nendmodule", found.start())
    if end < 0:
        fail(f"module {top} has no end")
    return found.start(), end + len("\nendmodule")


def widths(body):
    nets = {}
    ports = {}
    for direction, msb, lsb, name in DECLARATION.findall(body):
        name = clean(name)
        nets[name] = (int(msb), int(lsb)) if msb else None
        if direction != "wire":
            ports[name] = direction
    return nets, ports


def split_top_level(text, separator=","):
    parts = []
    depth = 0
    start = 0
    for index, char in enumerate(text):
        if char in "{(":
            depth += 1
        elif char in "})":
            depth -= 1
        elif char == separator and depth == 0:
            parts.append(text[start:index])
            start = index + 1
    parts.append(text[start:])
    return [part.strip() for part in parts if part.strip()]


def bits_of(expression, nets):
    """Bits of a connection, most significant first, as (net, index) pairs.

    A constant bit has the net None and its value as the index, and a scalar
    net the index None.
    """
    expression = expression.strip()
    if expression.startswith("{") and expression.endswith("}"):
        bits = []
        for item in split_top_level(expression[1:-1]):
            bits += bits_of(item, nets)
        return bits
    constant = CONSTANT.match(expression.replace(" ", ""))
    if constant:
        width, base, digits = int(constant.group(1)), constant.group(2), constant.group(3).replace("_", "")
        if base == "b":
            text = digits.rjust(width, "0")[-width:]
        else:
            text = format(int(digits, {"h": 16, "d": 10, "o": 8}[base]), "b").rjust(width, "0")[-width:]
        return [(None, bit) for bit in text]
    select = SELECT.match(expression)
    if select:
        name = clean(select.group(1))
        high = int(select.group(2))
        low = int(select.group(3)) if select.group(3) is not None else high
        step = -1 if high >= low else 1
        return [(name, index) for index in range(high, low + step, step)]
    name = clean(expression)
    if name not in nets:
        fail(f"connection to an undeclared net {name}")
    if nets[name] is None:
        return [(name, None)]
    msb, lsb = nets[name]
    step = -1 if msb >= lsb else 1
    return [(name, index) for index in range(msb, lsb + step, step)]


def written(bit):
    """A bit as Verilog text, an escaped name closed by a space."""
    name, index = bit
    if name is None:
        return f"1'b{index}"
    if name.startswith("\\"):
        name += " "
    return name if index is None else f"{name}[{index}]"


# ------------------------------------------------------------------------------
# Main
# ------------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--boxes", required=True, help="black box declarations with their pins")
    parser.add_argument("--top", required=True)
    parser.add_argument("--hollow-name", required=True)
    parser.add_argument("--hollow", required=True, help="hollow netlist to write")
    parser.add_argument("--wrapper", required=True, help="wrapper to write")
    args = parser.parse_args()

    text = Path(args.netlist).read_text()
    boxes = box_modules(Path(args.boxes).read_text())
    if not boxes:
        fail(f"{args.boxes} declares no black box")
    start, end = module_span(text, args.top)
    module = text[start:end]
    header_end = module.index(");") + 2
    header = module[:header_end]
    body = module[header_end:-len("endmodule")]
    nets, ports = widths(body)

    # Box instances and their connections
    pattern = re.compile(rf"^\s*({'|'.join(re.escape(name) for name in boxes)})\s+({NAME})\s*\((.*?)\n\s*\);\n",
                         re.M | re.S)
    instances = []
    for found in pattern.finditer(body):
        connections = {}
        for pin, expression in re.findall(rf"\.({NAME})\s*\(([^()]*)\)", found.group(3)):
            connections[clean(pin)] = expression.strip()
        instances.append((found.group(1), clean(found.group(2)), connections, found.span()))
    if not instances:
        fail(f"{args.top} holds none of the black boxes {' '.join(boxes)}")

    taken = set(nets)
    new_ports = []
    assigns = []
    wrapper_boxes = []
    for box, instance, connections, _ in instances:
        lines = []
        for pin, direction, msb, lsb in boxes[box]:
            expression = connections.get(pin, "")
            if not expression:
                lines.append(f"      .{pin}()")
                continue
            bits = bits_of(expression, nets)
            width = abs(int(msb) - int(lsb)) + 1 if msb else 1
            if len(bits) != width:
                fail(f"{instance}.{pin} has {len(bits)} bits, the box pin {width}")
            direct = direction == "input" and all(
                name is None or ports.get(name) == "input" for name, _ in bits)
            if direct:
                lines.append(f"      .{pin}({expression})")
                continue
            port = re.sub(r"\W", "_", f"{instance}__{pin}").strip("_")
            while port in taken:
                port += "_"
            taken.add(port)
            new_ports.append((port, "output" if direction == "input" else "input", width))
            for offset, bit in enumerate(bits):
                index = width - 1 - offset
                target = f"{port}[{index}]" if width > 1 else port
                if direction == "input":
                    assigns.append(f"  assign {target} = {written(bit)};")
                elif bit[0] is not None:
                    assigns.append(f"  assign {written(bit)} = {target};")
            lines.append(f"      .{pin}(w_{port})")
        wrapper_boxes.append(f"  {box} {instance if not instance.startswith(chr(92)) else instance + ' '} (\n"
                             + ",\n".join(lines) + "\n  );\n")

    # Hollow module: boxes out, their pins as ports
    kept = []
    last = 0
    for _, _, _, (first, stop) in instances:
        kept.append(body[last:first])
        last = stop
    kept.append(body[last:])
    hollow_body = "".join(kept)
    port_names = [clean(name) for name in split_top_level(header[header.index("(") + 1:header.rindex(")")])]
    declarations = [f"  {direction} {f'[{width - 1}:0] ' if width > 1 else ''}{port};"
                    for port, direction, width in new_ports]
    hollow_header = (f"module {args.hollow_name}(" + ", ".join(port_names + [port for port, _, _ in new_ports])
                     + ");")
    hollow = (hollow_header + "\n" + "\n".join(declarations) + hollow_body.rstrip() + "\n"
              + "\n".join(assigns) + "\nendmodule")
    Path(args.hollow).write_text(text[:start] + hollow + text[end:])

    # Wrapper: the glue's ports, the hollow module and the boxes
    wires = [f"  wire {f'[{width - 1}:0] ' if width > 1 else ''}w_{port};" for port, _, width in new_ports]
    original = [line for line in body.splitlines() if re.match(r"^\s*(input|output|inout)\b", line)]
    hollow_pins = [f"      .{written((name, None))}({written((name, None))})" for name in port_names]
    hollow_pins += [f"      .{port}(w_{port})" for port, _, _ in new_ports]
    wrapper = (header + "\n" + "\n".join(original) + "\n" + "\n".join(wires) + "\n"
               + f"  {args.hollow_name} u_hollow (\n" + ",\n".join(hollow_pins) + "\n  );\n"
               + "".join(wrapper_boxes) + "endmodule\n")
    Path(args.wrapper).write_text(wrapper)
    print(f"hollow: {len(instances)} black boxes taken out, {len(new_ports)} ports added")


if __name__ == "__main__":
    main()
