#!/usr/bin/env python3
import sys

import galois
import numpy as np

OUTER_N = 15328
T = 4
FIELD_POLY = 0x4443  # x^14 + x^10 + x^6 + x + 1
PER_KIND = 8

field = galois.GF(2**14, irreducible_poly=galois.Poly.Int(FIELD_POLY))
alpha = field.primitive_element
code = galois.BCH(2**14 - 1, 2**14 - 1 - 14 * T, extension_field=field, alpha=alpha, c=1)


def minimal(j):
    return (alpha**j).minimal_poly()


# Kinds: syndromes that vanish, the extra single or double error added, and the expected trace.
# g(x) is the product of the minimal polynomials of the vanishing syndromes.
KINDS = {
    "s1s3": {"zero": (1, 3), "extra": 0},
    "late5": {"zero": (1, 3, 5), "extra": 2},
    "late6": {"zero": (1, 3, 5), "extra": 1},
    "late7": {"zero": (1, 3, 5), "extra": 0},
}


# A galois scalar adds in place under +=, which changes every list entry that shares it, so
# the sums below are written out.
def syndromes(exponents):
    s = [field(0)] * (2 * T + 1)
    for j in range(1, 2 * T + 1):
        acc = field(0)
        for e in exponents:
            acc = acc + alpha ** ((j * e) % (2**14 - 1))
        s[j] = acc
    return s


def berlekamp_massey(s):
    """Length after every step r = 1..2t and the discrepancy of every step."""
    lam = [field(1)] + [field(0)] * (2 * T)
    prev = list(lam)
    length = 0
    shift = 1
    prev_disc = field(1)
    lengths = {}
    discs = {}
    for r in range(1, 2 * T + 1):
        disc = s[r]
        for i in range(1, length + 1):
            disc = disc + lam[i] * s[r - i]
        discs[r] = disc
        if disc == 0:
            shift += 1
        else:
            scale = disc / prev_disc
            old = list(lam)
            for i in range(0, 2 * T + 1 - shift):
                lam[i + shift] = lam[i + shift] + scale * prev[i]
            if 2 * length <= r - 1:
                length = r - length
                prev = old
                prev_disc = disc
                shift = 1
            else:
                shift += 1
        lengths[r] = length
    return lengths, discs


def draw(rng, kind):
    spec = KINDS[kind]
    g = galois.Poly.Int(1)
    for j in spec["zero"]:
        g *= minimal(j)

    # Multiple x^s a(x) g(x) with a(x) of degree below 14, so that no further syndrome vanishes.
    while True:
        a_terms = sorted(set(rng.choice(14, size=int(rng.integers(1, 4)), replace=False)))
        a = galois.Poly.Degrees(a_terms)
        c = a * g
        top = int(c.degree)
        s_shift = int(rng.integers(0, OUTER_N - top))
        exponents = {int(d) + s_shift for d in c.nonzero_degrees}
        extra = set()
        while len(extra) < spec["extra"]:
            extra.add(int(rng.integers(0, OUTER_N)))
        exponents ^= extra
        if len(exponents) > T and max(exponents) < OUTER_N:
            return sorted(exponents)


def check_trace(kind, s, lengths, discs):
    zero = lambda *js: all(s[j] == 0 for j in js)
    if kind == "s1s3":
        return zero(1, 3) and s[5] != 0 and lengths[5] == 5 and lengths[8] == 5
    if kind == "late5":
        return lengths[3] == 2 and discs[5] == 0 and discs[7] != 0 and lengths[8] == 5
    if kind == "late6":
        return lengths[5] == 1 and discs[7] != 0 and lengths[8] == 6
    return zero(1, 3, 5) and s[7] != 0 and lengths[8] == 7


def main():
    if len(sys.argv) not in (2, 3):
        sys.exit("usage: gen_long_locator.py OUT [SEED]")
    out = sys.argv[1]
    rng = np.random.default_rng(int(sys.argv[2]) if len(sys.argv) > 2 else 7)

    # The solver must give L = weight for patterns of t errors or fewer.
    for weight in range(1, T + 1):
        exponents = [int(e) for e in rng.choice(OUTER_N, size=weight, replace=False)]
        lengths, _ = berlekamp_massey(syndromes(exponents))
        if lengths[2 * T] != weight:
            sys.exit(f"gen_long_locator: {weight} errors give length {lengths[2 * T]}")

    rows = []
    for kind in KINDS:
        made = 0
        while made < PER_KIND:
            exponents = draw(rng, kind)
            s = syndromes(exponents)
            lengths, discs = berlekamp_massey(s)
            if not check_trace(kind, s, lengths, discs):
                sys.exit(f"gen_long_locator: {kind} pattern misses its trace: {lengths}")
            received = np.zeros(OUTER_N, dtype=np.uint8)
            bits = sorted(OUTER_N - 1 - e for e in exponents)
            received[bits] = 1
            _, errors = code.decode(galois.GF2(received), output="codeword", errors=True)
            if int(errors) >= 0:
                sys.exit(f"gen_long_locator: galois decodes a {kind} pattern")
            rows.append((kind, lengths[8], bits))
            made += 1

    with open(out, "w") as f:
        f.write(f"{len(rows)}\n")
        for kind, length, bits in rows:
            f.write(f"{kind} {length} {len(bits)} {' '.join(str(b) for b in bits)}\n")
    print(f"gen_long_locator: {len(rows)} patterns, weights {min(len(r[2]) for r in rows)} "
          f"to {max(len(r[2]) for r in rows)}, galois fails every one")


if __name__ == "__main__":
    sys.exit(main())
