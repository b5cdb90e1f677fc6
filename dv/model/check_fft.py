#!/usr/bin/env python3
"""Cross-check the model's FFT against NumPy."""
import sys

import numpy as np

import model_lib


def run():
    model = model_lib.load()
    checks = model_lib.Checks("FFT against numpy.fft")
    rng = np.random.default_rng(5)
    for n in (8, 64, 512, 1024):
        for inverse in (0, 1):
            x = rng.standard_normal(n) + 1j * rng.standard_normal(n)
            re, im = np.ascontiguousarray(x.real), np.ascontiguousarray(x.imag)
            out_re, out_im = model_lib.doubles(n), model_lib.doubles(n)
            model.pvl_model_fft(n, model_lib.pointer(re), model_lib.pointer(im),
                                model_lib.pointer(out_re), model_lib.pointer(out_im), inverse)
            expected = np.fft.ifft(x) * n if inverse else np.fft.fft(x)
            error = np.max(np.abs(out_re + 1j * out_im - expected)) / np.max(np.abs(expected))
            name = f"{'inverse' if inverse else 'forward'} n={n}"
            checks.check(name, error < 1e-12, f"relative error {error:.1e}")

    # A real input gives a Hermitian output
    x = rng.standard_normal(1024)
    out_re, out_im = model_lib.doubles(1024), model_lib.doubles(1024)
    model.pvl_model_fft(1024, model_lib.pointer(x), None, model_lib.pointer(out_re),
                        model_lib.pointer(out_im), 0)
    spectrum = out_re + 1j * out_im
    error = np.max(np.abs(spectrum[1:] - np.conj(spectrum[:0:-1])))
    checks.check("real input is Hermitian", error < 1e-9, f"error {error:.1e}")
    return checks


if __name__ == "__main__":
    result = run()
    print(f"{result.passed} passed, {result.failed} failed")
    sys.exit(1 if result.failed else 0)
