#!/usr/bin/env python3
"""Check the composite-field constants in ura_gf_pkg.sv against galois."""

import pathlib
import re
import sys

import galois
import numpy as np

PACKAGE = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "itg" / "ura_gf_pkg.sv"
OCTIC = "x^8 + x^7 + x^5 + x^3 + 1"
QUARTIC = "x^4 + x^3 + 1"

# The subfield generator is the root of the quartic among the powers of alpha^17
BETA_EXPONENT = 238


def parse_number(text):
    text = text.replace("_", "")
    width, base, digits = re.fullmatch(r"(\d+)'([bdh])([0-9a-fA-F]+)", text).groups()
    return int(digits, {"b": 2, "d": 10, "h": 16}[base])


def parse_package(path):
    source = path.read_text()
    constants = {}
    for name, body in re.findall(r"localparam\s+\w+(?:\s*\[[^\]]*\])?\s+(URA_\w+)\[\w+\]\s*=\s*'\{(.*?)\};", source, re.S):
        constants[name] = [parse_number(item.strip()) for item in body.split(",")]
    for name, value in re.findall(r"localparam\s+\w+\s+(URA_\w+)\s*=\s*(\d+'[bdh][0-9a-fA-F_]+);", source):
        constants[name] = parse_number(value)
    return constants


def main():
    failures = []

    def expect(condition, message):
        if not condition:
            failures.append(message)

    package = parse_package(PACKAGE)
    gf2 = galois.GF(2)
    field = galois.GF(2**8, irreducible_poly=OCTIC)
    subfield = galois.GF(2**4, irreducible_poly=QUARTIC)
    alpha = field(2)

    # Fields and generators
    expect(galois.Poly.Str(OCTIC).is_primitive(), "octic is not primitive")
    expect(galois.Poly.Str(QUARTIC).is_primitive(), "quartic is not primitive")
    expect(package["URA_GF_POLY"] == int(galois.Poly.Str(OCTIC)) & 0xFF, "URA_GF_POLY")
    beta17 = alpha**17
    expect(beta17**16 == beta17, "alpha^17 is not in the subfield")
    beta = alpha**BETA_EXPONENT
    expect(beta**16 == beta, "beta is not in the subfield")
    expect(beta.minimal_poly() == galois.Poly.Str(QUARTIC), "beta is not a root of the quartic")
    expect(beta == beta17**-1, "beta is not the inverse of alpha^17")

    # Subfield embedding a -> sum a_i beta^i must respect the quartic product
    powers = [beta**i for i in range(4)]

    def embed(value):
        total = field(0)
        for i in range(4):
            if (int(value) >> i) & 1:
                total += powers[i]
        return total

    for lhs in range(16):
        for rhs in range(16):
            product = subfield(lhs) * subfield(rhs)
            if embed(product) != embed(lhs) * embed(rhs):
                failures.append(f"embedding is not a homomorphism at {lhs}*{rhs}")

    # M and M^-1: column i of M is beta^i (a_i) then alpha*beta^i (b_i)
    columns = powers + [alpha * power for power in powers]
    matrix = gf2([[(int(column) >> row) & 1 for column in columns] for row in range(8)])
    inverse = np.linalg.inv(matrix)
    package_inverse = gf2([[(word >> bit) & 1 for bit in range(8)] for word in package["URA_GF_MINV"]])
    expect(np.array_equal(package_inverse, inverse), "URA_GF_MINV differs from M^-1")
    expect(np.array_equal(np.linalg.inv(package_inverse), matrix), "inverse of URA_GF_MINV differs from M")

    # Minimal polynomial of alpha over the subfield, x^2 + t*x + n
    trace = alpha + alpha**16
    norm = alpha**17
    coordinate = {int(embed(value)): value for value in range(16)}
    expect(package["URA_GF16_TRACE"] == coordinate.get(int(trace)), "URA_GF16_TRACE")
    expect(package["URA_GF16_NORM"] == coordinate.get(int(norm)), "URA_GF16_NORM")
    expect(alpha**2 + trace * alpha + norm == 0, "alpha is not a root of x^2 + t*x + n")

    # Small tables
    inverse16 = [0] + [int(subfield(value) ** -1) for value in range(1, 16)]
    log15 = [0] + [(int(embed(value).log()) // 17) % 15 for value in range(1, 16)]
    log17 = [int((embed(value) + alpha).log()) % 17 for value in range(16)]
    expect(package["URA_GF16_INV"] == inverse16, "URA_GF16_INV")
    expect(package["URA_GF_LOG15"] == log15, "URA_GF_LOG15")
    expect(package["URA_GF_LOG17"] == log17, "URA_GF_LOG17")
    expect(log17[0] == 1, "a = 0 must read 1 from the mod-17 table")

    # Product masks: bit 4i+j of mask o is bit o of x^i * x^j in the subfield
    masks = [0] * 4
    for i in range(4):
        for j in range(4):
            product = int(subfield(1 << i) * subfield(1 << j))
            for out in range(4):
                masks[out] |= ((product >> out) & 1) << (4 * i + j)
    expect(package["URA_GF16_MUL_MASK"] == masks, "URA_GF16_MUL_MASK")

    # The method end to end against the galois log
    for element in range(1, 256):
        pair = inverse @ gf2([(element >> bit) & 1 for bit in range(8)])
        low = subfield(int(sum(int(pair[i]) << i for i in range(4))))
        high = subfield(int(sum(int(pair[4 + i]) << i for i in range(4))))
        norm_value = low * low + subfield(coordinate[int(trace)]) * low * high + subfield(coordinate[int(norm)]) * high * high
        residue15 = log15[int(norm_value)]
        residue17 = 0 if high == 0 else log17[int(low / high)]
        joined = (136 * residue15 + 120 * residue17) % 255
        if joined != int(field(element).log()):
            failures.append(f"method gives log {joined} for {element}")

    if failures:
        print("FAIL check_gf: " + "; ".join(failures[:5]))
        return 1
    print("PASS check_gf")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (KeyError, AttributeError, ValueError) as error:
        print(f"FAIL check_gf: cannot read {PACKAGE.name}: {error!r}")
        sys.exit(1)
