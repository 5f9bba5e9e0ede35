#!/usr/bin/env python3
# =============================================================================
# synth_ram_lib.py: Liberty models of the RAM boxes
# =============================================================================

"""Write Liberty cells and their binding for the RAM boxes of FILE.boxes.

gatesyn lists one box for each RAM shape. Each shape gets a Liberty cell named
after its kind, depth and width, with the clock-to-output delay, setup and hold,
pin capacitances and area of the ASAP7 RAM macros given on the command line.
The area is that of the smallest tiling of one macro shape over the RAM. The
Verilog output defines the box modules, which pick the cell by their parameters.
"""

import argparse
import math
import pathlib
import re
import sys

# -----------------------------------------------------------------------------
# Macro Liberty files
# -----------------------------------------------------------------------------

def first_float(pattern, text, name):
    match = re.search(pattern, text, re.S)
    if match is None:
        sys.exit(f"error: {name}: no match for {pattern!r}")
    return float(match.group(1))


def read_macro(path):
    text = path.read_text()
    name = re.search(r"cell\((\w+)\)", text).group(1)
    shape = re.search(r"_(\d+)x(\d+)$", name)
    if shape is None:
        sys.exit(f"error: {path}: no depth x width in cell name {name}")
    unit = re.search(r'time_unit\s*:\s*"1(\w+)"', text).group(1)
    scale = {"ns": 1000.0, "ps": 1.0}[unit]
    cap_unit = re.search(r"capacitive_load_unit\s*\(\s*1\s*,\s*(\w+)\s*\)", text).group(1)
    cap_scale = {"pf": 1000.0, "ff": 1.0}[cap_unit.lower()]
    return {
        "name": name,
        "two_port": "rclk" in text,
        "depth": int(shape.group(1)),
        "width": int(shape.group(2)),
        "area": first_float(r"area\s*:\s*([\d.]+)", text, name),
        "clk_to_q": scale * first_float(r"rising_edge.*?values \( \\\s*\"([\d.]+)", text, name),
        "setup": scale * first_float(r"setup_rising.*?values \( \\\s*\"([\d.]+)", text, name),
        "hold": scale * first_float(r"hold_rising.*?values \( \\\s*\"([\d.]+)", text, name),
        "in_cap": cap_scale * 0.005 if "0.005" in text else cap_scale * 0.001,
        "clk_cap": cap_scale * first_float(r"pin\(\w*clk\)\s*\{.*?capacitance\s*:\s*([\d.]+)", text, name),
        "max_cap": cap_scale * first_float(r"max_capacitance\s*:\s*([\d.]+)", text, name),
    }

# -----------------------------------------------------------------------------
# Boxes
# -----------------------------------------------------------------------------

def read_boxes(path):
    boxes = {}
    current = None
    for line in path.read_text().splitlines():
        line = line.strip()
        match = re.match(r"module (\w+)\((.*)\);", line)
        if match:
            current = {"pins": []}
            boxes[match.group(1)] = current
            continue
        match = re.match(r"(input|output)\s*(?:\[(\d+):(\d+)\])?\s*(\w+);", line)
        if match and current is not None:
            width = int(match.group(2)) - int(match.group(3)) + 1 if match.group(2) else 0
            current["pins"].append((match.group(4), match.group(1), width))
    return boxes


def tiling(box_depth, box_width, macros, two_port):
    best = None
    for macro in macros:
        if macro["two_port"] != two_port:
            continue
        count = math.ceil(box_depth / macro["depth"]) * math.ceil(box_width / macro["width"])
        area = count * macro["area"]
        if best is None or area < best[0]:
            best = (area, count, macro)
    if best is None:
        sys.exit("error: no macro of the needed port kind was given")
    return best

# -----------------------------------------------------------------------------
# Liberty text
# -----------------------------------------------------------------------------

HEADER = """library(sl_ram_boxes) {
  delay_model : table_lookup;
  time_unit : "1ps";
  voltage_unit : "1V";
  current_unit : "1mA";
  leakage_power_unit : "1nW";
  pulling_resistance_unit : "1kohm";
  capacitive_load_unit (1, ff);
  default_max_transition : 320;
  slew_lower_threshold_pct_rise : 10;
  slew_upper_threshold_pct_rise : 90;
  slew_lower_threshold_pct_fall : 10;
  slew_upper_threshold_pct_fall : 90;
  input_threshold_pct_rise : 50;
  input_threshold_pct_fall : 50;
  output_threshold_pct_rise : 50;
  output_threshold_pct_fall : 50;
"""


def pin_text(name, direction, width, macro):
    lines = []
    opener = f"bus({name}) {{ bus_type : {name}_w{width};" if width else f"pin({name}) {{"
    lines.append(f"    {opener}")
    lines.append(f"      direction : {direction};")
    if name == "clk_i":
        lines.append("      clock : true;")
        lines.append(f"      capacitance : {macro['clk_cap']:.3f};")
    elif direction == "input":
        lines.append(f"      capacitance : {macro['in_cap']:.3f};")
        for kind, value in (("setup_rising", macro["setup"]), ("hold_rising", macro["hold"])):
            lines.append("      timing() {")
            lines.append("        related_pin : \"clk_i\";")
            lines.append(f"        timing_type : {kind};")
            lines.append(f"        rise_constraint(scalar) {{ values (\"{value:.1f}\"); }}")
            lines.append(f"        fall_constraint(scalar) {{ values (\"{value:.1f}\"); }}")
            lines.append("      }")
    else:
        lines.append(f"      max_capacitance : {macro['max_cap']:.1f};")
        lines.append("      timing() {")
        lines.append("        related_pin : \"clk_i\";")
        lines.append("        timing_type : rising_edge;")
        lines.append(f"        cell_rise(scalar) {{ values (\"{macro['clk_to_q']:.1f}\"); }}")
        lines.append(f"        cell_fall(scalar) {{ values (\"{macro['clk_to_q']:.1f}\"); }}")
        lines.append("        rise_transition(scalar) { values (\"20.0\"); }")
        lines.append("        fall_transition(scalar) { values (\"20.0\"); }")
        lines.append("      }")
    lines.append("    }")
    return lines


def binding(shapes):
    lines = []
    for kind, entries in sorted(shapes.items()):
        pins = entries[0][3]
        lines.append(f"module {kind} #(")
        lines.append("    parameter int unsigned Width = 32,")
        lines.append("    parameter int unsigned Depth = 256")
        lines.append(") (")
        ports = []
        for pin, direction, width in pins:
            if pin in ("addr_i", "waddr_i", "raddr_i"):
                ports.append(f"    {direction} logic [$clog2(Depth)-1:0] {pin}")
            elif width:
                ports.append(f"    {direction} logic [Width-1:0] {pin}")
            else:
                ports.append(f"    {direction} logic {pin}")
        lines.append(",\n".join(ports))
        lines.append(");")
        lines.append("")
        for index, (name, depth, width, _) in enumerate(entries):
            keyword = "if" if index == 0 else "end else if"
            lines.append(f"  {keyword} (Width == {width} && Depth == {depth}) begin : g_{depth}x{width}")
            connections = ", ".join(f".{pin}({pin})" for pin, _, _ in pins)
            lines.append(f"    {name} u_macro ({connections});")
        lines.append("  end else begin : g_unknown")
        lines.append("    $error(\"no RAM cell for this width and depth\");")
        lines.append("  end")
        lines.append("")
        lines.append("endmodule")
        lines.append("")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("boxes", type=pathlib.Path)
    parser.add_argument("output", type=pathlib.Path)
    parser.add_argument("--verilog", type=pathlib.Path, required=True)
    parser.add_argument("--macro", type=pathlib.Path, action="append", required=True)
    parser.add_argument("--table", type=pathlib.Path, required=True)
    args = parser.parse_args()

    macros = [read_macro(path) for path in args.macro]
    boxes = read_boxes(args.boxes)
    if not boxes:
        sys.exit(f"error: {args.boxes}: no boxes")

    cells = []
    rows = []
    shapes = {}
    for box_name, box in sorted(boxes.items()):
        pins = {pin: width for pin, _, width in box["pins"]}
        two_port = "raddr_i" in pins
        kind = box_name.split("__")[0]
        addr_width = pins["raddr_i" if two_port else "addr_i"]
        box_width = pins["rdata_o"]
        box_depth = 1 << addr_width
        name = f"{kind.replace('_macro', '')}_{box_depth}x{box_width}"
        shapes.setdefault(kind, []).append((name, box_depth, box_width, box["pins"]))
        area, count, macro = tiling(box_depth, box_width, macros, two_port)
        rows.append(f"{name}\t{box_depth}x{box_width}\t{count} x {macro['name']}\t{area:.3f}")
        cells.append(f"  cell({name}) {{")
        cells.append(f"    area : {area:.3f};")
        for pin, direction, width in box["pins"]:
            cells.extend(pin_text(pin, direction, width, macro))
        cells.append("  }")

    # Bus types
    type_lines = []
    for name, box in sorted(boxes.items()):
        for pin, _, width in box["pins"]:
            if width:
                type_lines.append(f"  type({pin}_w{width}) {{ base_type : array; data_type : bit; "
                                  f"bit_width : {width}; bit_from : {width - 1}; bit_to : 0; "
                                  f"downto : true; }}")
    body = HEADER + "\n".join(sorted(set(type_lines))) + "\n" + "\n".join(cells) + "\n}\n"
    args.output.write_text(body)
    args.verilog.write_text(binding(shapes))
    args.table.write_text("box\tdepth x width\tmacros\tarea\n" + "\n".join(rows) + "\n")


if __name__ == "__main__":
    main()
