"""Summarizes the output of array_report.tcl by top-level unit."""

import sys
from collections import defaultdict

MACRO_LIMIT = 4096  # bits, the wrappers' rule
OTHER_LIMIT = 1024  # bits, the rule the table compares against
CELLS_PER_BIT = 5.3  # mapped cells per array bit held in flops (1r1w, 64 deep)

# Macro footprints in um2 (LEF SIZE) and shapes, as the ASAP7 wrappers tile them.
REGFILE_64 = (64, 64, 8.36 * 28.0)
REGFILE_128 = (128, 64, 8.36 * 33.6)
RAM_256X32 = (256, 32, 8.36 * 42.0)


def macro_tiles(module, width, depth):
    if module.startswith("okn_ram_1r1w"):
        shape = REGFILE_64 if depth <= 64 else REGFILE_128
    else:
        shape = RAM_256X32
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
    moved = defaultdict(int)
    moves = []
    for module, width, depth, bits in arrays:
        unit = unit_of(module)
        if bits > MACRO_LIMIT:
            in_macros[unit] += bits
        else:
            in_flops[unit] += bits
            # Only wrapper arrays can move. FIFOs and unit arrays stay in flops.
            if bits > OTHER_LIMIT and module.startswith("okn_ram_"):
                moved[unit] += bits
                moves.append((module, width, depth, bits) + macro_tiles(module, width, depth))

    print(f"{'unit':<16} {'array bits in flops':>20} {'other flop bits':>16} "
          f"{'array bits in macros':>21} {'would move at >1024':>20}")
    total = defaultdict(int)
    for unit in sorted(set(flops) | set(in_flops) | set(in_macros),
                       key=lambda u: -(in_flops[u] + flops[u])):
        print(f"{unit:<16} {in_flops[unit]:>20,} {flops[unit]:>16,} "
              f"{in_macros[unit]:>21,} {moved[unit]:>20,}")
        total["flops"] += in_flops[unit]
        total["other"] += flops[unit]
        total["macros"] += in_macros[unit]
        total["moved"] += moved[unit]
    print(f"{'total':<16} {total['flops']:>20,} {total['other']:>16,} "
          f"{total['macros']:>21,} {total['moved']:>20,}")

    print()
    print(f"wrapper arrays that move to macros at >{OTHER_LIMIT} bits")
    count = 0
    area = 0.0
    for module, width, depth, bits, macros, macro_area in sorted(moves, key=lambda m: -m[3]):
        print(f"  {bits:>6,} bits  {depth:>5} x {width:<4} {macros:>3} macros "
              f"{macro_area:>7.0f} um2  {module}")
        count += macros
        area += macro_area
    print(f"  {total['moved']:,} bits, about {total['moved'] * CELLS_PER_BIT:,.0f} cells "
          f"saved, {count} macros of {area:,.0f} um2 added")

    print()
    print("largest arrays in flops")
    for module, width, depth, bits in sorted(arrays, key=lambda a: -a[3]):
        if bits <= MACRO_LIMIT and bits > OTHER_LIMIT // 4:
            print(f"  {bits:>6,} bits  {depth:>5} x {width:<4} {module}")


if __name__ == "__main__":
    main(sys.argv[1])
