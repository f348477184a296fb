#!/usr/bin/env python3
"""Generate the octant twiddle ROMs of the FFT core (rtl/common/hr_twiddle_rom.sv and
rtl/common/hr_twiddle_terms_rom.sv)."""

import argparse
import math
import pathlib
import sys

TABLE_LOG2 = 10
TABLE_POINTS = 1 << TABLE_LOG2
OCTANT_ENTRIES = TABLE_POINTS // 8 + 1
QUARTER = TABLE_POINTS // 4
ONE = 65536
MAGNITUDE_WIDTH = 17
ADDRESS_WIDTH = 8
TWIDDLE_MIN = -(1 << 17)
TWIDDLE_MAX = (1 << 17) - 1


def round_half_away(value):
    # Split off the floor exactly so that ties are seen as ties
    floor = math.floor(value)
    fraction = value - floor
    if fraction > 0.5 or (fraction == 0.5 and value > 0):
        return floor + 1
    return floor


def twiddle_direct(points, k):
    angle = 2.0 * math.pi * k / points
    return (round_half_away(math.cos(angle) * 65536.0), round_half_away(-math.sin(angle) * 65536.0))


def octant_table():
    cosine = []
    sine = []
    for k in range(OCTANT_ENTRIES):
        angle = 2.0 * math.pi * k / TABLE_POINTS
        cosine.append(round_half_away(math.cos(angle) * 65536.0))
        sine.append(round_half_away(math.sin(angle) * 65536.0))
    return cosine, sine


def twiddle_folded(cosine, sine, k):
    # Mirror the fold and rotation that the twiddle stage applies in hardware
    quadrant = k // QUARTER
    offset = k % QUARTER
    swap = offset > QUARTER // 2
    address = QUARTER - offset if swap else offset
    real_magnitude = sine[address] if swap else cosine[address]
    imag_magnitude = cosine[address] if swap else sine[address]
    rotations = [
        (real_magnitude, -imag_magnitude),
        (-imag_magnitude, -real_magnitude),
        (-real_magnitude, imag_magnitude),
        (imag_magnitude, real_magnitude),
    ]
    return rotations[quadrant]


def terms_table(cosine, sine):
    return [c + s for c, s in zip(cosine, sine)], [c - s for c, s in zip(cosine, sine)]


def terms_folded(cosine, sine, total, difference, k):
    # Mirror the fold of the three-multiplier operands: the real part, the
    # imaginary part less the real part, and the sum of both
    quadrant = k // QUARTER
    offset = k % QUARTER
    swap = offset > QUARTER // 2
    address = QUARTER - offset if swap else offset
    real_magnitude = sine[address] if swap else cosine[address]
    imag_magnitude = cosine[address] if swap else sine[address]
    pair_sum = total[address]
    pair_difference = -difference[address] if swap else difference[address]
    folds = [
        (real_magnitude, -pair_sum, pair_difference),
        (-imag_magnitude, -pair_difference, -pair_sum),
        (-real_magnitude, pair_sum, -pair_difference),
        (imag_magnitude, pair_difference, pair_sum),
    ]
    return folds[quadrant]


def check_terms(cosine, sine, total, difference):
    mismatches = 0
    for k in range(TABLE_POINTS):
        real, imag = twiddle_direct(TABLE_POINTS, k)
        direct = (real, imag - real, real + imag)
        folded = terms_folded(cosine, sine, total, difference, k)
        if direct != folded:
            print(f"term mismatch at k={k}: direct {direct}, folded {folded}")
            mismatches += 1
        for part in direct:
            if not TWIDDLE_MIN <= part <= TWIDDLE_MAX:
                print(f"k={k}: term {part} does not fit 18 bits")
                mismatches += 1
    for values in (total, difference):
        for value in values:
            if not 0 <= value < (1 << MAGNITUDE_WIDTH):
                print(f"term {value} does not fit {MAGNITUDE_WIDTH} bits")
                mismatches += 1
    return mismatches


def check_table(cosine, sine):
    mismatches = 0
    for k in range(TABLE_POINTS):
        direct = twiddle_direct(TABLE_POINTS, k)
        folded = twiddle_folded(cosine, sine, k)
        if direct != folded:
            print(f"mismatch at k={k}: direct {direct}, folded {folded}")
            mismatches += 1
        for part in direct:
            if not TWIDDLE_MIN <= part <= TWIDDLE_MAX:
                print(f"k={k}: {part} does not fit 18 bits")
                mismatches += 1
    for value in cosine + sine:
        if not 0 <= value < (1 << MAGNITUDE_WIDTH):
            print(f"magnitude {value} does not fit {MAGNITUDE_WIDTH} bits")
            mismatches += 1
    return mismatches


def stored_width(values):
    # Count the low bits that vary over the entries below the diagonal; the
    # bits above them are the same in every entry
    half_entries = OCTANT_ENTRIES - 1
    entries = values[:half_entries]
    width = MAGNITUDE_WIDTH
    while width > 1 and len({value >> (width - 1) for value in entries}) == 1:
        width -= 1
    return width


def table_read(name, values):
    # The register input of one table, its constant top bits put back in front
    width = stored_width(values)
    if width == MAGNITUDE_WIDTH:
        return name
    top = values[0] >> width
    fixed = MAGNITUDE_WIDTH - width
    return f"{{{fixed}'b{top:0{fixed}b}, {name}}}"


def case_table(name, values, content):
    # One combinational lookup of the octant entries below the diagonal, without
    # the top bits that every entry shares
    half_entries = OCTANT_ENTRIES - 1
    low_width = ADDRESS_WIDTH - 1
    width = stored_width(values)
    label_width = len(f"{low_width}'d{half_entries - 1}:")
    lines = [f"  // Look up {content} for k below 128"]
    if width < MAGNITUDE_WIDTH:
        fixed = MAGNITUDE_WIDTH - width
        top = "The top bit is" if fixed == 1 else f"The top {fixed} bits are"
        lines.append(f"  // {top} the same for every k, so only the low {width} are stored.")
    lines += [
        "  always_comb begin",
        f"    unique case (read_address[{low_width - 1}:0])",
    ]
    for k in range(half_entries):
        label = f"{low_width}'d{k}:".ljust(label_width)
        lines.append(f"      {label} {name} = {width}'d{values[k] & ((1 << width) - 1)};")
    lines += [
        "    endcase",
        "  end",
        "",
    ]
    return lines


def render(cosine, sine):
    # Split the table so each half stays a 128-word ROM, and give the last
    # entry (k = 128, where cosine and sine are equal) its own constant.
    # Each table stores only the bits that vary, because a top bit that is the
    # same in every entry makes Yosys drop that ROM lane and merge the rest of
    # the output register into the read port, which leaves a dead slice of the
    # register reading the table net with no driver until it is trimmed.
    half_entries = OCTANT_ENTRIES - 1
    low_width = ADDRESS_WIDTH - 1
    assert cosine[half_entries] == sine[half_entries]
    lines = [
        "// Twiddle ROM, octant of W(1024, k)",
        "// Generated by scripts/gen_twiddle_rom.py. Do not edit, run the script instead.",
        "",
        "module hr_twiddle_rom (",
        "    input  logic        clk,",
        "    input  logic        enable,",
        f"    input  logic [ {ADDRESS_WIDTH - 1}:0] read_address,",
        f"    output logic [{MAGNITUDE_WIDTH - 1}:0] read_cosine,",
        f"    output logic [{MAGNITUDE_WIDTH - 1}:0] read_sine",
        ");",
        "",
        f"  localparam logic [{MAGNITUDE_WIDTH - 1}:0] Diagonal = {MAGNITUDE_WIDTH}'d{cosine[half_entries]};",
        "",
        f"  logic [{stored_width(cosine) - 1}:0] table_cosine;",
        f"  logic [{stored_width(sine) - 1}:0] table_sine;",
        "",
    ]
    lines += case_table("table_cosine", cosine, "round(65536 cos(2 pi k / 1024))")
    lines += case_table("table_sine", sine, "round(65536 sin(2 pi k / 1024))")
    lines += [
        "  // Register the table output",
        "  // Address 128 is the only one with the top bit set.",
        "  always_ff @(posedge clk) begin",
        "    if (enable) begin",
        f"      read_cosine <= read_address[{low_width}] ? Diagonal : {table_read('table_cosine', cosine)};",
        f"      read_sine   <= read_address[{low_width}] ? Diagonal : {table_read('table_sine', sine)};",
        "    end",
        "  end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def render_terms(total, difference):
    # The diagonal entry (k = 128) has its own constants, as in the first ROM
    half_entries = OCTANT_ENTRIES - 1
    low_width = ADDRESS_WIDTH - 1
    lines = [
        "// Twiddle term ROM, octant of W(1024, k)",
        "// Generated by scripts/gen_twiddle_rom.py. Do not edit, run the script instead.",
        "",
        "module hr_twiddle_terms_rom (",
        "    input  logic        clk,",
        "    input  logic        enable,",
        f"    input  logic [ {ADDRESS_WIDTH - 1}:0] read_address,",
        f"    output logic [{MAGNITUDE_WIDTH - 1}:0] read_sum,",
        f"    output logic [{MAGNITUDE_WIDTH - 1}:0] read_difference",
        ");",
        "",
        f"  localparam logic [{MAGNITUDE_WIDTH - 1}:0] DiagonalSum = {MAGNITUDE_WIDTH}'d{total[half_entries]};",
        f"  localparam logic [{MAGNITUDE_WIDTH - 1}:0] DiagonalDifference = {MAGNITUDE_WIDTH}'d{difference[half_entries]};",
        "",
        f"  logic [{stored_width(total) - 1}:0] table_sum;",
        f"  logic [{stored_width(difference) - 1}:0] table_difference;",
        "",
    ]
    lines += case_table("table_sum", total, "round(65536 cos) + round(65536 sin) of 2 pi k / 1024")
    lines += case_table("table_difference", difference,
                        "round(65536 cos) - round(65536 sin) of 2 pi k / 1024")
    lines += [
        "  // Register the table output",
        "  always_ff @(posedge clk) begin",
        "    if (enable) begin",
        f"      read_sum        <= read_address[{low_width}] ? DiagonalSum : {table_read('table_sum', total)};",
        f"      read_difference <= read_address[{low_width}] ? DiagonalDifference : {table_read('table_difference', difference)};",
        "    end",
        "  end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    root = pathlib.Path(__file__).resolve().parent.parent
    parser.add_argument("--output", type=pathlib.Path, default=root / "rtl" / "common" / "hr_twiddle_rom.sv")
    parser.add_argument("--terms-output", type=pathlib.Path,
                        default=root / "rtl" / "common" / "hr_twiddle_terms_rom.sv")
    arguments = parser.parse_args()

    cosine, sine = octant_table()
    total, difference = terms_table(cosine, sine)
    print(f"checking {TABLE_POINTS} folded twiddles against the direct formula")
    mismatches = check_table(cosine, sine)
    print(f"checking {TABLE_POINTS} folded multiplier terms against the direct formula")
    mismatches += check_terms(cosine, sine, total, difference)
    if mismatches:
        print(f"FAIL gen_twiddle_rom: {mismatches} mismatches")
        return 1

    arguments.output.write_text(render(cosine, sine))
    print(f"wrote {arguments.output.name} with {OCTANT_ENTRIES} entries")
    arguments.terms_output.write_text(render_terms(total, difference))
    print(f"wrote {arguments.terms_output.name} with {OCTANT_ENTRIES} entries")
    return 0


if __name__ == "__main__":
    sys.exit(main())
