#!/usr/bin/env python3
"""Check the model's transmitter and channel against an independent NumPy build of the frame."""
import ctypes
import sys

import numpy as np

import model_lib

PILOTS = [17 + 32 * m for m in range(16)]


def pn(seed, count):
    state, out = seed & 0x1FF, []
    for _ in range(count):
        out.append((state >> 8) & 1)
        state = ((state << 1) & 0x1FE) | (((state >> 8) ^ (state >> 4)) & 1)
    return out


def crc16(value, bits):
    crc = 0xFFFF
    for i in reversed(range(bits)):
        if ((value >> i) & 1) ^ (crc >> 15):
            crc = ((crc << 1) ^ 0x1021) & 0xFFFF
        else:
            crc = (crc << 1) & 0xFFFF
    return crc


def active(k, aco):
    return 1 <= k <= 511 and (k % 2 == 1 or not aco)


def data_carriers(aco):
    return [k for k in range(1, 512) if active(k, aco) and k not in PILOTS]


def gray_level(bits):
    value = int("".join(str(b) for b in bits), 2) if bits else 0
    index = 0
    while value:
        index ^= value
        value >>= 1
    return 2 * index - (1 << len(bits)) + 1


def qam(bits):
    b = len(bits)
    bi, bq = (b + 1) // 2, b // 2
    energy = ((2 ** (2 * bi) - 1) + (2 ** (2 * bq) - 1)) / 3
    point = gray_level(bits[:bi]) + 1j * (gray_level(bits[bi:]) if bq else 0)
    return point / np.sqrt(energy)


def beat_list(model, frame):
    beats = []
    data, keep, user, last, tx_bits, exact = (ctypes.c_int64(), ctypes.c_int(), ctypes.c_int(),
                                             ctypes.c_int(), ctypes.c_int(), ctypes.c_int())
    for i in range(model.pvl_model_llr_beats(frame)):
        model.pvl_model_llr_beat(frame, i, ctypes.byref(data), ctypes.byref(keep),
                                 ctypes.byref(user), ctypes.byref(last), ctypes.byref(tx_bits),
                                 ctypes.byref(exact))
        beats.append((data.value, keep.value, user.value, last.value, tx_bits.value, exact.value))
    return beats


def check_frame(model, checks, frame, aco, mod, table, nsym):
    tag = f"{'ACO' if aco else 'DCO'} MOD {mod} table {table}"
    header = model.pvl_model_frame_header(frame) & (2 ** 64 - 1)
    fields = header >> 16
    ok = (header >> 60 == 1 and (header >> 56) & 15 == mod and (header >> 54) & 3 == table
          and (header >> 43) & 0x7FF == nsym and (header >> 16) & 0x7FF == 0
          and header & 0xFFFF == crc16(fields, 48))
    checks.check(f"{tag}: header fields and CRC", ok, f"{header:016x}")

    # Preamble, training and header spectra
    pre = model_lib.spectrum(model, frame, -1)
    expected = np.zeros(512, complex)
    for m, bit in enumerate(pn(0x1FF, 128)):
        expected[4 * m + 2] = 1 - 2 * bit
    checks.check(f"{tag}: short preamble", np.allclose(pre, expected))

    train = model_lib.spectrum(model, frame, 0)
    expected = np.zeros(512, complex)
    sequence = pn(0x0B5, 511)
    for j, k in enumerate(k for k in range(1, 512) if active(k, aco)):
        expected[k] = 1 - 2 * sequence[j]
    ok = np.allclose(train, expected) and np.allclose(model_lib.spectrum(model, frame, 1), expected)
    checks.check(f"{tag}: training symbols", ok)

    pilots = pn(0x155, 511)
    hdr = model_lib.spectrum(model, frame, 2)
    expected = np.zeros(512, complex)
    copies = 3 if aco else 7
    scramble = pn(0x1A3, 64 * copies)
    for j, k in enumerate(data_carriers(aco)):
        if j < 64 * copies:
            expected[k] = 1 - 2 * (((header >> (63 - j % 64)) & 1) ^ scramble[j])
    for m, k in enumerate(PILOTS):
        expected[k] = 1 - 2 * pilots[m]
    checks.check(f"{tag}: header symbol", np.allclose(hdr, expected))

    # Data symbols rebuilt from the transmitted bits of the beat list
    beats = beat_list(model, frame)
    per_symbol = (len(beats) - 1) // nsym
    bits_ok = structure_ok = data_ok = True
    for n in range(nsym):
        symbol_beats = beats[1 + n * per_symbol:1 + (n + 1) * per_symbol]
        bits = []
        for index, (_, keep, user, last, tx_bits, _) in enumerate(symbol_beats):
            count = bin(keep).count("1")
            structure_ok &= keep == (1 << count) - 1
            structure_ok &= bool(user & 2) == (index == 0)
            structure_ok &= bool(user & 4) == (index == per_symbol - 1)
            structure_ok &= (user >> 4) & 0x7FF == n and not user & 9
            structure_ok &= last == (index == per_symbol - 1 and n == nsym - 1)
            bits += [(tx_bits >> lane) & 1 for lane in range(count)]
        total = model.pvl_model_symbol_bits(frame, n)
        bits_ok &= len(bits) == total
        expected = np.zeros(512, complex)
        position = 0
        for k in range(1, 512):
            if k in PILOTS:
                expected[k] = 1 - 2 * pilots[(16 * (n + 1) + PILOTS.index(k)) % 511]
            elif active(k, aco):
                b = mod if mod else model.pvl_model_get_table_entry(table, k)
                if b:
                    expected[k] = qam(bits[position:position + b])
                    position += b
        data_ok &= np.allclose(model_lib.spectrum(model, frame, 3 + n), expected)
    checks.check(f"{tag}: beat structure", structure_ok and bits_ok,
                 f"{per_symbol} beats a symbol, {model.pvl_model_symbol_bits(frame, 0)} bits")
    checks.check(f"{tag}: data symbols from Gray QAM", data_ok)
    head = beats[0]
    checks.check(f"{tag}: header beat", head[0] & (2 ** 64 - 1) == header and head[1] == 0xFF
                 and head[2] == 1 and head[3] == 0)


def check_waveform(model, checks, aco):
    """Rebuild the received codes of a noise-free flat channel from the spectra alone."""
    tag = "ACO" if aco else "DCO"
    model_lib.scenario(model, "flat", snr=200.0, frames=((4, 0, 2),), aco=aco, seed=3)
    start = model.pvl_model_true_start(0)
    b = model.pvl_model_frame_b(0)
    delta = start - b
    scale = model.pvl_model_tx_scale(0, 0)
    bias = 0.0 if aco else 0.5
    worst = 0.0
    for symbol, body in ((-1, b - 1152 + 64), (0, b), (2, b + 3264), (3, b + 4352), (4, b + 5440)):
        spec = model_lib.spectrum(model, 0, symbol) * scale
        if symbol == -1:
            spec *= np.sqrt(256 if aco else 511) / np.sqrt(128)
        span = 2176 if symbol == 2 else 1088
        first = body - (1152 if symbol == 2 else 64)
        times = np.arange(first, first + span) - body - delta
        k = np.arange(1, 512)
        wave = 2 * np.real(np.exp(2j * np.pi * np.outer(times, k) / 1024) @ spec[1:])
        drive = np.clip(bias + wave, 0, 1)
        expected = np.round(3000 * (drive + 0.05))
        got = model_lib.codes(model, first, span)
        # Skip two samples at each end, where the segment boundary falls between raw samples.
        worst = max(worst, np.max(np.abs(got[2:-2] - expected[2:-2])))
    checks.check(f"{tag}: ADC codes match the spectra at the fractional start", worst <= 1,
                 f"worst {worst:.0f} code, start {start:.4f}")

    # Cyclic prefix and preamble repetition
    got = model_lib.codes(model, b - 1152, 1088).astype(float)
    checks.check(f"{tag}: short preamble halves repeat", np.max(np.abs(got[64:576] - got[576:])) <= 1)
    got = model_lib.codes(model, b - 64, 1088).astype(float)
    checks.check(f"{tag}: cyclic prefix copies the body end", np.max(np.abs(got[:64] - got[1024:])) <= 1)


def papr_db(spectrum):
    """Peak-to-average power ratio of the real body of a half spectrum."""
    full = np.zeros(1024, complex)
    full[1:512] = spectrum[1:512]
    full[513:] = np.conj(spectrum[1:512][::-1])
    body = np.real(np.fft.ifft(full))
    return 10 * np.log10(np.max(body ** 2) / np.mean(body ** 2))


def check_header_papr(model, checks, aco, frames=100):
    """Compare the header's peak-to-average ratio with and without scrambling against data."""
    tag = "ACO" if aco else "DCO"
    figures = {"plain": [], "scrambled": [], "data": []}
    for seed in range(1, frames + 1):
        for plain in (1, 0):
            model.pvl_model_reset()
            model.pvl_model_set_header_plain(plain)
            model_lib.scenario(model, "flat", snr=40.0, frames=((2, 0, 1),), aco=aco, seed=seed,
                               run=False)
            figures["plain" if plain else "scrambled"].append(model.pvl_model_body_papr_db(0, 2))
        figures["data"].append(model.pvl_model_body_papr_db(0, 3))
    hdr = model_lib.spectrum(model, 0, 2)
    checks.check(f"{tag}: model PAPR agrees with NumPy",
                 abs(papr_db(hdr) - model.pvl_model_body_papr_db(0, 2)) < 1e-6)
    line = []
    for name, values in figures.items():
        values = np.array(values)
        line.append(f"{name} median {np.median(values):.1f} dB, 99th percentile "
                    f"{np.percentile(values, 99):.1f} dB, worst {np.max(values):.1f} dB")
    print(f"  {tag} peak-to-average over {frames} frames: " + "; ".join(line), flush=True)
    checks.check(f"{tag}: scrambling lowers the header's peak-to-average ratio",
                 np.median(figures["scrambled"]) < np.median(figures["plain"]))


def run():
    model = model_lib.load()
    checks = model_lib.Checks("transmitter and channel against an independent NumPy frame")

    ok = all(model.pvl_model_pn_bit(seed, i) == bit for seed in (0x1FF, 0x0B5, 0x155)
             for i, bit in enumerate(pn(seed, 600)))
    checks.check("PN generator", ok)
    checks.check("CRC-16/CCITT check value", crc16(int.from_bytes(b"123456789", "big"), 72) == 0x29B1)
    rng = np.random.default_rng(2)
    values = [int(v) for v in rng.integers(0, 2 ** 48, 200, dtype=np.int64)]
    checks.check("model CRC", all(model.pvl_model_crc16(v) == crc16(v, 48) for v in values))

    for aco in (0, 1):
        for mod, table in ((1, 0), (2, 0), (5, 0), (10, 0), (0, 0), (0, 2), (0, 3)):
            model_lib.scenario(model, "flat", snr=40.0, frames=((mod, table, 3),), aco=aco, seed=mod)
            check_frame(model, checks, 0, aco, mod, table, 3)
        check_waveform(model, checks, aco)
        check_header_papr(model, checks, aco)
    return checks


if __name__ == "__main__":
    result = run()
    print(f"{result.passed} passed, {result.failed} failed")
    sys.exit(1 if result.failed else 0)
