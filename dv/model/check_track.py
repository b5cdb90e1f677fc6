#!/usr/bin/env python3
"""Check the model's pilot trackers: their tables against the specification, and the error terms by simulation."""
import os
import re
import sys

import ctypes

import numpy as np

import model_lib

TABLES = ("WG", "WO", "WR", "TG", "TO", "SG", "SO")
SPEC = os.path.join(model_lib.ROOT, "doc", "datapath", "equalizer.rst")
PILOTS = 14


def spec_table():
    """Rows j, WG to SO of the weight table in the section Pilot tracking."""
    with open(SPEC) as handle:
        text = handle.read()
    start = text.find("Pilot tracking\n~~~~")
    if start < 0:
        return None
    rows = re.findall(r"^(\d+)((?:\s+\d+){7})\s*$", text[start:], re.M)
    table = {}
    for row in rows:
        table.setdefault(int(row[0]), [int(word) for word in row[1].split()])
    return table


def simulate(weights, depth, random, fixed, symbols, draws, ks, rng):
    """Mean error power at subcarriers ks of the tracked gain and slope, per DATA symbol."""
    wg, wo, wr = weights
    m = np.arange(PILOTS)
    pilot_k = 17 + 32 * m
    last = min(max(depth, 8), 32) - 1
    power = np.zeros((symbols, len(ks)))

    # Pilots with unit H and value, each with its own error variance
    fixed_error = (rng.standard_normal((draws, PILOTS)) + 1j * rng.standard_normal((draws, PILOTS))) \
        * np.sqrt(fixed / 2)
    gain = np.zeros(draws, complex)
    offset = np.zeros(draws)
    rate = np.zeros(draws)
    for n in range(symbols):
        noise = (rng.standard_normal((draws, PILOTS)) + 1j * rng.standard_normal((draws, PILOTS))) \
            * np.sqrt(random / 2)
        z = 1 + fixed_error + noise
        lag = np.sum(z[:, 8:14] * np.conj(z[:, 0:6]), axis=1)
        slope = np.angle(lag) / 256
        raw_gain = np.sum(z * np.exp(-1j * np.outer(slope, pilot_k)), axis=1) / PILOTS
        j = 0 if n == 0 or depth == 0 else min(n, last)
        move = np.zeros(draws)
        if j == 0:
            offset, rate = slope, np.zeros(draws)
        else:
            if j == last:
                move = rate
            predicted = offset + rate
            innovation = slope - predicted
            offset = predicted + wo[j] / 32768 * innovation
            rate = rate + wr[j] / 32768 * innovation
        centred = raw_gain * np.exp(1j * 225 * slope)
        gain = gain * np.exp(1j * 225 * move)
        gain = gain + wg[j] / 32768 * (centred - gain)
        applied = gain[:, None] * np.exp(1j * np.outer(offset, ks - 225))
        power[n] = np.mean(np.abs(applied - 1) ** 2, axis=0)
    return power


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def track_frame(model, weights, depth, raw):
    """The tracker's integer steps of the specification on (gain re, gain im, slope, bulk) per symbol."""
    wg, wo, wr = weights
    last = min(max(depth, 8), 32) - 1
    g_re = g_im = offset = rate = last_bulk = 0
    out = []
    for n, (z_re, z_im, z_s, bulk) in enumerate(raw):
        j = 0 if n == 0 or depth == 0 else min(n, last)
        p = 256 * z_s
        move = p if j == 0 else offset
        if j == 0:
            offset, rate = 256 * z_s, 0
        else:
            step = ((bulk - last_bulk + 8192) & 16383) - 8192
            p = sat(offset + rate - 256 * step, 24)
            if j == last:
                move = p
            ds = sat(256 * z_s - p, 24)
            offset = p + rnd(wo[j] * ds, 15)
            rate = sat(rate + rnd(wr[j] * ds, 15), 24)
        last_bulk = bulk
        angle_raw = rnd(-225 * 256 * z_s, 16) & 0xFFFF
        angle_out = rnd(-225 * offset, 16) & 0xFFFF
        sine, cosine = ctypes.c_int(), ctypes.c_int()
        angle_predict = rnd(-225 * move, 16) & 0xFFFF
        model.pvl_model_fixed_sincos((angle_predict - angle_out) & 0xFFFF, ctypes.byref(sine), ctypes.byref(cosine))
        k_re, k_im = rnd((32768 - wg[j]) * cosine.value, 15), rnd((32768 - wg[j]) * sine.value, 15)
        model.pvl_model_fixed_sincos((angle_raw - angle_out) & 0xFFFF, ctypes.byref(sine), ctypes.byref(cosine))
        c_re, c_im = rnd(wg[j] * cosine.value, 15), rnd(wg[j] * sine.value, 15)
        a_re, a_im = rnd(g_re * k_re - g_im * k_im, 14), rnd(g_re * k_im + g_im * k_re, 14)
        f_re = 64 * a_re + z_re * c_re - z_im * c_im
        f_im = 64 * a_im + z_re * c_im + z_im * c_re
        g_re, g_im = sat(rnd(f_re, 6), 24), sat(rnd(f_im, 6), 24)
        out.append((sat(rnd(f_re, 14), 16), sat(rnd(f_im, 14), 16), sat(rnd(offset, 8), 16)))
    return out


def check_fixed_frames(model, checks, weights):
    """The bit-exact path's tracked values against the integer steps, with the loop on."""
    for channel, snr, depth, gains in ((b"flat", 30.0, 32, None), (b"sco_plus100ppm", 20.0, 32, None),
                                       (b"sco_minus100ppm", 30.0, 12, None), (b"flat", 20.0, 32, 0x400)):
        model.pvl_model_reset()
        model.pvl_model_set_build(0)
        model.pvl_model_set_channel(channel)
        model.pvl_model_set_snr(snr)
        model.pvl_model_set_seed(3)
        model.pvl_model_set_frames(1)
        model.pvl_model_set_frame(0, 2, 0, 104, 8704)
        model.pvl_model_set_register(0x144, 2 | depth << 8)
        if gains is not None:
            model.pvl_model_set_register(0x12C, gains)
        length = model.pvl_model_build()
        model.pvl_model_gain_apply(8, 0)
        model.pvl_model_advance(length)
        values = [ctypes.c_int() for _ in range(7)]
        raw, tracked = [], []
        for n in range(104):
            if model.pvl_model_fixed_pilots(0, n, *[ctypes.byref(v) for v in values[:6]]) or \
                    model.pvl_model_fixed_bulk(0, n, ctypes.byref(values[6])):
                break
            v = [x.value for x in values]
            raw.append((v[0], v[1], v[2], v[6]))
            tracked.append((v[3], v[4], v[5]))
        expected = track_frame(model, weights, depth, raw)
        moved = sum(1 for n in range(1, len(raw)) if raw[n][3] != raw[n - 1][3])
        differ = sum(1 for a, b in zip(expected, tracked) if a != b)
        checks.check(f"{channel.decode()} {snr:.0f} dB, TRACK_DEPTH {depth}"
                     f"{', KI 0' if gains is not None else ''}: tracked values of {len(tracked)} "
                     f"symbols ({moved} bulk steps) against the integer steps",
                     len(tracked) == 104 and differ == 0, f"{differ} differ")


def receiver_difference(model, channel, symbols, depth, seed):
    """EVM of the double-precision receiver with the tracked pilot values, less the data-aided reference."""
    model.pvl_model_reset()
    model.pvl_model_set_build(0)
    model.pvl_model_set_seed(seed)
    model.pvl_model_set_channel(channel)
    model.pvl_model_set_snr(30.0)
    model.pvl_model_set_drive(0.20, 0.20)
    model.pvl_model_set_frames(1)
    model.pvl_model_set_frame(0, 4, 0, symbols, 8704)
    length = model.pvl_model_build()
    levels, bias = ctypes.c_int(), ctypes.c_int()
    model.pvl_model_clip_levels(ctypes.byref(levels), ctypes.byref(bias))
    model.pvl_model_gain_apply(8, 0)
    model.pvl_model_set_register(0x134, levels.value)
    model.pvl_model_set_register(0x138, bias.value)
    model.pvl_model_set_register(0x144, 3 | depth << 8)
    model.pvl_model_set_register(0x008, 5)
    model.pvl_model_advance(length)
    if length < 0 or model.pvl_model_rx_frame(0):
        return None
    return model.pvl_model_rx_evm_pilot_db(0) - model.pvl_model_rx_evm_db(0)


def check_receiver(model, checks):
    """The tracked values against the raw ones in the model's receiver, eight seeds per frame length."""
    for channel in (b"flat", b"sco_plus100ppm"):
        for symbols in (8, 32, 100):
            result = {}
            for depth in (0, 32):
                result[depth] = [receiver_difference(model, channel, symbols, depth, seed) for seed in range(1, 9)]
            complete = all(value is not None for values in result.values() for value in values)
            mean = {depth: np.mean(values) if complete else 0.0 for depth, values in result.items()}
            worst = max(result[32]) if complete else 0.0
            checks.check(f"{channel.decode()} 30 dB, drive sigma 0.20, {symbols:3d}-symbol frames: tracked values "
                         f"{mean[32]:+.2f} dB against the reference receiver (worst {worst:+.2f} dB), "
                         f"raw values {mean[0]:+.2f} dB", complete and mean[32] <= mean[0],
                         "eight seeds each")


def run():
    model = model_lib.load()
    checks = model_lib.Checks("pilot trackers")
    table = spec_table()
    checks.check("weight table found in the specification", table is not None and len(table) == 32,
                 SPEC)
    if table:
        for j in range(32):
            mine = [model.pvl_model_track_table(t, j) for t in range(len(TABLES))]
            checks.check(f"table entry {j:2d}: {' '.join(str(v) for v in mine)}",
                         mine == table.get(j), f"specification {table.get(j)}")

    weights = [[model.pvl_model_track_table(t, j) for j in range(32)] for t in range(3)]
    check_fixed_frames(model, checks, weights)
    check_receiver(model, checks)

    # Simulate the trackers at 30 dB on a flat channel and at 45 dB and +100 ppm
    rng = np.random.default_rng(5)
    ks = np.array([1, 225, 400, 511])
    for snr, ppm in ((30.0, 0.0), (45.0, 100.0)):
        model.pvl_model_reset()
        model.pvl_model_set_build(0)
        model.pvl_model_set_snr(snr)
        model.pvl_model_set_sco(ppm)
        random = model_lib.doubles(16)
        fixed = model_lib.doubles(16)
        model.pvl_model_rx_track_inputs(model_lib.pointer(random), model_lib.pointer(fixed))
        symbols = 96
        draws = 20000
        power = simulate(weights, 32, random[:PILOTS], fixed[:PILOTS], symbols, draws, ks, rng)
        for n in (0, 1, 2, 5, 10, 31, 40, 63, 64, 95):
            for i, k in enumerate(ks):
                stated = model.pvl_model_rx_track_term(n, int(k))
                # 20000 draws of a nearly Gaussian error leave about 1% of spread; the small-error
                # expansion of the angle adds a little at 30 dB
                ratio = 10 * np.log10(power[n, i] / stated)
                checks.check(f"{snr:.0f} dB {ppm:+.0f} ppm DATA {n:2d} k {k:3d}: term {10 * np.log10(stated):.2f} dB",
                             abs(ratio) <= 0.25, f"simulated {10 * np.log10(power[n, i]):.2f} dB")
    return checks


if __name__ == "__main__":
    result = run()
    print(f"{result.passed} passed, {result.failed} failed")
    sys.exit(1 if result.failed else 0)
