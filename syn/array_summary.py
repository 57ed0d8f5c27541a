"""Summarizes the output of array_report.tcl by top-level unit."""

import sys
from collections import defaultdict

FLOP_MAX_BITS = 1024  # the wrappers' rule, larger wrapper arrays go to macros
LIST_MIN_BITS = 256  # smallest array listed among those held in flops

# Macro shapes (depth, width) and footprints in um2 (LEF SIZE), as the ASAP7 wrappers pick them.
REGFILE_64X64 = (64, 64, 8.36 * 28.0)
REGFILE_128X64 = (128, 64, 8.36 * 33.6)
RAM_2048X39 = (2048, 39, 20.33 * 166.6)
RAM_256X256 = (256, 256, 33.25 * 84.0)
RAM_256X32 = (256, 32, 8.36 * 42.0)


def macro_shape(module, width, depth):
    if module.startswith("okn_ram_1r1w"):
        return REGFILE_64X64 if depth <= 64 else REGFILE_128X64
    if depth >= 2048 and width <= 39:
        return RAM_2048X39
    return RAM_256X256 if width >= 128 else RAM_256X32


def macro_tiles(module, width, depth):
    shape = macro_shape(module, width, depth)
    rows = -(-depth // shape[0])
    cols = -(-width // shape[1])
    return rows * cols, rows * cols * shape[2]


def unit_of(module):
    # Unique module names carry the instance path, as in okn_fifo$okn_top.u_cpl.u_cq.
    if "$" not in module:
        return "(top)"
    path = module.split("$", 1)[1].split(".")
    return path[1] if len(path) > 1 else "(top)"


def main(file_name):
    arrays = []
    flops = defaultdict(int)
    with open(file_name) as report:
        for line in report:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if fields[0] == "array":
                arrays.append((fields[1], int(fields[2]), int(fields[3]), int(fields[4])))
            elif fields[0] == "flops":
                flops[unit_of(fields[1])] += int(fields[2])

    in_flops = defaultdict(int)
    in_macros = defaultdict(int)
    macros = defaultdict(int)
    placed = []
    for module, width, depth, bits in arrays:
        unit = unit_of(module)
        # Only wrapper arrays reach macros. FIFOs and unit arrays stay in flops at any size.
        if module.startswith("okn_ram_") and bits > FLOP_MAX_BITS:
            count, area = macro_tiles(module, width, depth)
            in_macros[unit] += bits
            macros[unit] += count
            placed.append((module, width, depth, bits, count, area))
        else:
            in_flops[unit] += bits

    print(f"{'unit':<16} {'array bits in flops':>20} {'other flop bits':>16} "
          f"{'array bits in macros':>21} {'macros':>7}")
    total = defaultdict(int)
    for unit in sorted(set(flops) | set(in_flops) | set(in_macros),
                       key=lambda u: -(in_flops[u] + flops[u])):
        print(f"{unit:<16} {in_flops[unit]:>20,} {flops[unit]:>16,} "
              f"{in_macros[unit]:>21,} {macros[unit]:>7,}")
        total["flops"] += in_flops[unit]
        total["other"] += flops[unit]
        total["macros"] += in_macros[unit]
        total["count"] += macros[unit]
    print(f"{'total':<16} {total['flops']:>20,} {total['other']:>16,} "
          f"{total['macros']:>21,} {total['count']:>7,}")

    print()
    print(f"wrapper arrays in macros (above {FLOP_MAX_BITS} bits)")
    area_total = 0.0
    for module, width, depth, bits, count, area in sorted(placed, key=lambda m: -m[3]):
        print(f"  {bits:>9,} bits  {depth:>5} x {width:<4} {count:>4} macros "
              f"{area:>9.0f} um2  {module}")
        area_total += area
    print(f"  {total['macros']:,} bits in {total['count']} macros of {area_total:,.0f} um2")

    print()
    print("largest arrays in flops")
    for module, width, depth, bits in sorted(arrays, key=lambda a: -a[3]):
        wrapped = module.startswith("okn_ram_") and bits > FLOP_MAX_BITS
        if not wrapped and bits >= LIST_MIN_BITS:
            print(f"  {bits:>6,} bits  {depth:>5} x {width:<4} {module}")


if __name__ == "__main__":
    main(sys.argv[1])
