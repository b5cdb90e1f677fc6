#!/usr/bin/env python3
"""Check the model's drift-leakage residual against bodies drifted in the time domain with NumPy."""
import sys

import numpy as np

import model_lib

N = 1024
TAPS = 96


def coefficients():
    t = np.arange(1, TAPS + 1)
    return np.floor(4096 * (np.pi / N) / np.tan(np.pi * t / N) + 0.5) / 4096


def drift_matrix(rate):
    """Bins 1 to 511 of a real body whose delay grows by rate per sample about its centre."""
    n = np.arange(N)
    delay = rate * (n - (N - 1) / 2)
    m = np.arange(1, 512)
    phase = np.exp(2j * np.pi * np.outer(n - delay, m) / N)
    transform = np.exp(-2j * np.pi * np.outer(np.arange(1, 512), n) / N) / N
    return transform @ phase, transform @ np.conj(phase)


def kernel_matrix(taps):
    """The estimator's kernel on sources 1 to 607 for bins 1 to 511."""
    matrix = np.zeros((511, 512 + TAPS))
    for k in range(1, 512):
        for t in range(1, TAPS + 1):
            matrix[k - 1, k + t] += taps[t - 1]
            if k - t >= 1:
                matrix[k - 1, k - t] -= taps[t - 1]
    return matrix


def residual_power(rate, power, taps, draws, rng):
    """Mean power of the corrected bins less the drift-free ones, over sources of random phase."""
    direct, mirrored = drift_matrix(rate)
    kernel = kernel_matrix(taps)
    k = np.arange(1, 512)
    j = np.arange(513, 512 + TAPS)
    total = np.zeros(511)
    for _ in range(draws // 100):
        sources = np.sqrt(power) * np.exp(2j * np.pi * rng.random((100, 511)))
        y = sources @ direct.T + np.conj(sources) @ mirrored.T
        source = np.zeros((100, 512 + TAPS), complex)
        source[:, 1:512] = k * rate * y
        source[:, j] = -np.conj(source[:, N - j])
        error = y + source @ kernel.T - sources
        total += np.sum(np.abs(error) ** 2, axis=0)
    return total / (draws // 100 * 100)


def run():
    model = model_lib.load()
    checks = model_lib.Checks("drift-leakage residual against time-domain bodies")
    taps = coefficients()
    rng = np.random.default_rng(11)
    draws = 800
    for aco in (0, 1):
        for ppm in (100.0, -100.0):
            model.pvl_model_reset()
            model.pvl_model_set_build(aco)
            model.pvl_model_set_sco(ppm)
            k = np.arange(512)
            active = (k >= 1) & ((k % 2 == 1) | (not aco))
            power = np.where(active, 1.0, 1 - 2 / np.pi)[1:]
            residual = np.zeros(512)
            residual[1:] = residual_power(ppm * 1e-6, power, taps, draws, rng)
            stated = np.array([10 ** (model.pvl_model_rx_leak_db(int(j)) / 10) if active[j] else 0
                               for j in range(512)])
            tag = f"{'ACO' if aco else 'DCO'} {ppm:+.0f} ppm"
            for first, last in ((1, 64), (337, 400), (401, 464), (465, 504), (505, 511)):
                block = active & (k >= first) & (k <= last)
                simulated = 10 * np.log10(np.mean(residual[block]))
                model_db = 10 * np.log10(np.mean(stated[block]))
                # 800 draws over a block of 4 or more bins leave about 0.2 dB of spread
                checks.check(f"{tag} k {first} to {last}: residual {model_db:.2f} dB",
                             abs(simulated - model_db) <= 0.5, f"simulated {simulated:.2f} dB")
    return checks


if __name__ == "__main__":
    result = run()
    print(f"{result.passed} passed, {result.failed} failed")
    sys.exit(1 if result.failed else 0)
