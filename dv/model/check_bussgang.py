#!/usr/bin/env python3
"""Cross-check the model's Bussgang factor and clipping-noise variance with SciPy."""
import ctypes
import sys

import numpy as np
from scipy import integrate, stats

import model_lib


def model_terms(model, low, high, mean, sigma):
    alpha, variance = ctypes.c_double(), ctypes.c_double()
    model.pvl_model_bussgang(low, high, mean, sigma, ctypes.byref(alpha), ctypes.byref(variance))
    return alpha.value, variance.value


def scipy_terms(low, high, mean, sigma):
    """Integrate the clipped Gaussian directly."""
    def clip(x):
        return min(max(x, low), high)

    def pdf(x):
        return stats.norm.pdf(x, mean, sigma)

    span = (mean - 12 * sigma, mean + 12 * sigma)
    points = [p for p in (low, high) if span[0] < p < span[1]]
    m1 = integrate.quad(lambda x: clip(x) * pdf(x), *span, points=points, limit=200)[0]
    m2 = integrate.quad(lambda x: clip(x) ** 2 * pdf(x), *span, points=points, limit=200)[0]
    cross = integrate.quad(lambda x: (clip(x) - m1) * (x - mean) * pdf(x), *span,
                           points=points, limit=200)[0]
    alpha = cross / sigma ** 2
    return alpha, m2 - m1 ** 2 - alpha ** 2 * sigma ** 2


def run():
    model = model_lib.load()
    checks = model_lib.Checks("Bussgang terms against scipy.integrate and a Monte Carlo run")
    cases = [
        ("DCO clip at 4 sigma", 0.0, 1.0, 0.5, 0.125),
        ("DCO clip at 2.5 sigma", 0.0, 1.0, 0.5, 0.2),
        ("DCO off-centre bias", 0.0, 1.0, 0.4, 0.2),
        ("DCO hard clip", 0.0, 1.0, 0.5, 0.5),
        ("ACO zero clip only", 0.0, np.inf, 0.0, 0.3),
        ("ACO zero and upper rail", 0.0, 1.0, 0.0, 0.45),
        ("register units", -32768.0, 32767.0, 0.0, 12000.0),
    ]
    rng = np.random.default_rng(11)
    for name, low, high, mean, sigma in cases:
        alpha, variance = model_terms(model, low, high, mean, sigma)
        ref_alpha, ref_variance = scipy_terms(low, high, mean, sigma)
        ok = abs(alpha - ref_alpha) < 1e-7 and abs(variance - ref_variance) < 1e-7 * sigma ** 2
        checks.check(f"{name}: quad", ok,
                     f"alpha {alpha:.6f}/{ref_alpha:.6f} clip var {variance / sigma**2:.3e}/"
                     f"{ref_variance / sigma**2:.3e} sigma^2")

        x = rng.normal(mean, sigma, 2_000_000)
        y = np.clip(x, low, high)
        mc_alpha = np.mean((y - y.mean()) * (x - mean)) / sigma ** 2
        mc_variance = np.var(y - mc_alpha * (x - mean))
        ok = abs(alpha - mc_alpha) < 2e-3 and abs(variance - mc_variance) < 0.02 * sigma ** 2 + 0.05 * variance
        checks.check(f"{name}: Monte Carlo", ok, f"alpha {mc_alpha:.4f} clip var {mc_variance / sigma**2:.3e}")

    alpha, variance = model_terms(model, 0.0, np.inf, 0.0, 1.0)
    checks.check("ACO factor is exactly one half", abs(alpha - 0.5) < 1e-15, f"{alpha!r}")
    return checks


if __name__ == "__main__":
    result = run()
    print(f"{result.passed} passed, {result.failed} failed")
    sys.exit(1 if result.failed else 0)
