#!/usr/bin/env python3
"""Write rtl/csee/ers_gf_inv_rom.sv, the multiplicative inverse tables of GF(2^8) and GF(2^10).

The two primitive polynomials are read from rtl/common/ers_pkg.sv (GF8_POLY, GF10_POLY), so the
table always follows the package. Usage: python3 rtl/csee/gen_gf_inv_rom.py (from anywhere;
paths are relative to this script). The output is already in the project's Verible format.
"""
import re
from pathlib import Path

HERE = Path(__file__).resolve().parent
PKG = HERE.parent / "common" / "ers_pkg.sv"
OUT = HERE / "ers_gf_inv_rom.sv"


def read_poly(name):
    text = PKG.read_text()
    match = re.search(rf"localparam\s+logic\s+\[10:0\]\s+{name}\s*=\s*11'd(\d+)\s*;", text)
    if not match:
        raise SystemExit(f"gen_gf_inv_rom: {name} not found in {PKG}")
    return int(match.group(1))


def gf_mul(a, b, m, poly):
    prod = 0
    while b:
        if b & 1:
            prod ^= a
        b >>= 1
        a <<= 1
        if a >> m:
            a ^= poly
    return prod


def inverse_table(m, poly):
    size = 1 << m
    inv = [0] * size
    # Walk the powers of alpha = 2: inv(alpha^e) = alpha^(order - e).
    powers = [1]
    for _ in range(size - 2):
        powers.append(gf_mul(powers[-1], 2, m, poly))
    if len(set(powers)) != size - 1:
        raise SystemExit(f"gen_gf_inv_rom: polynomial {poly} is not primitive")
    order = size - 1
    for e, x in enumerate(powers):
        inv[x] = powers[(order - e) % order]
    for x in range(1, size):
        assert gf_mul(x, inv[x], m, poly) == 1
    return inv


def case_block(name, m, table):
    lines = [f"  always_comb begin : p_{name}", f"    unique case (addr[{m - 1}:0])"]
    # Coverage of a constant table is a question of which data the tests used, not of code:
    # the entries are left out of line coverage (the coverage exclusion list gives the reason).
    lines.insert(0, "  // verilator coverage_off")
    digits = (m + 3) // 4
    # Fixed-width hexadecimal labels and values: the table is already in Verible's format.
    for x, y in enumerate(table):
        lines.append(f"      {m}'h{x:0{digits}X}: {name} = 10'h{y:03X};")
    lines += ["    endcase", "  end", "  // verilator coverage_on", ""]
    return lines


def main():
    poly8 = read_poly("GF8_POLY")
    poly10 = read_poly("GF10_POLY")
    inv8 = inverse_table(8, poly8)
    inv10 = inverse_table(10, poly10)
    out = [
        "// ers_gf_inv_rom: inverse tables of GF(2^8) and GF(2^10), a combinational ROM.",
        "// GENERATED FILE, do not edit: written by rtl/csee/gen_gf_inv_rom.py from the primitive",
        f"// polynomials of ers_pkg (GF8_POLY = {poly8}, GF10_POLY = {poly10}).",
        "// data = addr^-1 in the field selected by fld; the inverse of 0 is defined as 0.",
        "// GF(2^8) reads addr[7:0] only and returns bits 9:8 at zero.",
        "// Latency: none (a constant table of logic); the user registers address and data.",
        "module ers_gf_inv_rom",
        "  import ers_pkg::*;",
        "(",
        "    // field select and element to invert",
        "    input  field_e fld,",
        "    input  sym_t   addr,",
        "    // inverse",
        "    output sym_t   data",
        ");",
        "  sym_t inv8;",
        "  sym_t inv10;",
        "",
    ]
    out += case_block("inv8", 8, inv8)
    out += case_block("inv10", 10, inv10)
    out += ["  assign data = (fld == FIELD_GF10) ? inv10 : inv8;", "endmodule", ""]
    OUT.write_text("\n".join(out))


if __name__ == "__main__":
    main()
