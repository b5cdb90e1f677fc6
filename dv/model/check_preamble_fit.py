#!/usr/bin/env python3
"""Project the frame-start share with and without the short preamble in the joint fit."""
import argparse
import ctypes
import math
import random
import sys

import model_lib

CHANNELS = ["flat", "led_corner_fs8", "led_corner_fs4", "ambient_flicker", "sco_plus100ppm",
            "sco_minus100ppm"]
LENGTHS = [1, 3, 1, 8, 1, 20]
GUARD = 4352
SNR_DB = 15.0
LIMIT = 1.0 / 64.0
FIRST_OFFSET = 1152

# Registers as the top-level testbench programs them
REG_CTRL = 0x008
REG_ADC_OFFSET = 0x100
REG_GAIN_TIMING = 0x104
REG_AGC_CTRL = 0x108
REG_LUT_BIAS = 0x120
REG_CHEST_CTRL = 0x130
REG_EQ_CTRL = 0x144


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >= 1 << (bits - 1) else value


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat(value, bits):
    limit = (1 << (bits - 1)) - 1
    return max(-limit - 1, min(limit, value))


def integer_fit(y, backoff, weight, loop_rate, hdr_ok=True):
    """Integer steps of the four-symbol fit from the angles y_0 to y_3, as the specification gives them."""
    t_1 = wrap(-y[1] - 16384 * backoff, 19)
    d_0 = wrap(y[1] - y[0], 19)
    d_2 = wrap(y[1] - y[2], 19)
    d_3 = wrap(y[1] - y[3], 19) if hdr_ok else wrap(3 * d_2, 19)
    u = -29 * d_0 + 17 * d_2 + 18 * d_3
    fit_rate = sat(rnd(39476 * u, 16), 22)
    rate = fit_rate + rnd(weight * (loop_rate - fit_rate), 15)
    centroid = 32 * t_1 + rnd(364722 * (7 * d_0 + 7 * d_2 + 2 * d_3), 18)
    referral = (rate * (997031 - 512 * backoff)) >> 20
    return rnd(wrap(centroid - referral, 24), 13)


def double_fit(delays, backoff, weight, loop_rate):
    """Weighted least-squares line through the four window-centre delays, carried to the first sample."""
    centres = [575.5 - backoff + 1088.0 * i for i in (0, 1, 2, 4)]
    weights = [7.0, 7.0, 7.0, 2.0]
    total = sum(weights)
    mean_x = sum(w * x for w, x in zip(weights, centres)) / total
    mean_y = sum(w * d for w, d in zip(weights, delays)) / total
    sxx = sum(w * (x - mean_x) ** 2 for w, x in zip(weights, centres))
    sxy = sum(w * (x - mean_x) * (d - mean_y) for w, x, d in zip(weights, centres, delays))
    rate = sxy / sxx + weight / 32768.0 * (loop_rate - sxy / sxx)
    return mean_y - rate * mean_x


def check_integer_fit(rng):
    """Hold the integer steps within 0.6/64 sample of the double-precision fit of the same angles."""
    worst = 0.0
    trials = 20000
    for trial in range(trials):
        backoff = rng.randrange(64)
        delay = rng.uniform(-3.4, 3.4)
        rate = rng.uniform(-290e-6, 290e-6) if trial % 11 == 0 else rng.uniform(-120e-6, 120e-6)
        weight = (0, 32768, rng.randrange(32769))[trial % 3]
        loop_rate = rate + rng.gauss(0.0, 5e-6)
        centres = [575.5 - backoff + 1088.0 * i for i in (0, 1, 2, 4)]
        delays = [delay + rate * x + rng.gauss(0.0, 0.02) for x in centres]
        angles = [8 * round(-2048.0 * (d + backoff)) for d in delays]
        loop_q = sat(round(loop_rate * 2 ** 30), 22)
        fine = integer_fit(angles, backoff, weight, loop_q)
        exact = double_fit([-a / 16384.0 - backoff for a in angles], backoff, weight, loop_q / 2 ** 30)
        fit_rate = (-29 * (angles[1] - angles[0]) + 17 * (angles[1] - angles[2]) +
                    18 * (angles[1] - angles[3])) * 2 ** 16 / 108800.0
        if abs(fit_rate) >= 2 ** 21 - 64:
            continue
        worst = max(worst, abs(fine / 64.0 - exact))
    print(f"integer fit against the double-precision fit over {trials} angle sets: worst "
          f"{64 * worst:.3f}/64 sample (limit 0.6/64)", flush=True)
    return worst <= 0.6 / 64.0


def prototypes(model):
    model.pvl_model_set_frame_jitter.argtypes = [ctypes.c_int]
    model.pvl_model_set_preamble_fit.argtypes = [ctypes.c_int]
    model.pvl_model_set_register.argtypes = [ctypes.c_int, ctypes.c_int]
    model.pvl_model_frame_gain.argtypes = [ctypes.c_int]
    model.pvl_model_gain_delay.restype = ctypes.c_int
    model.pvl_model_sco_ppm.restype = ctypes.c_double
    model.pvl_model_true_first.restype = ctypes.c_double
    model.pvl_model_true_first.argtypes = [ctypes.c_int]
    model.pvl_model_fixed_fine_fit.argtypes = [ctypes.c_int, model_lib.c_double_p]
    model.pvl_model_fixed_fine.argtypes = [ctypes.c_int, model_lib.c_int_p]
    model.pvl_model_fine_rms.restype = ctypes.c_double
    model.pvl_model_fine_rms.argtypes = [ctypes.c_int, model_lib.c_double_p]
    model.pvl_model_fixed_frame.argtypes = [ctypes.c_int, model_lib.c_int64_p] + [model_lib.c_int_p] * 3


def run_stream(model, aco, channel, seed, frames, preamble_fit):
    """Build one stream, run the bit-exact chain and return per-frame stamp records."""
    model.pvl_model_reset()
    model.pvl_model_set_build(aco)
    model.pvl_model_set_seed(seed)
    model.pvl_model_set_frame_jitter(1)
    model.pvl_model_set_preamble_fit(preamble_fit)
    for f in range(frames):
        model.pvl_model_set_frame(f, 2, 0, LENGTHS[f % len(LENGTHS)], GUARD)
    if model.pvl_model_set_channel(channel.encode()):
        raise RuntimeError(model.pvl_model_error().decode())
    model.pvl_model_set_snr(SNR_DB)
    model.pvl_model_set_frames(frames)
    length = model.pvl_model_build()
    if length < 0:
        raise RuntimeError(model.pvl_model_error().decode())
    gain = model.pvl_model_frame_gain(0)
    model.pvl_model_set_register(REG_GAIN_TIMING, (32 << 8) | model.pvl_model_gain_delay())
    model.pvl_model_set_register(REG_AGC_CTRL, gain << 8)
    model.pvl_model_set_register(REG_ADC_OFFSET, 0x800)
    model.pvl_model_set_register(REG_LUT_BIAS, 0 if aco else 0x8000)
    # Set SCO_EN on every channel, as top_time_target does
    model.pvl_model_set_register(REG_EQ_CTRL, 2)
    model.pvl_model_set_register(REG_CHEST_CTRL, 0x102)
    model.pvl_model_set_register(REG_CTRL, 5)
    model.pvl_model_gain_apply(gain, 0)
    model.pvl_model_advance(length)
    records = []
    for f in range(frames):
        boundary = ctypes.c_int64()
        values = [ctypes.c_int() for _ in range(3)]
        if model.pvl_model_fixed_frame(f, ctypes.byref(boundary), *[ctypes.byref(v) for v in values]):
            records.append(None)
            continue
        fine = ctypes.c_int()
        fit = ctypes.c_double()
        train = ctypes.c_double()
        if model.pvl_model_fixed_fine(f, ctypes.byref(fine)) or \
                model.pvl_model_fixed_fine_fit(f, ctypes.byref(fit)):
            records.append(None)
            continue
        truth = model.pvl_model_true_first(f)
        first = boundary.value - FIRST_OFFSET
        predicted = model.pvl_model_fine_rms(f, ctypes.byref(train))
        if predicted < 0.0:
            records.append(None)
            continue
        records.append({
            "stamp": first + fine.value / 64.0 - truth,
            "fit": first + fit.value / 64.0 - truth,
            "predicted": predicted,
            "train": train.value,
            "nsym": LENGTHS[f % len(LENGTHS)],
        })
    return records


def summary(records):
    kept = [r for r in records if r is not None]
    count = len(kept)
    inside = sum(abs(r["stamp"]) <= LIMIT + 1e-9 for r in kept)
    unrounded = sum(abs(r["fit"]) <= LIMIT + 1e-9 for r in kept)
    one = [r for r in kept if r["nsym"] == 1]
    one_inside = sum(abs(r["stamp"]) <= LIMIT + 1e-9 for r in one)
    fit_rms = math.sqrt(sum(r["fit"] ** 2 for r in kept) / count) if count else 0.0
    fit_mean = sum(r["fit"] for r in kept) / count if count else 0.0
    predicted = math.sqrt(sum(r["predicted"] ** 2 for r in kept) / count) if count else 0.0
    train = math.sqrt(sum(r["train"] ** 2 for r in kept) / count) if count else 0.0
    ratios = [r["predicted"] ** 2 / r["train"] ** 2 for r in kept if r["train"] > 0]
    ratio = sum(ratios) / len(ratios) if ratios else 0.0
    return {
        "count": count, "missing": len(records) - count, "inside": inside, "unrounded": unrounded,
        "one": len(one),
        "one_inside": one_inside, "fit_rms": 64 * fit_rms, "fit_mean": 64 * fit_mean,
        "predicted": 64 * predicted, "train": 64 * train, "ratio": ratio,
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--frames", type=int, default=84, help="frames per stream")
    parser.add_argument("--streams", type=int, default=6, help="streams per channel and build")
    parser.add_argument("--seed", type=int, default=51, help="seed of the DCO build, one more for ACO")
    parser.add_argument("--build", choices=["dco", "aco", "both"], default="both")
    arguments = parser.parse_args()
    failed = not check_integer_fit(random.Random(arguments.seed))
    model = model_lib.load()
    prototypes(model)
    builds = {"dco": [0], "aco": [1], "both": [0, 1]}[arguments.build]
    for aco in builds:
        totals = {0: [0, 0, 0], 1: [0, 0, 0]}
        print(f"{'ACO' if aco else 'DCO'} build, {SNR_DB:.0f} dB, {arguments.streams} streams of "
              f"{arguments.frames} frames per channel", flush=True)
        for channel in CHANNELS:
            line = f"  {channel:16s}"
            for preamble_fit in (0, 1):
                records = []
                for stream in range(arguments.streams):
                    seed = arguments.seed + aco + 1000 * stream + CHANNELS.index(channel)
                    records += run_stream(model, aco, channel, seed, arguments.frames, preamble_fit)
                s = summary(records)
                if s["missing"]:
                    failed = True
                totals[preamble_fit][0] += s["inside"]
                totals[preamble_fit][1] += s["count"]
                totals[preamble_fit][2] += s["unrounded"]
                share = 100.0 * s["inside"] / s["count"] if s["count"] else 0.0
                label = "four symbols" if preamble_fit else "three symbols"
                line += (f" | {label}: {s['inside']}/{s['count']} ({share:5.1f}%), one-symbol "
                         f"{s['one_inside']}/{s['one']}, unrounded {s['unrounded']}, "
                         f"fit RMS {s['fit_rms']:.3f}/64 "
                         f"(mean {s['fit_mean']:+.3f}), predicted {s['predicted']:.3f}/64, "
                         f"{s['ratio']:.2f} times one training symbol's variance")
                if s["missing"]:
                    line += f", {s['missing']} frames without a fit"
            print(line, flush=True)
        for preamble_fit in (0, 1):
            inside, count, unrounded = totals[preamble_fit]
            print(f"  all, {'four' if preamble_fit else 'three'} symbols: {inside}/{count} "
                  f"({100.0 * inside / max(count, 1):.1f}%), fit before rounding {unrounded}/{count} "
                  f"({100.0 * unrounded / max(count, 1):.1f}%)", flush=True)
    if failed:
        print("FAIL: integer fit beyond its limit, or frames without a detection or a fit", flush=True)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
