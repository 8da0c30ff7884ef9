#!/usr/bin/env python3
"""Write the RAM macro views of the layout into a build folder.

usage: macro_views.py PLATFORM_DIR OUT_DIR [--models DIR]

The platform's fakeram7 and fakeregfile views are copied with their M4
supply rails and M4 blockage pulled back from the pin edge, and the compiler
shapes of the RAM wrappers are written in the same style, with the timing of
the platform view of their kind.
"""

import math
import os
import re
import sys
from pathlib import Path

# pins on the left edge, M4 rails across the macro
PIN_PITCH = 0.144
PIN_START = 0.048
GROUP_GAP = 0.288
RAIL_PITCH = 0.768
RAIL_WIDTH = 0.096
RAIL_START = 0.240
OBS_M4_START = 0.120
EDGE = 0.048

# The platform rails start 48 nm (fakeram7 64 rows: 96 nm) inside the pin
# edge, so a wire on a pin lies within M4's end-of-line and wide-metal
# spacing of a rail. The copies start the rails 240 nm in and keep the M4
# blockage 120 nm in.
PLATFORM = {
    "fakeram7_64x256": "sp",
    "fakeram7_256x256": "sp",
    "fakeregfile_128x64": "rf",
}

# compiler shapes of the wrappers (kind, rows, bits), register files without
# a bit mask
SHAPES = [
    ("rf", 16, 136),
    ("rf", 32, 120),
    ("rf", 32, 136),
    ("rf", 32, 144),
    ("rf", 64, 136),
    ("rf", 128, 72),
    ("rf", 128, 120),
    ("rf", 128, 136),
    ("rf", 128, 144),
    ("rf", 256, 120),
    ("rf", 256, 144),
    ("rf", 512, 144),
    ("rf", 2048, 24),
    ("sp", 32, 144),
]
ASPECT = 6

# area per bit of the platform views of each kind, in um2
AREA_PER_BIT = {"rf": 275.188 / (128 * 64), "sp": 2751.883 / (256 * 256)}
TEMPLATE = {"rf": "fakeregfile_128x64", "sp": "fakeram7_256x256"}


def put(path, text):
    # runs started together write the same views, so each file is replaced whole
    temporary = path.with_name(f".{path.name}.{os.getpid()}")
    temporary.write_text(text)
    os.replace(temporary, path)


def shape_name(kind, rows, bits):
    return f"{'fakeregfile' if kind == 'rf' else 'fakeram7'}_{rows}x{bits}"


def address_bits(rows):
    return max(1, math.ceil(math.log2(rows)))


def pin_groups(kind, rows, bits):
    aw = address_bits(rows)
    if kind == "rf":
        return [("rdata_out", bits, "OUTPUT"), ("wdata_in", bits, "INPUT"),
                ("raddr_in", aw, "INPUT"),
                ("waddr_in", aw, "INPUT"), ("wen_in", 0, "INPUT"),
                ("ren_in", 0, "INPUT"), ("wclk", 0, "INPUT"), ("rclk", 0, "INPUT")]
    return [("rd_out", bits, "OUTPUT"), ("wd_in", bits, "INPUT"),
            ("addr_in", aw, "INPUT"), ("we_in", 0, "INPUT"), ("ce_in", 0, "INPUT"),
            ("clk", 0, "INPUT")]


def snap(value, grid):
    return math.ceil(value / grid - 1e-9) * grid


def rect(x0, y0, x1, y1):
    return f"RECT {x0:.3f} {y0:.3f} {x1:.3f} {y1:.3f} ;"


def rails(width, height):
    lines = {"VSS": [], "VDD": []}
    y = 0.0
    index = 0
    while y + RAIL_WIDTH <= height - EDGE + 1e-9 or index == 0:
        net = "VSS" if index % 2 == 0 else "VDD"
        lines[net].append(rect(RAIL_START, y, width - EDGE, y + RAIL_WIDTH))
        y += RAIL_PITCH / 2
        index += 1
    return lines


def write_lef(name, kind, rows, bits, path):
    groups = pin_groups(kind, rows, bits)
    pins = []
    y = PIN_START
    for base, count, direction in groups:
        for bit in range(max(count, 1)):
            pins.append((f"{base}[{bit}]" if count else base, direction, y))
            y += PIN_PITCH
        y += GROUP_GAP
    span = y + EDGE
    area = AREA_PER_BIT[kind] * rows * bits
    height = snap(max(span, math.sqrt(area)), RAIL_PITCH)
    width = snap(max(area / height, height / ASPECT), 0.054)
    out = ["VERSION 5.7 ;", 'BUSBITCHARS "[]" ;', f"MACRO {name}",
           f"  FOREIGN {name} 0 0 ;", "  SYMMETRY X Y R90 ;",
           f"  SIZE {width:.3f} BY {height:.3f} ;", "  CLASS BLOCK ;"]
    for pin, direction, y0 in pins:
        out += [f"  PIN {pin}", f"    DIRECTION {direction} ;", "    USE SIGNAL ;",
                "    SHAPE ABUTMENT ;", "    PORT", "      LAYER M4 ;",
                "      " + rect(0.0, y0, 0.024, y0 + 0.024), "    END", f"  END {pin}"]
    for net, shapes in rails(width, height).items():
        use = "GROUND" if net == "VSS" else "POWER"
        out += [f"  PIN {net}", "    DIRECTION INOUT ;", f"    USE {use} ;", "    PORT",
                "      LAYER M4 ;"]
        out += ["      " + shape for shape in shapes]
        out += ["    END", f"  END {net}"]
    out += ["  OBS"]
    for layer in ("M1", "M2", "M3"):
        out += [f"    LAYER {layer} ;", "    " + rect(0, 0, width, height)]
    out += ["    LAYER M4 ;", "    " + rect(OBS_M4_START, 0, width, height), "  END",
            f"END {name}", "", "END LIBRARY", ""]
    put(path, "\n".join(out))
    return width * height


def clear_rails(text):
    # pull the M4 rails and the M4 blockage back from the pin edge
    out = []
    layer = None
    section = None
    for line in text.splitlines():
        words = line.split()
        if words[:1] == ["PIN"]:
            section = words[1]
        elif words[:1] == ["OBS"]:
            section = "OBS"
        elif words[:1] == ["END"] and len(words) == 2 and words[1] == section:
            section = None
        if words[:1] == ["LAYER"]:
            layer = words[1]
        if words[:1] == ["RECT"] and layer == "M4" and section in ("VDD", "VSS", "OBS"):
            x0, y0, x1, y1 = (float(word) for word in words[1:5])
            start = RAIL_START if section != "OBS" else OBS_M4_START
            if x0 < start:
                indent = line[:len(line) - len(line.lstrip())]
                line = indent + rect(start, y0, x1, y1)
        out.append(line)
    return "\n".join(out) + "\n"


def drop_group(text, head):
    start = text.index(head)
    start = text.rindex("\n", 0, start) + 1
    depth = 0
    for index in range(text.index("{", start), len(text)):
        if text[index] == "{":
            depth += 1
        elif text[index] == "}":
            depth -= 1
            if depth == 0:
                return text[:start] + text[text.index("\n", index) + 1:]
    raise ValueError(f"unbalanced group {head}")


def write_lib(name, kind, rows, bits, area, platform, path):
    template = TEMPLATE[kind]
    text = (platform / "lib" / "NLDM" / f"{template}.lib").read_text()
    aw = address_bits(rows)
    old_aw = 7 if kind == "rf" else 8
    old_bits = 64 if kind == "rf" else 256
    text = text.replace(template, name)
    text = re.sub(r"(date\s*:\s*)\"[^\"]*\"", r'\1"generated"', text)
    text = re.sub(rf"bit_width : {old_bits};\s*\n(\s*)bit_from : {old_bits - 1};",
                  f"bit_width : {bits};\n\\1bit_from : {bits - 1};", text)
    text = re.sub(rf"bit_width : {old_aw};\s*\n(\s*)bit_from : {old_aw - 1};",
                  f"bit_width : {aw};\n\\1bit_from : {aw - 1};", text)
    text = re.sub(r"address_width : \d+;", f"address_width : {aw};", text)
    text = re.sub(r"word_width : \d+;", f"word_width : {bits};", text)
    text = re.sub(r"area : [0-9.]+;", f"area : {area:.3f};", text)
    if kind == "rf":
        text = drop_group(text, "bus(wmask_in)")
    put(path, text)


def write_model(name, kind, rows, bits, path):
    aw = address_bits(rows)
    if kind == "rf":
        ports = [("input", 1, "wclk"), ("input", 1, "wen_in"), ("input", aw, "waddr_in"),
                 ("input", bits, "wdata_in"),
                 ("input", 1, "rclk"), ("input", 1, "ren_in"), ("input", aw, "raddr_in"),
                 ("output reg", bits, "rdata_out")]
        body = [
            "  // write port and registered read port",
            "  always @(posedge wclk) begin",
            "    if (wen_in) macro_mem[waddr_in] <= wdata_in;",
            "  end",
            "",
            "  always @(posedge rclk) begin",
            "    if (ren_in) rdata_out <= macro_mem[raddr_in];",
            "  end",
        ]
    else:
        ports = [("input", 1, "clk"), ("input", 1, "ce_in"), ("input", 1, "we_in"),
                 ("input", aw, "addr_in"), ("input", bits, "wd_in"),
                 ("output reg", bits, "rd_out")]
        body = [
            "  // one port, registered read",
            "  always @(posedge clk) begin",
            "    if (ce_in && we_in) macro_mem[addr_in] <= wd_in;",
            "    if (ce_in && !we_in) rd_out <= macro_mem[addr_in];",
            "  end",
        ]
    widest = max(len(str(width - 1)) for _, width, _ in ports if width > 1)
    kind_width = max(len(direction) for direction, _, _ in ports) + len(" wire")
    lines = ["// generated by layout/macro_views.py, formatted with verible-verilog-format", f"module {name} (",]
    entries = []
    for direction, width, port in ports:
        decl = direction if direction.endswith("reg") else direction + " wire"
        vector = f"[{str(width - 1).rjust(widest)}:0]" if width > 1 else " " * (widest + 4)
        entries.append(f"    {decl.ljust(kind_width)} {vector} {port}")
    lines.append(",\n".join(entries))
    lines += [");", "", f"  reg [{bits - 1}:0] macro_mem[0:{rows - 1}];", ""]
    lines += body + ["", "endmodule", ""]
    put(path, "\n".join(lines))


def main(argv):
    if len(argv) not in (2, 4) or (len(argv) == 4 and argv[2] != "--models"):
        sys.exit(__doc__.strip().splitlines()[2])
    platform = Path(argv[0])
    out = Path(argv[1])
    (out / "lef").mkdir(parents=True, exist_ok=True)
    (out / "lib").mkdir(parents=True, exist_ok=True)

    # corrected copies of the platform views
    for name in PLATFORM:
        lef = platform / "lef" / f"{name}.lef"
        put((out / "lef" / f"{name}.lef"), clear_rails(lef.read_text()))
        lib = platform / "lib" / "NLDM" / f"{name}.lib"
        put((out / "lib" / f"{name}.lib"), lib.read_text())

    # compiler shapes
    for kind, rows, bits in SHAPES:
        name = shape_name(kind, rows, bits)
        area = write_lef(name, kind, rows, bits, out / "lef" / f"{name}.lef")
        write_lib(name, kind, rows, bits, area, platform, out / "lib" / f"{name}.lib")
        if len(argv) == 4:
            write_model(name, kind, rows, bits, Path(argv[3]) / f"{name}.v")


if __name__ == "__main__":
    main(sys.argv[1:])
