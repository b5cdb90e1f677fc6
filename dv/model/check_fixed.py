#!/usr/bin/env python3
"""Check the bit-exact path against the error bounds that the datapath specification states."""
import ctypes
import sys

import numpy as np

import check_tx
import model_lib


def check_shared(model, checks):
    shift = ctypes.c_int()
    worst = 0.0
    for value in list(range(1, 4096)) + [int(v) for v in
                                         np.random.default_rng(1).integers(1, 2 ** 24, 20000)]:
        r = model.pvl_model_fixed_recip(value, ctypes.byref(shift))
        xn = value / 2 ** shift.value
        worst = max(worst, abs(r - 2 ** 15 / xn))
    checks.check("reciprocal within 0.75 LSB", worst < 0.75, f"worst {worst:.3f} LSB")

    rng = np.random.default_rng(2)
    worst = 0.0
    vectors = [(int(x), int(y)) for x, y in rng.integers(-32768, 32768, (30000, 2))]
    vectors += [(x, y) for x in range(-40, 41, 3) for y in range(-40, 41, 3) if x or y]
    for x, y in vectors:
        angle = model.pvl_model_fixed_cordic(x, y)
        exact = np.arctan2(y, x) / np.pi * 32768
        error = (angle - exact + 32768) % 65536 - 32768
        worst = max(worst, abs(error))
    checks.check("CORDIC angle within 0.95 LSB", worst < 0.95, f"worst {worst:.3f} LSB")
    checks.check("CORDIC angle of (0, 0)", model.pvl_model_fixed_cordic(0, 0) == 18183)

    sine, cosine = ctypes.c_int(), ctypes.c_int()
    worst = 0.0
    for angle in range(65536):
        model.pvl_model_fixed_sincos(angle, ctypes.byref(sine), ctypes.byref(cosine))
        worst = max(worst, abs(sine.value - 16384 * np.sin(2 * np.pi * angle / 65536)),
                    abs(cosine.value - 16384 * np.cos(2 * np.pi * angle / 65536)))
    checks.check("sine table within 0.67 LSB", worst < 0.67, f"worst {worst:.3f} LSB")
    model.pvl_model_fixed_sincos(0, ctypes.byref(sine), ctypes.byref(cosine))
    ok = (sine.value, cosine.value) == (0, 16384)
    model.pvl_model_fixed_sincos(16384, ctypes.byref(sine), ctypes.byref(cosine))
    checks.check("sine table at 0 and a quarter turn", ok and (sine.value, cosine.value) == (16384, 0))


def check_fft(model, checks):
    rng = np.random.default_rng(3)
    worst = rms = 0.0
    for trial in range(40):
        x = np.clip(np.round(rng.standard_normal(1024) * 3000), -32768, 32767).astype(np.int32)
        re = np.zeros(512, np.int32)
        im = np.zeros(512, np.int32)
        model.pvl_model_fft_fixed(model_lib.pointer(x), model_lib.pointer(re), model_lib.pointer(im))
        exact = np.fft.fft(x.astype(float))[:512] / 32
        error = np.concatenate([(re - exact.real)[1:], (im - exact.imag)[1:]])
        worst = max(worst, np.max(np.abs(error)))
        rms = max(rms, np.sqrt(np.mean(error ** 2)))
    checks.check("fixed-point FFT against numpy.fft / 32", worst <= 5 and rms <= 1,
                 f"worst {worst:.2f} LSB, RMS {rms:.3f} LSB")


def snr_value(word):
    """Value of the unsigned SNR float: (1 + FRAC / 2^11) 2^(EXP - 8), zero when EXP is zero."""
    exp, frac = (word >> 11) & 31, word & 2047
    return 0.0 if exp == 0 else (1 + frac / 2048) * 2.0 ** (exp - 8)


def check_equalizer(model, checks):
    """Hold the equalizer to the error bounds of its specification at unity gain and slope."""
    rng = np.random.default_rng(4)
    eq_re, eq_im = ctypes.c_int(), ctypes.c_int()
    eq_ok = snr_ok = True
    worst_eq = worst_snr = 0.0
    for _ in range(20000):
        k = int(rng.integers(1, 512))
        h = complex(*(rng.integers(-32768, 32768, 2) >> int(rng.integers(0, 12))))
        if h == 0:
            continue
        y = complex(*rng.integers(-4000, 4000, 2))
        noise = int(rng.integers(1, 65536))
        snr = model.pvl_model_fixed_equalize(k, int(y.real), int(y.imag), int(h.real),
                                             int(h.imag), noise, 16384, 0, 0,
                                             ctypes.byref(eq_re), ctypes.byref(eq_im))
        heff = h
        exact = y / heff * 4096
        got = complex(eq_re.value, eq_im.value)
        if abs(exact.real) > 32000 or abs(exact.imag) > 32000:
            continue
        bound = 1 + abs(got) * (0.75 / abs(heff) + 2 ** -12)
        error = max(abs(got.real - exact.real), abs(got.imag - exact.imag))
        worst_eq = max(worst_eq, error / bound)
        eq_ok &= error < bound
        exact_snr = abs(heff) ** 2 / (16 * noise)
        if 2 ** -5 <= exact_snr <= 2 ** 23:
            bound = exact_snr * (2 ** -10 + 2.4 / abs(heff))
            worst_snr = max(worst_snr, abs(snr_value(snr) - exact_snr) / bound)
            snr_ok &= abs(snr_value(snr) - exact_snr) < bound
    checks.check("equalizer output within its stated bound", eq_ok,
                 f"worst {worst_eq:.2f} of the bound")
    checks.check("equalizer SNR within its stated bound", snr_ok,
                 f"worst {worst_snr:.2f} of the bound")


def measured_delay_bias(corner, aco):
    """Blended minus lag-32 delay of a one-pole LED, as the fine offset measures it."""
    if corner <= 0:
        return 0.0
    alpha = 1 - np.exp(-2 * np.pi * corner)
    k = np.arange(512)
    response = alpha / (1 - (1 - alpha) * np.exp(-2j * np.pi * k / 1024))
    active = (k >= 1) & ((k % 2 == 1) | (not aco))

    def lag_delay(lag):
        pairs = [i for i in range(lag + 1, 512) if active[i] and active[i - lag]]
        total = sum(response[i] * np.conj(response[i - lag]) for i in pairs)
        return -1024 / (2 * np.pi * lag) * np.angle(total)

    return 7 / 8 * lag_delay(256) + 1 / 8 * lag_delay(32) - lag_delay(32)


def check_chain(model, checks):
    for aco in (0, 1):
        for channel, snr, mod, table in (("flat", 40.0, 2, 0), ("flat", 45.0, 10, 0),
                                         ("flat", 40.0, 0, 2), ("led_corner_fs8", 40.0, 4, 0)):
            model.pvl_model_reset()
            model.pvl_model_set_channel(channel.encode())
            model.pvl_model_set_build(aco)
            model.pvl_model_set_snr(snr)
            model.pvl_model_set_seed(5)
            model.pvl_model_set_frames(2)
            for frame in range(2):
                model.pvl_model_set_frame(frame, mod, table, 3, 4352)
            length = model.pvl_model_build()
            model.pvl_model_gain_apply(8, 0)
            model.pvl_model_set_register(0x144, 0)
            model.pvl_model_set_register(0x100, 0x800)
            model.pvl_model_advance(length)
            exact = errors = total = 0
            fine_ok = True
            beats = 0
            for frame in range(2):
                beat_list = check_tx.beat_list(model, frame)[1:]
                beats += len(beat_list)
                for data, keep, _, _, tx_bits, is_exact in beat_list:
                    exact += is_exact
                    for lane in range(bin(keep).count("1")):
                        llr = (data >> (8 * lane)) & 0xFF
                        llr = llr - 256 if llr > 127 else llr
                        errors += (llr <= 0) != ((tx_bits >> lane) & 1)
                        total += 1
                fine = ctypes.c_int()
                found = model_lib.fixed_frame(model, frame)
                if model.pvl_model_fixed_fine(frame, ctypes.byref(fine)) or found is None:
                    fine_ok = False
                    continue
                # The fine offset weights the group delay of a dispersive channel its own way
                corner = 0.125 if channel == "led_corner_fs8" else 0.0
                start = model.pvl_model_true_start(frame) + measured_delay_bias(corner, aco)
                tolerance = 1.5 / 64 if channel == "flat" else 4 / 64
                fine_ok &= abs(found[0] + fine.value / 64 - start) <= tolerance
            tag = f"{'ACO' if aco else 'DCO'} {channel} {snr:.0f} dB MOD {mod} table {table}"
            checks.check(f"{tag}: chain covers every beat", exact == beats, f"{exact}/{beats}")
            checks.check(f"{tag}: LLR signs match the sent bits", errors == 0,
                         f"{errors} errors in {total}")
            checks.check(f"{tag}: fine offset near the true start", fine_ok)


def check_pilot_estimate(model, checks):
    """The bit-exact equalizer against the double-precision receiver with the same pilot estimate."""
    for aco, sigma, depth in ((0, 0.20, 0), (1, 0.45, 0), (0, 0.20, 32), (1, 0.45, 32)):
        model.pvl_model_reset()
        model.pvl_model_set_channel(b"flat")
        model.pvl_model_set_build(aco)
        model.pvl_model_set_snr(30.0)
        model.pvl_model_set_seed(7)
        model.pvl_model_set_drive(sigma, sigma)
        model.pvl_model_set_frames(2)
        for frame in range(2):
            model.pvl_model_set_frame(frame, 4, 0, 8, 8704)
        length = model.pvl_model_build()
        levels, bias = ctypes.c_int(), ctypes.c_int()
        model.pvl_model_clip_levels(ctypes.byref(levels), ctypes.byref(bias))
        model.pvl_model_gain_apply(8, 0)
        model.pvl_model_set_register(0x134, levels.value)
        model.pvl_model_set_register(0x138, bias.value)
        model.pvl_model_set_register(0x144, 1 | depth << 8)
        model.pvl_model_set_register(0x008, 5)
        model.pvl_model_advance(length)
        k = np.arange(512)
        data = (k >= 1) & ((k % 2 == 1) | (not aco)) & ~((k >= 17) & ((k - 17) % 32 == 0))
        worst = 0.0
        complete = True
        for frame in range(2):
            error = energy = 0.0
            for symbol in range(8):
                x = model_lib.spectrum(model, frame, 3 + symbol)
                for j in np.nonzero(data)[0]:
                    re, im, snr = ctypes.c_int(), ctypes.c_int(), ctypes.c_int()
                    if model.pvl_model_fixed_eq(frame, symbol, int(j), ctypes.byref(re),
                                                ctypes.byref(im), ctypes.byref(snr)):
                        complete = False
                        continue
                    error += abs((re.value + 1j * im.value) / 4096 - x[j]) ** 2
                    energy += abs(x[j]) ** 2
            fixed = 10 * np.log10(error / energy) if energy > 0 else 0.0
            worst = max(worst, abs(fixed - model.pvl_model_rx_evm_pilot_db(frame)))
        # Rounding below -45 dB adds at most 0.1 dB to an EVM of -28 dB or above
        checks.check(f"{'ACO' if aco else 'DCO'} sigma {sigma:.2f} 30 dB, TRACK_DEPTH {depth}: bit-exact EVM "
                     f"against the double-precision receiver with the specified pilot gain and slope",
                     complete and worst <= 0.1, f"worst {worst:.3f} dB")


def run():
    model = model_lib.load()
    checks = model_lib.Checks("bit-exact path against the specification's bounds")
    check_shared(model, checks)
    check_fft(model, checks)
    check_equalizer(model, checks)
    check_chain(model, checks)
    check_pilot_estimate(model, checks)
    return checks


if __name__ == "__main__":
    result = run()
    print(f"{result.passed} passed, {result.failed} failed")
    sys.exit(1 if result.failed else 0)
