#!/usr/bin/env python3
"""Cross-checks of the reference model against numpy."""

import ctypes
import os
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
BUILD = os.path.join(os.environ.get("BUILD_DIR", os.path.join(ROOT, "build")), "model")
SOURCES = ["ipr_desc.c", "ipr_dsp.c", "ipr_gen.c", "ipr_model.c", "ipr_timing.c", "ipr_cancel.c",
           "ipr_rx.c", "ipr_fixed.c"]
LENGTHS = [139, 571, 839, 1151]

failures = []
checks = 0


def build_library():
    os.makedirs(BUILD, exist_ok=True)
    lib = os.path.join(BUILD, "libipr_model.so")
    cmd = ["cc", "-O2", "-std=c99", "-Wall", "-Wextra", "-Werror", "-fPIC", "-shared",
           "-o", lib] + [os.path.join(HERE, s) for s in SOURCES] + ["-lm"]
    subprocess.run(cmd, check=True)
    return ctypes.CDLL(lib)


def check(name, ok, detail=""):
    global checks
    checks += 1
    if not ok:
        failures.append(name)
        print(f"FAIL {name} {detail}")


def as_complex(buf):
    a = np.frombuffer(buf, dtype=np.float64)
    return a[0::2] + 1j * a[1::2]


def cbuf(n):
    return (ctypes.c_double * (2 * n))()


def from_complex(x):
    buf = cbuf(len(x))
    a = np.frombuffer(buf, dtype=np.float64)
    a[0::2] = x.real
    a[1::2] = x.imag
    return buf


def zc_reference(length, u):
    i = np.arange(length, dtype=np.int64)
    m = (u * i * (i + 1)) % (2 * length)
    return np.exp(-1j * np.pi * m / length)


def check_sequences(lib, rng):
    for length in LENGTHS:
        roots = [1, length - 1] + list(rng.integers(1, length, size=6))
        for u in roots:
            u = int(u)
            t = cbuf(length)
            lib.ipr_zc_time(length, u, t)
            x = as_complex(t)
            err = np.max(np.abs(x - zc_reference(length, u)))
            check(f"zc_time L={length} u={u}", err < 1e-12, f"err={err:.3g}")

            f = cbuf(length)
            lib.ipr_zc_freq(length, u, f)
            spec = as_complex(f)
            ref = np.fft.fft(zc_reference(length, u))
            err = np.max(np.abs(spec - ref)) / np.sqrt(length)
            check(f"zc_freq L={length} u={u}", err < 1e-10, f"err={err:.3g}")


def check_root_generator(lib, rng):
    spec_k = {139: 60350, 571: 58764, 839: 39993, 1151: 58305}
    for length in LENGTHS:
        check(f"K_L L={length}", lib.ipr_len_k(length) == spec_k[length], f"{lib.ipr_len_k(length)}")
        for u in [1, length - 1] + list(rng.integers(1, length, size=4)):
            u = int(u)
            xi = (ctypes.c_int * length)()
            xq = (ctypes.c_int * length)()
            lib.ipr_fx_root(length, u, xi, xq)
            got = (np.array(xi[:]) + 1j * np.array(xq[:])) / 32767.0
            spec = np.fft.fft(zc_reference(length, u))
            ref = spec / spec[0]
            # phase index may be one cell off, plus the amplitude rounding
            err = np.max(np.abs(got - ref))
            bound = 1.5 * 2 * np.pi / 4096 + 1.0 / 32767
            check(f"root gen L={length} u={u}", err <= bound, f"err={err:.3g}")


def ideal_gain(x, length, m_size):
    if abs(x) < 1e-300:
        return 1.0
    return (np.sin(np.pi * x * length / m_size) / (length * np.sin(np.pi * x / m_size))) ** 2


def bias_reference(length, m_size, k):
    def estimate(t):
        gl = ideal_gain(-1.0 - t, length, m_size)
        gc = ideal_gain(-t, length, m_size)
        gr = ideal_gain(1.0 - t, length, m_size)
        return (gr - gl) / (2.0 * (2.0 * gc - gl - gr))

    target = k / 256.0
    if estimate(0.5) < target:
        return 128
    lo, hi = 0.0, 0.5
    for _ in range(60):
        mid = 0.5 * (lo + hi)
        if estimate(mid) < target:
            lo = mid
        else:
            hi = mid
    return int(np.floor(256.0 * 0.5 * (lo + hi) + 0.5))


def generator_tables():
    script = os.path.join(ROOT, "scripts", "gen_det_tables.py")
    out = subprocess.run([sys.executable, script, "--print"], check=True, capture_output=True,
                         text=True).stdout
    tables = {}
    for line in out.splitlines():
        head, _, values = line.partition("[")
        tables[head.split()[0]] = [int(v) for v in values.rstrip("]").split(",")]
    return tables


def check_detector_constants(lib):
    spec_r = {139: 15449523, 571: 15043668, 839: 10238301, 1151: 14926038}
    m_sizes = {139: 256, 571: 1024, 839: 1024, 1151: 2048}
    tables = generator_tables()
    for length in LENGTHS:
        m_size = m_sizes[length]
        check(f"R_L L={length}", lib.ipr_len_r(length) == spec_r[length], f"{lib.ipr_len_r(length)}")

        # S256 stays within one step of the exact position over 0 <= x < 2L
        h = int(length).bit_length() + 15 - (int(m_size).bit_length() - 1)
        x = np.arange(2 * length, dtype=np.int64)
        s256 = (x * spec_r[length] + (1 << (h - 1))) >> h
        err = np.max(np.abs(s256 - 256.0 * x * m_size / length))
        check(f"S256 L={length}", err <= 1.0, f"err={err:.3g}")

        model = [lib.ipr_bias_entry(length, m_size, k) for k in range(129)]
        ref = [bias_reference(length, m_size, k) for k in range(129)]
        bad = [k for k in range(129) if model[k] != ref[k]]
        check(f"bias table L={length}", not bad, f"entries {bad[:8]}")
        gen = tables.get(str(length), [])
        bad = [k for k in range(min(129, len(gen))) if model[k] != gen[k]]
        check(f"bias table L={length} against generator", len(gen) == 129 and not bad,
              f"{len(gen)} entries, differ at {bad[:8]}")


def check_double_fft(lib, rng):
    sizes = [256, 512, 1024, 2048, 4096, 8192, 24576, 98304, 139, 1151]
    for n in sizes:
        x = rng.standard_normal(n) + 1j * rng.standard_normal(n)
        buf = from_complex(x)
        lib.ipr_fft(buf, n, 0)
        ref = np.fft.fft(x)
        err = np.max(np.abs(as_complex(buf) - ref)) / np.sqrt(n)
        check(f"fft n={n}", err < 1e-9, f"err={err:.3g}")

        buf = from_complex(x)
        lib.ipr_fft(buf, n, 1)
        ref = np.fft.ifft(x) * n
        err = np.max(np.abs(as_complex(buf) - ref)) / np.sqrt(n)
        check(f"ifft n={n}", err < 1e-9, f"err={err:.3g}")


def generator_reference(desc, fo, preamble, delay, power_dbfs, times, seq0, cp_ext):
    """Continuous-time preamble of one path, before the random phase."""
    scs = desc[0] & 3
    length = LENGTHS[(desc[0] >> 2) & 3]
    nu = desc[4] & 0x1FFFF
    nrep = (desc[0] >> 8) & 0xF
    nco = np.int32(np.uint32(desc[6]))
    b0 = np.int16(np.uint16((desc[7 + fo // 2] >> (16 * (fo % 2))) & 0xFFFF))
    entry = desc[48 + 2 * preamble]
    slot = entry & 0x3F
    cv = (entry >> 8) & 0x7FF
    u = (desc[16 + slot // 2] >> (16 * (slot % 2))) & 0x7FF
    x = zc_reference(length, u)
    y = np.fft.fft(np.roll(x, -cv))
    fs = 122.88e6
    tau = times - seq0 - delay
    k = np.arange(length)
    phases = np.exp(2j * np.pi * np.outer(tau, (b0 + k)) / nu)
    s = phases @ y
    s *= np.exp(2j * np.pi * (nco * fs / 2**32) * tau / fs)
    amp = np.sqrt(2.0**30 * 10 ** (power_dbfs / 10)) / length
    inside = (tau + cp_ext >= 0) & (tau + cp_ext < cp_ext + nrep * nu)
    del scs
    return amp * s * inside


def check_generator(lib, rng):
    desc = (ctypes.c_uint * 256)()
    cases = [(4, 2, 0, 0, 0), (7, 3, 1, 1, 3), (0, 0, 2, 0, 0), (12, 2, 3, 0, 1)]
    for fmt, scs, lcode, wide, fdm in cases:
        rc = lib.ipr_desc_build(desc, fmt, scs, lcode, wide, fdm, 0x05, 0x1234)
        check(f"desc_build fmt={fmt}", rc == 0, f"rc={rc}")
        if rc != 0:
            continue
        lib.ipr_desc_set_time(desc, 5, 3, 0, 2 if fmt >= 4 else 0, 0, -1)
        lib.ipr_desc_set_nco(desc, int(rng.integers(-2**28, 2**28)))
        length = LENGTHS[lcode]
        nfo = 1 << fdm
        for f in range(nfo):
            lib.ipr_desc_set_bin(desc, f, -(nfo * length) // 2 + length * f + 16)
        lib.ipr_desc_set_preambles(desc, int(rng.integers(1, length)), 13 if length == 139 else 26, 64)

        lsym, tsym, cpx, seq, last, arm = (ctypes.c_int() for _ in range(6))
        rc = lib.ipr_occasion_times(desc, 0, ctypes.byref(lsym), ctypes.byref(tsym),
                                    ctypes.byref(cpx), ctypes.byref(seq), ctypes.byref(last),
                                    ctypes.byref(arm))
        check(f"occasion_times fmt={fmt}", rc == 0, f"rc={rc}")

        lib.ipr_gen_reset(7)
        lib.ipr_gen_set_noise(ctypes.c_double(-300.0))
        fo = nfo - 1
        preamble = int(rng.integers(0, 64))
        delay = float(rng.uniform(0, 40))
        ue = lib.ipr_gen_add_ue(desc, fo, preamble, ctypes.c_double(delay), ctypes.c_double(-12.0),
                                ctypes.c_double(0.0), 1, 0x01)
        check(f"gen_add_ue fmt={fmt}", ue >= 0, f"rc={ue}")

        # around the start of the prefix, inside, and around the end
        start = seq.value - cpx.value
        end = last.value + 1
        points = np.concatenate([np.arange(start - 4, start + 60),
                                 rng.integers(start, end, size=200),
                                 np.arange(end - 8, end + 48)])
        re = ctypes.c_double()
        im = ctypes.c_double()
        got = []
        for t in points:
            t = int(t)
            lib.ipr_gen_sample_raw(0, t // 1228800, t % 1228800, ctypes.byref(re), ctypes.byref(im))
            got.append(re.value + 1j * im.value)
        got = np.array(got)
        ref = generator_reference(list(desc), fo, preamble, delay, -12.0, points.astype(float),
                                  seq.value, cpx.value)
        # the per-stream phase is random, so compare after removing it
        inner = np.abs(ref) > 1.0
        rot = np.vdot(ref[inner], got[inner])
        rot /= abs(rot)
        err = np.max(np.abs(got - ref * rot)) / np.sqrt(2.0**30 * 10 ** (-1.2))
        check(f"generator fmt={fmt}", err < 1e-6, f"err={err:.3g}")

        word = lib.ipr_gen_sample(0, int(points[100]) // 1228800, int(points[100]) % 1228800)
        i_val = np.int16(np.uint16(word & 0xFFFF))
        check(f"quantise fmt={fmt}", abs(i_val - got[100].real) <= 0.5 + 1e-9,
              f"{i_val} vs {got[100].real}")


def main():
    lib = build_library()
    lib.ipr_gen_sample.restype = ctypes.c_uint
    rng = np.random.default_rng(2024)
    check_sequences(lib, rng)
    check_double_fft(lib, rng)
    check_root_generator(lib, rng)
    check_detector_constants(lib)
    check_generator(lib, rng)
    if hasattr(lib, "ipr_check_fixed_fft"):
        check_fixed_fft(lib, rng)
    else:
        check("fixed fft present", False, "ipr_check_fixed_fft missing")
    print(f"check_model: {checks - len(failures)} passed, {len(failures)} failed")
    return 1 if failures or checks == 0 else 0


def fixed_fft_bound(log2n, peak):
    """Worst-case error of the fixed transform in output units.

    Each of the log2n + 1 halving layers adds at most sqrt(2)/2, and each of
    the log2n twiddle layers adds its rounding plus the table error on a
    point no larger than the input peak plus the rounding growth. The later
    layers average their inputs, so an error does not grow after it is made."""
    half = np.sqrt(2) / 2
    table = (peak + 100) * half / 2**15
    return (log2n + 1) * half + log2n * (half + table)


def check_fixed_fft(lib, rng):
    lib.ipr_check_fixed_fft.restype = ctypes.c_int
    for log2n in range(8, 14):
        n = 1 << log2n
        cases = {
            "random": (rng.integers(-2**17, 2**17, size=n), rng.integers(-2**17, 2**17, size=n)),
            "small": (rng.integers(-64, 64, size=n), rng.integers(-64, 64, size=n)),
        }
        k0 = int(rng.integers(0, n))
        tone = np.exp(2j * np.pi * k0 * np.arange(n) / n) * (2**17 - 1)
        cases["tone"] = (np.round(tone.real).astype(int), np.round(tone.imag).astype(int))
        cases["extreme"] = (np.where(rng.random(n) < 0.5, -2**17, 2**17 - 1),
                            np.where(rng.random(n) < 0.5, -2**17, 2**17 - 1))
        for name, (xi, xq) in cases.items():
            for inverse in (0, 1):
                in_i = (ctypes.c_int * n)(*[int(v) for v in xi])
                in_q = (ctypes.c_int * n)(*[int(v) for v in xq])
                out_i = (ctypes.c_int * n)()
                out_q = (ctypes.c_int * n)()
                shift = lib.ipr_check_fixed_fft(in_i, in_q, log2n, inverse, out_i, out_q)
                x = np.array(xi, dtype=float) + 1j * np.array(xq, dtype=float)
                ref = np.fft.ifft(x) * n if inverse else np.fft.fft(x)
                ref /= 2.0**shift
                got = np.array(out_i[:], dtype=float) + 1j * np.array(out_q[:], dtype=float)
                err = np.max(np.abs(got - ref))
                bound = fixed_fft_bound(log2n, np.max(np.abs(x)))
                label = f"fixed fft n={n} {name} {'inverse' if inverse else 'forward'}"
                if os.environ.get("IPR_VERBOSE"):
                    print(f"{label} err={err:.3f} bound={bound:.1f}")
                check(label, shift == log2n + 1 and err <= bound,
                      f"shift={shift} err={err:.3g} bound={bound:.3g}")
                width_ok = max(np.max(np.abs(out_i[:])), np.max(np.abs(out_q[:]))) < 2**17
                check(label + " range", width_ok)


if __name__ == "__main__":
    sys.exit(main())
