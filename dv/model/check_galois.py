#!/usr/bin/env python3
import ctypes
import re
import sys

import galois
import numpy as np

GF_PKG = "rtl/common/bfec_gf_pkg.sv"
SC_N = 1024
OUTER_N = 15328
ROWS = 512
COLS = 512
INFO_COLS = 479

checks = 0
failures = 0


def check(cond, message):
    global checks, failures
    checks += 1
    if not cond:
        failures += 1
        if failures < 30:
            print("FAIL", message)


def package_constants(path):
    values = {}
    pattern = re.compile(r"localparam\s+logic\s*\[[^\]]*\]\s*(\w+)\s*=\s*(\d+)'h([0-9a-fA-F_]+)")
    with open(path) as f:
        for line in f:
            m = pattern.search(line)
            if m:
                values[m.group(1)] = int(m.group(3).replace("_", ""), 16)
    return values


def poly_int(poly):
    value = 0
    for c in poly.coeffs:
        value = (value << 1) | int(c)
    return value


# GENERATORS


def check_code(name, m, field_poly, t, gen, n_short):
    n = 2**m - 1
    k = n - m * t
    irreducible = galois.Poly.Int(field_poly)
    check(irreducible.is_primitive(), f"{name}: field polynomial {field_poly:#x} not primitive")
    field = galois.GF(2**m, irreducible_poly=irreducible)
    alpha = field.primitive_element
    check(int(alpha) == 2, f"{name}: alpha is not x")

    product = galois.Poly.Int(1)
    for j in range(1, 2 * t, 2):
        product *= (alpha**j).minimal_poly()
    check(poly_int(product) == gen, f"{name}: generator {gen:#x} is not the product of minimal polynomials")

    code = galois.BCH(n, k, extension_field=field, alpha=alpha, c=1)
    check(code.t == t, f"{name}: galois finds t = {code.t}")
    check(poly_int(code.generator_poly) == gen, f"{name}: galois generator {poly_int(code.generator_poly):#x}")
    x_n = galois.Poly.Degrees([n, 0])
    check(x_n % galois.Poly.Int(gen) == galois.Poly.Int(0), f"{name}: generator does not divide x^{n} - 1")
    print(f"{name}: BCH({n},{k}) t={t}, generator {gen:#x} confirmed, shortened to {n_short}")
    return code


# DECODERS


def galois_decode(code, received):
    """Positions corrected by galois for each row, or None where it fails or corrects outside the kept bits."""
    decoded, counts = code.decode(galois.GF2(received), output="codeword", errors=True)
    decoded = np.asarray(decoded, dtype=np.uint8)
    result = []
    for row in range(received.shape[0]):
        flipped = np.nonzero(decoded[row] != received[row])[0]
        if counts[row] < 0 or len(flipped) != counts[row]:
            result.append(None)
        else:
            result.append([int(p) for p in flipped])
    return result


def random_patterns(rng, n, weights, trials):
    rows = []
    for weight in weights:
        for _ in range(trials):
            received = np.zeros(n, dtype=np.uint8)
            received[rng.choice(n, size=weight, replace=False)] = 1
            rows.append(received)
    return np.array(rows, dtype=np.uint8)


def model_sc(lib, received):
    syn = lib.bfec_sc_syndrome(received.ctypes.data_as(ctypes.POINTER(ctypes.c_ubyte)))
    pos = (ctypes.c_int * 3)()
    count = lib.bfec_sc_decode(syn, pos)
    return None if count < 0 else sorted(pos[i] for i in range(count))


def model_outer(lib, received):
    syn = (ctypes.c_int * 4)()
    lib.bfec_outer_syndromes(received.ctypes.data_as(ctypes.POINTER(ctypes.c_ubyte)), syn)
    pos = (ctypes.c_int * 4)()
    count = lib.bfec_outer_decode(syn, pos)
    return None if count < 0 else sorted(pos[i] for i in range(count))


def compare(name, lib, code, rng, n, t, weights, trials, model_decode):
    patterns = random_patterns(rng, n, weights, trials)
    reference = galois_decode(code, patterns)
    agree = 0
    corrected = 0
    failed = 0
    for row, received in enumerate(patterns):
        model = model_decode(lib, np.ascontiguousarray(received))
        weight = int(received.sum())
        check(model == reference[row], f"{name} weight {weight}: model {model}, galois {reference[row]}")
        if weight <= t:
            check(model == np.nonzero(received)[0].tolist(), f"{name} weight {weight} not corrected")
            corrected += model is not None
        failed += model is None
        agree += model == reference[row]
    print(f"{name}: weights {weights}: {agree} of {len(patterns)} random patterns decoded as galois "
          f"decodes them ({corrected} corrected within t, {failed} decoder failures)")


def compare_outside(lib, code, rng, trials):
    """Single errors in the shortened-away positions, seen through their syndromes only."""
    alpha = code.extension_field.primitive_element
    for _ in range(trials):
        e = int(rng.integers(SC_N, 2**11 - 1))
        syn = int(alpha**e) | int(alpha ** (3 * e)) << 11 | int(alpha ** (5 * e)) << 22
        pos = (ctypes.c_int * 3)()
        check(lib.bfec_sc_decode(syn, pos) == -1, f"staircase: error at exponent {e} accepted")


# ENCODER


def check_encoder(lib, sc_code, outer_code, rng):
    lib.bfec_tx_reset()
    payload = rng.integers(0, 2, 244096, dtype=np.uint8)
    block = np.zeros(ROWS * COLS, dtype=np.uint8)
    prev = np.zeros(ROWS * COLS, dtype=np.uint8)
    line = np.zeros(294912, dtype=np.uint8)
    uchar = ctypes.POINTER(ctypes.c_ubyte)
    for frame in range(2):
        prev[:] = block
        payload = rng.integers(0, 2, 244096, dtype=np.uint8)
        lib.bfec_tx_frame(frame, 0, 1 if frame == 0 else 0, payload.ctypes.data_as(uchar),
                          block.ctypes.data_as(uchar), line.ctypes.data_as(uchar))
        grid = block.reshape(ROWS, COLS)
        prev_grid = prev.reshape(ROWS, COLS)
        if sc_code is not None:
            rows = np.ascontiguousarray(np.concatenate([prev_grid.T, grid], axis=1))
            detected = sc_code.detect(galois.GF2(rows))
            check(not np.any(detected), f"frame {frame}: galois finds errors in {int(np.sum(detected))} row codes")
        if outer_code is not None:
            info = np.ascontiguousarray(grid[:, :INFO_COLS]).reshape(16, OUTER_N)
            detected = outer_code.detect(galois.GF2(info))
            check(not np.any(detected), f"frame {frame}: galois finds errors in {int(np.sum(detected))} outer codewords")


def main():
    if len(sys.argv) != 3 or sys.argv[2] not in ("staircase", "outer"):
        print("usage: check_galois.py LIBBFEC_MODEL_SO staircase|outer")
        return 2
    lib = ctypes.CDLL(sys.argv[1])
    lib.bfec_sc_syndrome.restype = ctypes.c_longlong
    lib.bfec_sc_decode.argtypes = [ctypes.c_longlong, ctypes.POINTER(ctypes.c_int)]
    const = package_constants(GF_PKG)
    rng = np.random.default_rng(2024)
    print(f"galois {galois.__version__}")

    if sys.argv[2] == "staircase":
        code = check_code("staircase", 11, const["POLY11"], 3, const["GEN_SC"], SC_N)
        for name in ("MIN11_1", "MIN11_3", "MIN11_5"):
            power = int(name[-1])
            alpha = code.extension_field.primitive_element
            check(poly_int((alpha**power).minimal_poly()) == const[name], f"{name} differs")
        compare("staircase", lib, code, rng, SC_N, 3, [0, 1, 2, 3], 25, model_sc)
        compare("staircase", lib, code, rng, SC_N, 3, [4, 5, 6, 8], 15, model_sc)
        compare_outside(lib, code, rng, 200)
        check_encoder(lib, code, None, rng)
    else:
        code = check_code("outer", 14, const["POLY14"], 4, const["GEN_OUTER"], OUTER_N)
        compare("outer", lib, code, rng, OUTER_N, 4, [0, 1, 2, 3, 4], 2, model_outer)
        compare("outer", lib, code, rng, OUTER_N, 4, [5, 6, 9], 1, model_outer)
        check_encoder(lib, None, code, rng)

    print(f"{checks} checks, {failures} failed")
    if failures or checks == 0:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
