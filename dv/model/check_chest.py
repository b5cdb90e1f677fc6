#!/usr/bin/env python3
"""Cross-check the double-precision path's bins, channel and noise estimates with NumPy."""
import sys

import numpy as np

import model_lib

N = 1024
BACKOFF = 8


def numpy_bins(model, symbol, start):
    """Bins of one body from the raw codes, for a channel without SCO."""
    b = model.pvl_model_frame_b(0)
    guard = model_lib.codes(model, b - 1152 - 64 - 512, 512).astype(float) / 3000.0
    background = guard.mean()
    window = int(np.floor(start + 0.5)) - BACKOFF
    x = model_lib.codes(model, window, N).astype(float) / 3000.0 - background
    delta = start - window
    k = np.arange(512)
    return np.fft.fft(x)[:512] * np.exp(2j * np.pi * k * delta / N)


def model_chest(model):
    h_re, h_im, noise = model_lib.doubles(512), model_lib.doubles(512), model_lib.doubles(512)
    if model.pvl_model_rx_chest(0, model_lib.pointer(h_re), model_lib.pointer(h_im),
                                model_lib.pointer(noise)):
        raise RuntimeError("double path did not run")
    return h_re + 1j * h_im, noise


def model_bins(model, symbol):
    re, im = model_lib.doubles(512), model_lib.doubles(512)
    model.pvl_model_rx_bins(0, symbol, model_lib.pointer(re), model_lib.pointer(im))
    return re + 1j * im


def smooth(values, mask, half):
    out = np.zeros_like(values)
    for k in np.flatnonzero(mask):
        lo, hi = max(0, k - half), min(511, k + half)
        out[k] = values[lo:hi + 1][mask[lo:hi + 1]].mean()
    return out


def smooth_channel(h, mask, half):
    """Remove the common slope, average adjacent active bins and restore the slope."""
    active = np.flatnonzero(mask)
    lag = sum(h[k] * np.conj(h[k - 32]) for k in active if k >= 33 and mask[k - 32])
    slope = np.angle(lag) / 32.0
    flat = h[active] * np.exp(-1j * slope * active)
    out = np.zeros_like(h)
    for i, k in enumerate(active):
        lo, hi = max(0, i - half), min(len(active) - 1, i + half)
        out[k] = flat[lo:hi + 1].mean() * np.exp(1j * slope * k)
    return out


def run():
    model = model_lib.load()
    checks = model_lib.Checks("channel estimates against NumPy")
    k = np.arange(512)

    for aco in (0, 1):
        tag = "ACO" if aco else "DCO"
        mask = (k >= 1) & ((k % 2 == 1) | (not aco))
        model_lib.scenario(model, "flat", snr=30.0, frames=((2, 0, 3),), aco=aco, seed=4)
        delay = model.pvl_model_channel_delay()
        starts = [model.pvl_model_symbol_start(0, s) - delay for s in range(4)]
        y1, y2 = numpy_bins(model, 0, starts[0]), numpy_bins(model, 1, starts[1])
        error = max(np.max(np.abs(model_bins(model, s)[1:] - numpy_bins(model, s, starts[s])[1:]))
                    for s in range(4)) / np.max(np.abs(y1))
        checks.check(f"{tag}: bins of the raw codes", error < 1e-9, f"relative error {error:.1e}")

        train = model_lib.spectrum(model, 0, 0)
        h_np = smooth_channel(np.where(mask, 0.5 * (y1 + y2) * train, 0), mask, 2)
        noise_np = smooth(np.where(mask, 0.5 * np.abs(y1 - y2) ** 2, 0), mask, 2 * (1 + aco))
        h, noise = model_chest(model)
        checks.check(f"{tag}: smoothed LS estimate", np.max(np.abs(h - h_np)) < 1e-9 * np.max(np.abs(h_np)))
        checks.check(f"{tag}: smoothed noise", np.max(np.abs(noise - noise_np)) < 1e-9 * np.max(noise_np))

        # The estimate against the channel that the model applied
        scale = model.pvl_model_tx_scale(0, 0) * N * (0.5 if aco else 1.0)
        gain = np.abs(h[mask]).mean() / scale
        expected_noise = N * model.pvl_model_noise_var()
        ratio = noise[mask].mean() / expected_noise
        checks.check(f"{tag}: flat gain", abs(gain - 1) < 0.02, f"{gain:.4f}")
        if not aco:
            checks.check(f"{tag}: noise estimate", abs(ratio - 1) < 0.15, f"ratio {ratio:.3f}")
        else:
            checks.check(f"{tag}: noise estimate above the additive noise (clipping)",
                         ratio > 0.9, f"ratio {ratio:.3f}")

    # LED low-pass response
    model_lib.scenario(model, "led_corner_fs8", snr=40.0, frames=((2, 0, 3),), seed=5)
    h, _ = model_chest(model)
    alpha = 1 - np.exp(-2 * np.pi * 0.125)
    omega = 2 * np.pi * k / N
    response = alpha / (1 - (1 - alpha) * np.exp(-1j * omega))
    scale = model.pvl_model_tx_scale(0, 0) * N
    error = np.sqrt(np.mean(np.abs(h[1:] / scale - response[1:]) ** 2))
    checks.check("one-pole LED at fs/8 against its response", error < 0.03, f"RMS error {error:.4f}")

    # Exact resampling of a +/-100 ppm window
    for ppm in (100.0, -100.0):
        model_lib.scenario(model, "flat", snr=40.0, frames=((2, 0, 3),), seed=6, sco=ppm)
        h, _ = model_chest(model)
        scale = model.pvl_model_tx_scale(0, 0) * N
        error = np.sqrt(np.mean(np.abs(h[1:] / scale - 1) ** 2))
        checks.check(f"flat channel at {ppm:+.0f} ppm", error < 0.03, f"RMS error {error:.4f}")

    # Double-path EVM at 30 dB with and without SCO
    evm = {}
    for name, ppm in (("flat", None), ("sco_plus100ppm", None), ("sco_minus100ppm", None)):
        model_lib.scenario(model, name, snr=30.0, frames=((6, 0, 20),), seed=7, sco=ppm)
        evm[name] = model.pvl_model_rx_evm_db(0)
        checks.check(f"{name} EVM at 30 dB", -30.5 < evm[name] < -28.5, f"{evm[name]:.2f} dB")

    # Known against detected timing, with the bit-exact detection and fine offset
    for channel in ("flat", "led_corner_fs8"):
        model.pvl_model_reset()
        model.pvl_model_set_channel(channel.encode())
        model.pvl_model_set_snr(30.0)
        model.pvl_model_set_seed(8)
        model.pvl_model_set_frames(2)
        for frame in range(2):
            model.pvl_model_set_frame(frame, 6, 0, 10, 4352)
        length = model.pvl_model_build()
        model.pvl_model_gain_apply(8, 0)
        model.pvl_model_set_register(0x144, 0)
        model.pvl_model_advance(length)
        known = model.pvl_model_rx_evm_db(1)
        model.pvl_model_set_rx_timing(1)
        detected = model.pvl_model_rx_evm_db(1)
        model.pvl_model_set_rx_timing(0)
        checks.check(f"{channel}: EVM from detected timing within 0.5 dB of known timing",
                     abs(detected - known) < 0.5, f"{detected:.2f} against {known:.2f} dB")
    return checks


if __name__ == "__main__":
    result = run()
    print(f"{result.passed} passed, {result.failed} failed")
    sys.exit(1 if result.failed else 0)
