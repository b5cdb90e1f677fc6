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

    for aco, sigma in ((0, 0.17), (0, 0.2), (0, 0.25), (1, 0.3), (1, 0.45)):
        check_bins(model, checks, aco, sigma, rng)
    for aco, channel in ((0, "clip_both_rails"), (1, "clip_both_rails"), (0, "flat")):
        check_receiver(model, checks, aco, channel)
    return checks


def snr_terms(model, k):
    terms = [ctypes.c_double() for _ in range(4)]
    snr_db = model.pvl_model_rx_snr_db(k, *[ctypes.byref(t) for t in terms])
    return snr_db, [t.value for t in terms]


def check_bins(model, checks, aco, sigma, rng, symbols=2000):
    """Clip OFDM bodies in NumPy and measure the factor and the noise on the active bins."""
    model.pvl_model_reset()
    model.pvl_model_set_build(aco)
    model.pvl_model_set_drive(sigma, sigma)
    model.pvl_model_set_snr(200.0)
    k = np.arange(1, 512)
    active = (k % 2 == 1) if aco else np.ones(511, dtype=bool)
    ka = k[active]
    scale = sigma / np.sqrt(2.0 * len(ka))
    cross = power = 0.0
    spectra = []
    outputs = []
    for _ in range(symbols):
        x = np.zeros(1024, dtype=complex)
        points = (rng.choice([-3, -1, 1, 3], len(ka)) + 1j * rng.choice([-3, -1, 1, 3], len(ka)))
        x[ka] = points / np.sqrt(10.0)
        x[1024 - ka] = np.conj(x[ka])
        body = np.real(np.fft.ifft(x)) * 1024 * scale
        drive = np.clip(body + (0.0 if aco else 0.5), 0.0, 1.0)
        y = np.fft.fft(drive)[ka] / (1024 * scale)
        spectra.append(x[ka])
        outputs.append(y)
    xs = np.concatenate(spectra)
    ys = np.concatenate(outputs)
    cross = np.vdot(xs, ys).real
    power = np.vdot(xs, xs).real
    alpha = cross / power
    noise = np.mean(np.abs(ys - alpha * xs) ** 2) / (alpha ** 2 * np.mean(np.abs(xs) ** 2))
    clip_rate = 2.0 * stats.norm.sf(0.5 / sigma) if not aco else stats.norm.sf(1.0 / sigma)
    _, terms = snr_terms(model, int(ka[len(ka) // 2]))
    want_alpha = model.pvl_model_data_alpha()
    build = "ACO" if aco else "DCO"
    checks.check(f"{build} sigma {sigma}: factor on the data bins", abs(alpha - want_alpha) < 0.004,
                 f"{alpha:.4f}, model {want_alpha:.4f} ({100 * clip_rate:.2f}% of samples clip)")
    ratio_db = 10 * np.log10(terms[0] / noise)
    checks.check(f"{build} sigma {sigma}: clipping noise per bin", abs(ratio_db) < 0.5,
                 f"{10 * np.log10(noise):.2f} dB, model {10 * np.log10(terms[0]):.2f} dB")


def check_receiver(model, checks, aco, channel):
    """The MMSE error of the model's own receiver must follow its effective SNR."""
    model_lib.scenario(model, channel=channel, snr=30.0, frames=((4, 0, 16),), aco=aco, seed=5)
    predicted = []
    for k in range(1, 512):
        if (aco and k % 2 == 0) or (k - 17) % 32 == 0:
            continue
        snr_db, _ = snr_terms(model, k)
        predicted.append(1.0 / (1.0 + 10 ** (snr_db / 10)))
    expected = 10 * np.log10(np.mean(predicted))
    mmse = model.pvl_model_rx_evm_mmse_db(0)
    zf = model.pvl_model_rx_evm_zf_db(0)
    build = "ACO" if aco else "DCO"
    checks.check(f"{build} {channel}: receiver EVM against the effective SNR",
                 abs(mmse - expected) < 0.5 and mmse <= zf,
                 f"MMSE {mmse:.2f} dB, zero forcing {zf:.2f} dB, from the SNR {expected:.2f} dB")


if __name__ == "__main__":
    result = run()
    print(f"{result.passed} passed, {result.failed} failed")
    sys.exit(1 if result.failed else 0)
