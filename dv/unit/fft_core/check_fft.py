#!/usr/bin/env python3
"""Compare the bit-exact transform model (fft_ref.c) with numpy.fft.

The model output times 2^(n+1) must match the exact transform within the
worst-case rounding bound of the arithmetic chapter, and its RMS error must
stay below one output LSB. Prints one line per case and exits non-zero on
any failure."""

import argparse
import ctypes
import math
import os
import subprocess
import sys
import tempfile

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))


def load_model(workdir):
    lib = os.path.join(workdir, "fft_ref.so")
    subprocess.check_call(["cc", "-O2", "-shared", "-fPIC", "-o", lib,
                           os.path.join(HERE, "fft_ref.c"), "-lm"])
    model = ctypes.CDLL(lib)
    model.fft_ref_run.restype = ctypes.c_int
    return model


def run_model(model, x, log2n, inverse):
    n = 1 << log2n
    for i in range(n):
        model.fft_ref_load(i, int(x[i].real), int(x[i].imag))
    if model.fft_ref_run(log2n, int(inverse)) != 0:
        raise RuntimeError("model refused size %d" % n)
    out = np.array([complex(model.fft_ref_out_re(k), model.fft_ref_out_im(k)) for k in range(n)])
    return out, model.fft_ref_peak()


def error_bound(log2n, peak):
    # every layer may add half an internal LSB per component, every twiddle
    # that plus its table error on the largest value; the final halving
    # turns internal into output LSBs and adds its own half LSB
    layers = log2n
    twiddles = log2n - 1
    per_layer = math.sqrt(2) / 2
    per_twiddle = math.sqrt(2) / 2 + math.sqrt(2) / 2 * 2.0 ** -15 * peak * math.sqrt(2)
    return (layers * per_layer + twiddles * per_twiddle) / 2 + 0.5


def stimulus(kind, n, rng):
    full = (1 << 17) - 1
    if kind == "random":
        return rng.integers(-(1 << 17), 1 << 17, n) + 1j * rng.integers(-(1 << 17), 1 << 17, n)
    if kind == "tone":
        k = int(rng.integers(0, n))
        phase = 2 * np.pi * k * np.arange(n) / n
        return np.round(full * np.cos(phase)) + 1j * np.round(full * np.sin(phase))
    if kind == "noise":
        scale = full / 4
        re = np.clip(np.round(rng.normal(0, scale, n)), -(1 << 17), full)
        im = np.clip(np.round(rng.normal(0, scale, n)), -(1 << 17), full)
        return re + 1j * im
    raise ValueError(kind)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cases", type=int, default=2, help="cases per size, direction and kind")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    failures = 0
    checks = 0
    with tempfile.TemporaryDirectory() as workdir:
        model = load_model(workdir)
        for log2n in range(8, 14):
            n = 1 << log2n
            for inverse in (0, 1):
                for kind in ("random", "tone", "noise"):
                    for _ in range(args.cases):
                        x = stimulus(kind, n, rng)
                        out, peak = run_model(model, x, log2n, inverse)
                        exact = np.fft.ifft(x) * n if inverse else np.fft.fft(x)
                        exact = exact / 2.0 ** (log2n + 1)
                        err = np.concatenate([(out - exact).real, (out - exact).imag])
                        worst = float(np.max(np.abs(err)))
                        rms = float(np.sqrt(np.mean(err ** 2)))
                        bound = error_bound(log2n, peak)
                        ok = worst <= bound and rms < 1.0 and peak < (1 << 18)
                        checks += 1
                        failures += 0 if ok else 1
                        print("%s n=%d %s %s: max %.3f (bound %.2f) rms %.3f peak %d" % (
                            "ok  " if ok else "FAIL", n, "inv" if inverse else "fwd", kind,
                            worst, bound, rms, peak))
    print("%d passed, %d failed" % (checks - failures, failures))
    return 1 if failures or checks == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
