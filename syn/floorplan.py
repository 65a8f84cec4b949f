#!/usr/bin/env python3
"""Macro placement and die size of a synthesized netlist"""

import argparse
import math
import re
import sys
from collections import Counter, defaultdict
from pathlib import Path

MACRO_PATTERN = re.compile(r"^(fakeram7_|fakeregfile_)")
IDENTIFIER = r"(?:\\\S+|[A-Za-z_][\w$]*)"
INSTANCE_LINE = re.compile(rf"^\s*(?P<master>{IDENTIFIER})\s+(?:#\s*\(.*?\)\s*)?(?P<name>{IDENTIFIER})\s*\(")
MODULE_LINE = re.compile(rf"^\s*module\s+(?P<name>{IDENTIFIER})")
PORT_LINE = re.compile(r"^\s*(?:input|output|inout)\s+(?:\[(?P<msb>\d+):(?P<lsb>\d+)\]\s+)?(?P<names>[^;]+);")
KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign", "supply0",
            "supply1", "tri", "logic", "parameter", "localparam", "defparam", "always", "initial"}

# Placement grid of the PDK's standard cell rows, in microns
SITE_WIDTH = 0.054
ROW_HEIGHT = 0.27

# Buffer that the flow puts on every port (buffer_ports)
PORT_BUFFER = "BUFx2_ASAP7_75t_R"

# Pitches of the two pin layers of each edge, as IO_PLACER_H and IO_PLACER_V in config.mk name them
# (M4 and M6 on the left and right edges, M5 and M7 on the bottom and top)
PIN_PITCHES = (0.048, 0.064)

# Pins stand one track apart (PLACE_PINS_ARGS), so one pin takes a track of one of the pin layers
PIN_TRACKS = 1
PIN_SLOT = 1 / sum(1 / (PIN_TRACKS * pitch) for pitch in PIN_PITCHES)

# Share of the places on the pin edges that the pins may fill. The rest is left for the corners,
# the power straps and the pins that the placer spreads, and with macro columns half is left, so
# that each pin can stand near its logic. Pins packed closer left the router unable to close its
# route at the die edge.
PIN_FILL = 0.7
PIN_FILL_MACROS = 0.4

# M5 tracks, which reach the M4 pins on the macros' side edges from above, and the 36 nm grid of
# M1 to M4 across their own direction
M5_OFFSET = 0.012
M5_PITCH = 0.048
FINE_OFFSET = 0.009
FINE_PITCH = 0.036

# Where an M5 track runs over a macro pin, and the nearest line of the 36 nm grid inside the pin's
# outer edge, measured from that edge
PIN_TRACK_DEPTH = 0.018
PIN_GRID_DEPTH = 0.015


class FloorplanError(Exception):
    pass


def plain(name):
    """A Verilog name without its escape"""
    return name[1:] if name.startswith("\\") else name


def read_lef_sizes(paths):
    sizes = {}
    for path in paths:
        macro = None
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) >= 2 and words[0] == "MACRO":
                macro = words[1]
            elif macro and len(words) >= 4 and words[0] == "SIZE" and words[2] == "BY":
                sizes[macro] = (float(words[1]), float(words[3]))
            elif macro and words[:2] == ["END", macro]:
                macro = None
    return sizes


def read_netlist(path):
    """Instances of each module as (master, name) pairs, and the port bits of each module"""
    modules = {}
    ports = Counter()
    current = None
    with open(path) as netlist:
        for line in netlist:
            stripped = line.lstrip()
            if not stripped or stripped[0] in ".)/;":
                continue
            match = MODULE_LINE.match(line)
            if match:
                current = plain(match["name"])
                modules[current] = []
                continue
            if stripped.startswith("endmodule"):
                current = None
                continue
            if current is None:
                continue
            match = PORT_LINE.match(line)
            if match:
                width = abs(int(match["msb"]) - int(match["lsb"])) + 1 if match["msb"] else 1
                ports[current] += width * len(match["names"].split(","))
                continue
            match = INSTANCE_LINE.match(line)
            if match and match["master"] not in KEYWORDS:
                modules[current].append((plain(match["master"]), plain(match["name"])))
    return modules, ports


def expand(modules, top, sizes):
    """Standard cell area and every macro with its full path below top"""
    if top not in modules:
        raise FloorplanError(f"module {top} is not in the netlist")
    unknown = set()
    cache = {}

    def walk(module):
        if module in cache:
            return cache[module]
        area = 0.0
        cells = 0
        macros = []
        for master, name in modules[module]:
            if master in modules:
                child_area, child_cells, child_macros = walk(master)
                area += child_area
                cells += child_cells
                macros += [(f"{name}/{path}", child_master) for path, child_master in child_macros]
            elif MACRO_PATTERN.match(master):
                if master not in sizes:
                    unknown.add(master)
                macros.append((name, master))
            elif master in sizes:
                width, height = sizes[master]
                area += width * height
                cells += 1
            else:
                unknown.add(master)
        cache[module] = (area, cells, macros)
        return cache[module]

    result = walk(top)
    if unknown:
        raise FloorplanError(f"no LEF size for {', '.join(sorted(unknown))}")
    return result


def snap(value, grid, origin=0.0):
    return origin + math.floor((value - origin) / grid + 1e-6) * grid


def align_pins(x, width, orient):
    """Move a macro left by less than two M5 pitches, so that an M5 track runs over the inner
    quarter of its side pins and no line of the 36 nm grid lies just inside their outer edge.
    The M4 pins are 24 nm wide, and the macro's supply rails end 24 nm inside them. Other phases
    lead the router to patches at the pins that reach the rails, which it cannot mend."""
    right = orient in ("MY", "R180")
    inward = -1 if right else 1
    outer = x + width if right else x
    shift = (outer + inward * PIN_TRACK_DEPTH - M5_OFFSET) % M5_PITCH
    if shift > M5_PITCH - 1e-6:
        shift = 0.0
    while True:
        edge = outer - shift
        depth = (inward * (FINE_OFFSET - edge)) % FINE_PITCH
        if depth > PIN_GRID_DEPTH - 1e-6:
            return round(x - shift, 3)
        shift += M5_PITCH


def group_of(path):
    return re.split(r"[/.]", path, maxsplit=1)[0]


class Packer:
    """Columns of macros along the left and right core edges and rows along the bottom and top"""

    def __init__(self, core, halo, channel, gap):
        self.core = core
        self.halo = halo
        self.channel = channel
        self.gap = gap
        self.places = []

    def columns(self, macros, side):
        """Stack macros in columns from one side edge inward, pins towards the middle.
        Returns the x coordinate of the inner edge of the innermost column's channel."""
        lx, ly, ux, uy = self.core
        top = uy - self.halo
        edge = lx + self.halo if side == "left" else ux - self.halo
        column = []

        def close(column, edge):
            width = max(size[0] for *_, size in column)
            y = ly + self.halo
            for path, master, (macro_width, macro_height) in column:
                if side == "left":
                    x = snap(edge, SITE_WIDTH, lx)
                    orient = "MY"
                else:
                    x = snap(edge - macro_width, SITE_WIDTH, lx)
                    orient = "R0"
                x = align_pins(x, macro_width, orient)
                self.places.append((path, master, x, snap(y, ROW_HEIGHT, ly), orient, macro_width, macro_height))
                y = snap(y, ROW_HEIGHT, ly) + macro_height + self.gap
            return edge + width + self.channel if side == "left" else edge - width - self.channel

        y = ly + self.halo
        for path, master, size in macros:
            height = size[1]
            if height + 2 * self.halo > uy - ly:
                raise FloorplanError(f"{master} is taller than the core")
            new_type = column and column[-1][1] != master
            if column and (y + height > top or new_type):
                edge = close(column, edge)
                column = []
                y = ly + self.halo
            column.append((path, master, size))
            y = snap(y, ROW_HEIGHT, ly) + height + self.gap
        if column:
            edge = close(column, edge)
        return edge

    def rows(self, macros, left, right, side):
        """Lay macros in rows between two x coordinates, along the bottom or top edge, pins to the
        left of each macro. Returns the inner y coordinate the rows reach."""
        lx, ly, ux, uy = self.core
        x = left + self.channel
        base = ly + self.halo if side == "bottom" else uy - self.halo
        row_height = 0.0
        for path, master, (width, height) in macros:
            if x + width > right - self.halo:
                base = base + row_height + self.gap if side == "bottom" else base - row_height - self.gap
                x = left + self.channel
                row_height = 0.0
            if x + width > right - self.halo:
                raise FloorplanError(f"{master} does not fit between the macro columns")
            if side == "bottom":
                y = snap(base, ROW_HEIGHT, ly)
                orient = "R0"
            else:
                y = snap(base - height, ROW_HEIGHT, ly)
                orient = "MX"
            place = align_pins(snap(x, SITE_WIDTH, lx), width, orient)
            self.places.append((path, master, place, y, orient, width, height))
            x += width + self.channel
            row_height = max(row_height, height)
        if row_height == 0.0:
            return base
        return base + row_height + self.halo if side == "bottom" else base - row_height - self.halo


def pack(core, groups, sizes, args):
    """Place every group, the two largest as columns on the left and right and the rest in rows"""
    packer = Packer(core, args.halo, args.channel, args.gap)
    order = sorted(groups, key=lambda key: (-sum(sizes[m][0] * sizes[m][1] for _, m in groups[key]), key))
    sides = order[:2]
    others = order[2:]

    def listed(key):
        return [(path, master, sizes[master]) for path, master in
                sorted(groups[key], key=lambda item: (-sizes[item[1]][1], item[1], item[0]))]

    left = packer.columns(listed(sides[0]), "left")
    right = packer.columns(listed(sides[1]), "right") if len(sides) > 1 else core[2]
    if right - left < args.min_middle * (core[2] - core[0]):
        raise FloorplanError("the macro columns leave too little of the core between them")
    bottom_macros = []
    top_macros = []
    for index, key in enumerate(others):
        (bottom_macros if index % 2 == 0 else top_macros).extend(listed(key))
    bottom = packer.rows(bottom_macros, left, right, "bottom")
    top = packer.rows(top_macros, left, right, "top")
    if top - bottom < args.min_middle * (core[3] - core[1]):
        raise FloorplanError("the macro rows leave too little of the core between them")
    check(core, packer.places, args.halo)
    return packer.places, (left, right)


def check(core, places, halo):
    """Every macro inside the core, and no two macros closer than their halos"""
    boxes = sorted((x, y, x + w, y + h, path) for path, _, x, y, _, w, h in places)
    for lx, ly, ux, uy, path in boxes:
        if lx < core[0] or ly < core[1] or ux > core[2] or uy > core[3]:
            raise FloorplanError(f"{path} lies outside the core")
    for index, (lx, ly, ux, uy, path) in enumerate(boxes):
        for other in boxes[index + 1:]:
            if other[0] >= ux + 2 * halo:
                break
            if other[1] < uy + 2 * halo and ly < other[3] + 2 * halo:
                raise FloorplanError(f"{path} and {other[4]} are closer than their halos")


def write_plain(args, cell_area, cells, pin_side):
    """Die and core of a design without macros, sized for its standard cells and its pins"""
    side = math.ceil(max(math.sqrt(cell_area / args.utilization), pin_side) / 0.54) * 0.54
    die = side + 2 * args.margin
    args.out.mkdir(parents=True, exist_ok=True)
    with open(args.out / "floorplan.mk", "w") as make:
        make.write(f"# Die and core of {args.top}, generated by syn/floorplan.py from {args.netlist.name}\n")
        make.write(f"export DIE_AREA = 0 0 {die:.3f} {die:.3f}\n")
        make.write(f"export CORE_AREA = {args.margin:.3f} {args.margin:.3f} {args.margin + side:.3f} "
                   f"{args.margin + side:.3f}\n")
        make.write(f"export PLACE_PINS_ARGS = -min_distance {PIN_TRACKS} -min_distance_in_tracks\n")
    print(f"floorplan: {cells} standard cells, {cell_area:.1f} um2, no macros")
    print(f"floorplan: die {die:.2f} um square, core {side:.2f} um, standard cells fill "
          f"{100 * cell_area / (side * side):.1f} % of it")
    print(f"floorplan: {args.out / 'floorplan.mk'}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--lef-dir", type=Path, required=True, help="LEF folder of the platform")
    parser.add_argument("--cell-lef", default="asap7sc7p5t_28_R_1x_220121a.lef")
    parser.add_argument("--out", type=Path, required=True, help="folder for floorplan.mk and macros.tcl")
    parser.add_argument("--utilization", type=float, default=0.40,
                        help="synthesized standard cell area over the core left free of macros and halos")
    parser.add_argument("--halo", type=float, default=2.0, help="macro halo, as MACRO_PLACE_HALO")
    parser.add_argument("--channel", type=float, default=8.0, help="gap on the pin side of each macro")
    parser.add_argument("--gap", type=float, default=4.32, help="gap between macros of a column")
    parser.add_argument("--margin", type=float, default=5.4, help="die edge to core edge")
    parser.add_argument("--min-middle", type=float, default=0.2,
                        help="least share of the core width and height left between the macros")
    args = parser.parse_args()

    try:
        # Read the sizes and the netlist
        lefs = [args.lef_dir / args.cell_lef] + sorted(args.lef_dir.glob("fake*.lef"))
        sizes = read_lef_sizes(lefs)
        print(f"floorplan: reading {args.netlist}")
        modules, ports = read_netlist(args.netlist)
        cell_area, cells, macros = expand(modules, args.top, sizes)

        # Count the port buffers as standard cells, since a unit with many pins can have more of them
        # than of its own cells
        cell_area += ports[args.top] * sizes[PORT_BUFFER][0] * sizes[PORT_BUFFER][1]
        cells += ports[args.top]
        if not macros:
            pin_side = ports[args.top] * PIN_SLOT / PIN_FILL / 4
            print(f"floorplan: {ports[args.top]} port bits, which need a core of {pin_side:.1f} um or more")
            return write_plain(args, cell_area, cells, pin_side)
        groups = defaultdict(list)
        for path, master in macros:
            groups[group_of(path)].append((path, master))

        # Keep the pins off the edges that macro columns stand on, so that no pin's wire has to
        # cross the columns above the macros
        closed = ["left", "right"][:min(len(groups), 2)]
        pin_length = ports[args.top] * PIN_SLOT / PIN_FILL_MACROS
        pin_side = pin_length / (4 - len(closed))
        print(f"floorplan: {ports[args.top]} port bits on the {4 - len(closed)} edges without macro "
              f"columns, which need a core of {pin_side:.1f} um or more")

        # With columns on both sides, keep the pins between the columns as well. Pins beside a
        # column send their wires over the macros on M6, the one horizontal layer that crosses
        # them, where the wires of the macro pins already run.
        between = len(groups) == 2
        if between:
            print(f"floorplan: the pins stand on the bottom and top edges between the macro columns, "
                  f"which need {pin_length / 2:.1f} um of each edge")
        macro_area = sum(sizes[m][0] * sizes[m][1] for _, m in macros)
        blocked = sum((sizes[m][0] + 2 * args.halo) * (sizes[m][1] + 2 * args.halo) for _, m in macros)
        print(f"floorplan: {cells} standard cells, {cell_area:.1f} um2, {len(macros)} macros, {macro_area:.1f} um2")
        for key in sorted(groups):
            counts = Counter(master for _, master in groups[key])
            print(f"floorplan:   {key}: " + ", ".join(f"{n} {m}" for m, n in sorted(counts.items())))

        # Grow a square core from the area the cells need until every macro fits
        side = max(math.sqrt(cell_area / args.utilization + blocked), pin_side)
        for _ in range(200):
            side = math.ceil(side / 0.54) * 0.54
            core = (args.margin, args.margin, args.margin + side, args.margin + side)
            try:
                places, (left, right) = pack(core, groups, sizes, args)
            except FloorplanError as error:
                reason = str(error)
                side *= 1.02
                continue
            free = side * side - sum((w + 2 * args.halo) * (h + 2 * args.halo) for *_, w, h in places)
            if between and right - left < pin_length / 2:
                reason = f"{right - left:.1f} um between the macro columns for the pins"
                side *= 1.02
                continue
            if cell_area / free <= args.utilization:
                break
            reason = f"standard cells at {100 * cell_area / free:.1f} % of the free core"
            side *= 1.02
        else:
            raise FloorplanError(f"no core up to {side:.0f} um wide fits: {reason}")
    except (FloorplanError, OSError) as error:
        print(f"floorplan: {error}")
        return 1

    # Write the die and core and the placement script
    die = side + 2 * args.margin
    args.out.mkdir(parents=True, exist_ok=True)
    script = args.out / "macros.tcl"
    with open(args.out / "floorplan.mk", "w") as make:
        make.write(f"# Die and core of {args.top}, generated by syn/floorplan.py from {args.netlist.name}\n")
        make.write(f"export DIE_AREA = 0 0 {die:.3f} {die:.3f}\n")
        make.write(f"export CORE_AREA = {core[0]:.3f} {core[1]:.3f} {core[2]:.3f} {core[3]:.3f}\n")
        make.write(f"export MACRO_PLACEMENT_TCL = {script}\n")
        excluded = [f"-exclude {edge}:*" for edge in closed]
        if between:
            for edge in ("bottom", "top"):
                excluded += [f"-exclude {edge}:0-{left:.3f}", f"-exclude {edge}:{right:.3f}-{die:.3f}"]
        spacing = f"-min_distance {PIN_TRACKS} -min_distance_in_tracks"
        make.write(f"export PLACE_PINS_ARGS = {spacing} " + " ".join(excluded) + "\n")
    with open(script, "w") as tcl:
        tcl.write(f"# Macro placement of {args.top}, generated by syn/floorplan.py from {args.netlist.name}\n\n")
        tcl.write("# Place of each macro by its name without escapes: x y orientation\n")
        tcl.write("set places [dict create]\n")
        for path, master, x, y, orient, *_ in sorted(places):
            tcl.write(f"dict set places {{{path}}} {{{x:.3f} {y:.3f} {orient}}}\n")
        tcl.write("""
# Fix every macro of the design at its place, so the automatic placer has none left
set placed 0
foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [string map {\\\\ {}} [$inst getName]]
  if {![dict exists $places $name]} {
    error "macro $name has no place in [info script]"
  }
  lassign [dict get $places $name] x y orientation
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
  dict unset places $name
  incr placed
}
if {[dict size $places] > 0} {
  error "[dict size $places] macros of [info script] are not in the design, such as [lindex [dict keys $places] 0]"
}
puts "Placed $placed macros from [info script]"
""")
    free = side * side - sum((w + 2 * args.halo) * (h + 2 * args.halo) for *_, w, h in places)
    print(f"floorplan: die {die:.2f} um square, core {side:.2f} um, macro columns end at x = {left:.1f} "
          f"and {right:.1f} um")
    print(f"floorplan: macros with halos block {100 * (side * side - free) / (side * side):.1f} % of the core, "
          f"standard cells fill {100 * cell_area / free:.1f} % of the rest")
    print(f"floorplan: {args.out / 'floorplan.mk'} and {script}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
