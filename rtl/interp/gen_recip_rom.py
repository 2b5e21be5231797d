#!/usr/bin/env python3
"""Write sw_interp_recip_rom.sv, the seed table of the NCO reciprocal."""

import sys

ENTRIES = 512
HALF = ENTRIES // 2


def seed(index):
    # Reciprocal of the interval midpoint, rounded, 13 bits with the top bit always set
    return (2**37 // (2**23 + 2**14 * index + 2**13) + 1) // 2


def table(name, first):
    lines = ["  always_comb begin", "    case (index_i[7:0])"]
    for index in range(first, first + HALF):
        value = seed(index)
        assert value >> 12 == 1
        lines.append(f"      8'd{index - first}: {name} = 12'd{value & 0xFFF};")
    lines += [f"      default: {name} = '0;", "    endcase", "  end", ""]
    return lines


def main():
    lines = [
        "// Seed table of the NCO reciprocal, written by rtl/interp/gen_recip_rom.py",
        "",
        "module sw_interp_recip_rom (",
        "    input  logic [ 8:0] index_i,",
        "    output logic [12:0] seed_o",
        ");",
        "",
        "  // Two halves keep each inferred table below the flow's memory limit",
        "  logic [11:0] low;",
        "  logic [11:0] high;",
        "",
    ]
    lines += table("low", 0)
    lines += table("high", HALF)
    lines += ["  assign seed_o = {1'b1, index_i[8] ? high : low};", "", "endmodule"]
    out = sys.argv[1] if len(sys.argv) > 1 else "sw_interp_recip_rom.sv"
    with open(out, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
