#!/usr/bin/env python3
"""Check the C reference of the root sequence generator against numpy.fft.

The reference is built as a shared library with the system C compiler. For
every length the output, divided by 32767, must match the DFT of the
time-domain Zadoff-Chu sequence divided by its element 0.
"""
import argparse
import ctypes
import os
import random
import subprocess
import sys
import tempfile

import numpy as np

LENGTHS = (139, 571, 839, 1151)
AMPLITUDE = 32767.0
# half a table step of 4096 points, one step of index error and the amplitude rounding
TOLERANCE = 2.0 * np.pi * 1.5 / 4096 + 1.0 / AMPLITUDE


def build(source, workdir):
    library = os.path.join(workdir, "rg_ref.so")
    subprocess.run(["cc", "-O2", "-shared", "-fPIC", "-o", library, source, "-lm"], check=True)
    handle = ctypes.CDLL(library)
    handle.rg_ref_point.restype = ctypes.c_int
    handle.rg_ref_point.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_int]
    return handle


def unpack(word):
    word &= 0xFFFFFFFF
    i_val = word & 0xFFFF
    q_val = word >> 16
    i_val -= 0x10000 if i_val & 0x8000 else 0
    q_val -= 0x10000 if q_val & 0x8000 else 0
    return complex(i_val, q_val) / AMPLITUDE


def check_root(handle, length, root):
    n = np.arange(length)
    x = np.exp(-1j * np.pi * root * n * (n + 1) / length)
    spectrum = np.fft.fft(x)
    expected = spectrum / spectrum[0]
    got = np.array([unpack(handle.rg_ref_point(length, root, k)) for k in range(length)])
    error = np.max(np.abs(got - expected))
    tail = [handle.rg_ref_point(length, root, k) for k in range(length, length + 4)]
    return error, any(tail)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--roots", type=int, default=40, help="random roots per length")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    here = os.path.dirname(os.path.abspath(__file__))
    rng = random.Random(args.seed)
    failures = 0
    checks = 0
    with tempfile.TemporaryDirectory() as workdir:
        handle = build(os.path.join(here, "rg_ref.c"), workdir)
        for length in LENGTHS:
            roots = range(1, length) if length == 139 else rng.sample(range(1, length), args.roots)
            worst = 0.0
            for root in roots:
                error, tail = check_root(handle, length, root)
                checks += 1
                worst = max(worst, error)
                if error > TOLERANCE or tail:
                    failures += 1
                    print(f"L={length} u={root}: max error {error:.3e}, nonzero past L: {tail}")
            print(f"L={length}: {len(roots)} roots, worst error {worst:.3e} (limit {TOLERANCE:.3e})")
    print(f"{checks - failures} passed, {failures} failed")
    return 1 if failures or checks == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
