#!/usr/bin/env python3
"""Cross-check the radio model's header encoder against the galois package.

Usage: check_bch.py LIBRARY, where LIBRARY is the radio model built as a
shared object (g++ -O2 -shared -fPIC dv/model/*.cc).
"""
import ctypes
import sys

import galois
import numpy as np


def main():
    lib = ctypes.CDLL(sys.argv[1])
    lib.lgn_model_init(11, 2, 12)
    if lib.lgn_model_selftest() != 0:
        print("FAIL check_bch model self-test")
        return 1

    field = galois.GF(2**10, irreducible_poly="x^10 + x^3 + 1")
    code = galois.BCH(1023, 943, extension_field=field)
    if code.t != 8:
        print("FAIL check_bch galois code has t =", code.t)
        return 1

    failures = 0
    frames = [(8, 0), (8, 1), (9, 2), (10, 0), (10, 2)]
    for index, (log2n, constellation) in enumerate(frames):
        lib.lgn_model_add_frame(log2n, index % 3, constellation, 1 + index, 0)
        k = lib.lgn_model_header_length(index)
        n = k + 80
        header = np.array([lib.lgn_model_header_bit(index, i) for i in range(k)])
        word = np.array([lib.lgn_model_codeword_bit(index, i) for i in range(n)])

        # a message shorter than 943 bits gives the shortened codeword
        expected = code.encode(galois.GF2(header))
        if not np.array_equal(np.array(expected, dtype=int), word):
            print(f"frame {index}: codeword differs from galois")
            failures += 1

        rng = np.random.default_rng(index)
        for errors in (8, 9):
            received = word.copy()
            received[rng.choice(n, errors, replace=False)] ^= 1
            decoded, corrected = code.decode(galois.GF2(received), errors=True)
            ok = np.array_equal(np.array(decoded, dtype=int), header)
            if errors == 8 and (not ok or corrected != 8):
                print(f"frame {index}: 8 errors not corrected")
                failures += 1
            if errors == 9 and ok:
                print(f"frame {index}: 9 errors decoded to the sent header")
                failures += 1

    print("PASS check_bch" if failures == 0 else f"FAIL check_bch {failures} mismatches")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
