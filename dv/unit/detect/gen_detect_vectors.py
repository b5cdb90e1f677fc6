#!/usr/bin/env python3
"""Generate the detection testbench vectors and their expected events.

The frames follow the frame format of the interface specification (short
preamble, two long training symbols, header, data) with AWGN at 15 dB and an
8-bit quantizer. Expected events come from model_detect.py. Output goes to
dv/tests/cases/detect_*.txt, which say that they are generated.
"""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import model_detect  # noqa: E402

NFFT = 1024
SIGNAL_RMS = 24.0
SNR_DB = 15.0
INDEX_BASE = (1 << 32) - 70000
QUIET_NOISE = 0.1
LOW_GAIN_NOISE = 3.0
STEP_LEVEL = 24.0
STEP_LEN = 128
STEP_DECAY = 16.0
OFFSET_LEVEL = -40.0
OFFSET_LEN = 8000
OFFSET_DECAY = 1024.0
DEFAULT_CFG = {"thresh": 0x8000, "release": 0x4000, "xthresh": 0x4000}
DIRECTED_SEED = 2028
COMMIT_LEAD = 7
TIE_LEVEL = 40.0
TIE_SHIFT = 2
DIP_CFG = {"thresh": 0x8000, "release": 0x1000}
DIP_REPEAT_LEN = 2600
DIP_START = 1100
DIP_LEN = 330
EARLY_FLUSH = 20
HISTORY_LAG = 127
AGE_SEED = 2029
PAIR_SPACING = 1088
INDEX_WRAP = 1 << 16
# A table that never ages, to show that the age-out decides the case
NO_AGE = 1 << 40
EDGE_SEED = 2030
# Samples from the peak's forming sample (m + 2) to the one at which its
# window runs out, and -1 for a window that ran out at m + 1
EDGE_DISTANCES = (0, 3, 7, -1)
EDGE_FIRST_GAP = 2500
EDGE_TAIL = 4352
SPACING_SEED = 2031
# Echo gain of each training symbol, and samples from its first peak's
# forming sample to the end of the window that its preamble alone opens
SPACING_CASES = ((0.8, 200), (1.0, 600), (0.8, 1000))
# Spacing at which the variant of M105 first extends the window
SPACING_VARIANT = model_detect.PEAK_SPACING + 1


def pn_bits(seed, count):
    state = seed
    bits = []
    for _ in range(count):
        out = (state >> 8) & 1
        bits.append(out)
        state = ((state << 1) & 0x1FE) | (out ^ ((state >> 4) & 1))
    return bits


def body_from(values, aco=False):
    spectrum = np.zeros(NFFT, dtype=complex)
    for k, value in values.items():
        spectrum[k] = value
        spectrum[NFFT - k] = np.conj(value)
    body = np.real(np.fft.ifft(spectrum))
    body = body / np.sqrt(np.mean(body ** 2)) * SIGNAL_RMS
    return np.maximum(body, 0.0) * np.sqrt(2.0) if aco else body


def with_cp(body, cp):
    return np.concatenate([body[len(body) - cp:], body]) if cp <= len(body) else np.concatenate(
        [np.tile(body, 2)[2 * len(body) - cp:], body])


def frame_symbols(rng, data_symbols, aco, train2_gain=1.0):
    preamble = body_from({4 * m + 2: 1.0 - 2.0 * b for m, b in enumerate(pn_bits(0x1FF, 128))}, aco)
    active = [k for k in range(1, NFFT // 2) if k % 2 == 1 or not aco]
    training = body_from({k: 1.0 - 2.0 * b for k, b in zip(active, pn_bits(0x0B5, len(active)))}, aco)
    header = body_from({k: float(rng.choice([-1.0, 1.0])) for k in active}, aco)
    parts = [with_cp(preamble, 64), with_cp(training, 64), train2_gain * with_cp(training, 64),
             with_cp(header, 1152)]
    for _ in range(data_symbols):
        data = body_from({k: complex(rng.choice([-1, 1]), rng.choice([-1, 1])) for k in active}, aco)
        parts.append(with_cp(data, 64))
    return np.concatenate(parts)


def lone_training(rng, aco):
    # Keep the short preamble and the first training symbol of a frame
    return frame_symbols(rng, 0, aco)[:2 * (NFFT + 64)]


def read_signs(root, aco):
    name = "ACO" if aco else "DCO"
    text = open(os.path.join(root, "rtl", "pvl_detect_signs.vh")).read()
    return int(text.split(f"DETECT_SIGNS_{name} = 128'h")[1][:32], 16)


def sign_burst(signs, shift):
    # Overlay a copy shifted by a few samples, so that |C| has two equal
    # maxima and the peak search must resolve a tie.
    pattern = np.array([1.0 if (signs >> t) & 1 else -1.0 for t in range(model_detect.PATTERN_LEN)])
    burst = np.zeros(model_detect.PATTERN_LEN + shift)
    burst[:model_detect.PATTERN_LEN] += TIE_LEVEL * pattern
    burst[shift:] += TIE_LEVEL * pattern
    return burst


def check_tie(burst, signs):
    # Check that |C| at the mark and two samples later are equal and above
    # the samples in between and before
    pattern = np.array([1.0 if (signs >> t) & 1 else -1.0 for t in range(model_detect.PATTERN_LEN)])
    padded = np.concatenate([np.zeros(TIE_SHIFT), burst, np.zeros(TIE_SHIFT)])
    magnitude = np.abs(np.correlate(padded, pattern, "valid"))
    first = TIE_SHIFT
    second = TIE_SHIFT + TIE_SHIFT
    others = [magnitude[i] for i in range(second) if i != first]
    if magnitude[first] != magnitude[second] or max(others) >= magnitude[first]:
        sys.exit(f"sign burst does not tie: |C| = {magnitude[:second + 1]}")


def repeat_with_dip(rng):
    # Repeat at lag 512 with a fresh stretch in the middle, which dips the
    # trigger ratio to about 0.15, between the release levels of two epochs.
    samples = np.zeros(DIP_REPEAT_LEN)
    samples[:512] = rng.normal(0.0, SIGNAL_RMS, 512)
    for n in range(512, DIP_REPEAT_LEN):
        fresh = DIP_START <= n < DIP_START + DIP_LEN
        samples[n] = rng.normal(0.0, SIGNAL_RMS) if fresh else samples[n - 512]
    return samples


def fake_preamble(rng, aco):
    # Remove the mean of the clipped ACO noise, because the half-lag gate
    # rejects a repeat that carries an offset.
    half = rng.normal(0.0, SIGNAL_RMS, 512)
    if aco:
        half = np.maximum(half, 0.0) * np.sqrt(2.0)
        half -= np.mean(half)
    body = np.concatenate([half, half])
    return with_cp(body, 64)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--aco", action="store_true", help="ACO-OFDM frames and signs")
    parser.add_argument("--age", action="store_true",
                        help="the table age-out case (DCO): a lone training symbol, then a frame whose first "
                             "training peak lies at the pair distance from it modulo 2^16")
    parser.add_argument("--edge", action="store_true",
                        help="the window edge case (DCO): a short preamble opens a window and a lone training "
                             "symbol forms its peak in the last samples of that window")
    parser.add_argument("--spacing", action="store_true",
                        help="the peak spacing case (DCO): a short preamble opens a window and a lone training "
                             "symbol with an echo five samples late forms two peaks five samples apart in the "
                             "last samples of that window")
    options = parser.parse_args()
    aco = options.aco
    if aco and (options.age or options.edge or options.spacing):
        parser.error("the age-out, window edge and peak spacing cases run in the DCO build only")
    if options.age + options.edge + options.spacing > 1:
        parser.error("choose one of --age, --edge and --spacing")
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    if options.edge:
        return window_edge(root)
    if options.spacing:
        return peak_spacing(root)
    prefix = "detect_age" if options.age else ("detect_aco" if aco else "detect")
    default_cfg = dict(DEFAULT_CFG, xthresh=0x3000) if aco else dict(DEFAULT_CFG)
    out = os.path.join(root, "dv", "tests", "cases")
    rng = np.random.default_rng(AGE_SEED if options.age else (2027 if aco else 2026))
    noise_sigma = SIGNAL_RMS / 10 ** (SNR_DB / 20)

    signal = []
    noise_scale = []
    epoch = []
    enable = []
    controls = []
    events = []
    truth = []
    position = 0

    def add(samples, epoch_value=0, enable_value=1, noise=1.0):
        nonlocal position
        signal.append(samples)
        noise_scale.extend([noise] * len(samples))
        epoch.extend([epoch_value] * len(samples))
        enable.extend([enable_value] * len(samples))
        position += len(samples)

    def guard(length, noise=1.0):
        add(np.zeros(length), noise=noise)

    def frame(name, data_symbols=2, train2_gain=1.0, channel=None, expect=True):
        start = position
        samples = frame_symbols(rng, data_symbols, aco, train2_gain)
        if channel is not None:
            samples = np.convolve(samples, channel)[:len(samples)]
        add(samples)
        truth.append((name, start + 1152, expect))
        print(f"frame {name}: short preamble at sample {start}, boundary {start + 1152}")
        return start

    print("building the stream")
    guard(6000)
    if options.age:
        # Store the peak of a lone training symbol and let it age out, then
        # place the next frame so that its first training peak lies at the
        # pair distance from the aged-out entry modulo 2^16. The table must
        # take that peak as a new entry and pair it with the frame's own
        # second training peak.
        lone = position
        add(lone_training(rng, aco))
        truth.append(("lone training symbol", lone + 1152, False))
        print(f"lone training symbol: short preamble at sample {lone}, boundary {lone + 1152}")
        guard(lone + INDEX_WRAP + PAIR_SPACING - position)
        frame("first peak at the pair distance from the aged-out entry")
        guard(3000)
        return finish(root, out, prefix, rng, noise_sigma, signal, noise_scale, epoch, enable, controls, events,
                      truth, None, None, aco, default_cfg, age_check=True)
    frame("clean")
    guard(4352)
    frame("second peak larger", train2_gain=1.4, channel=np.array([1.0, 0.0, 0.3]))
    guard(4352)
    events.append((position - 200, "thresh", 0x3000 | (0x3000 << 16)))
    recross = frame("release after first peak")
    events.append((position + 100, "thresh", default_cfg["thresh"] | (default_cfg["release"] << 16)))
    guard(4352)
    add(fake_preamble(rng, aco))
    guard(300)
    frame("false alarm before preamble")
    guard(4352)
    add(fake_preamble(rng, aco))
    guard(6000)

    # Frame end into a quiet guard, then gain steps down and up in the guard.
    # At low gain the ADC noise is larger in AFE units, and the step back up
    # leaves a short settling transient.
    frame("before quiet guard")
    quiet_from = position
    guard(4352, noise=QUIET_NOISE)
    guard(4352, noise=LOW_GAIN_NOISE)
    step_up = np.zeros(4352)
    step_up[:STEP_LEN] = STEP_LEVEL * np.exp(-np.arange(STEP_LEN) / STEP_DECAY)
    add(step_up, noise=QUIET_NOISE)
    guard(4352, noise=QUIET_NOISE)

    # Add the decaying offset that the background tracker leaves after reset
    # or at an ACO frame end.
    add(OFFSET_LEVEL * np.exp(-np.arange(OFFSET_LEN) / OFFSET_DECAY), noise=QUIET_NOISE)
    guard(4352, noise=QUIET_NOISE)
    quiet_span = (quiet_from, position)
    print(f"quiet guard, gain steps and offset: samples {quiet_from} to {position}")
    if aco:
        # The ACO run checks the sign pattern only, so it stops here.
        return finish(root, out, prefix, rng, noise_sigma, signal, noise_scale, epoch, enable, controls, events,
                      truth, recross, quiet_span, aco, default_cfg)
    start = position
    frame("epoch change", expect=False)
    for i in range(start + 500, len(epoch)):
        epoch[i] = 1
    guard(4352)
    start = position
    events.append((start - 100, "gain", (INDEX_BASE + start + 200) & 0xFFFFFFFF))
    frame("gain change", expect=False)
    guard(4352)
    start = position
    frame("flushed", expect=False)
    controls.append((start + 1152 + 300, "flush"))
    guard(4352)
    frame("after flush")
    guard(4352)
    start = position
    frame("receiver off", expect=False)
    for i in range(start - 100, position):
        enable[i] = 0
    guard(4352)
    start = position
    frame("reset", expect=False)
    controls.append((start + 600, "reset"))
    guard(4352)
    frame("after reset", data_symbols=1)
    guard(3000)

    # Draw the directed cases from their own generator, so the noise of the
    # frames above stays as it was.
    directed = np.random.default_rng(DIRECTED_SEED)

    # Tie between the newest and an older sample of a peak's best position
    add(fake_preamble(directed, aco))
    guard(300, noise=0.0)
    start = position
    tied = sign_burst(read_signs(root, aco), TIE_SHIFT)
    check_tie(tied, read_signs(root, aco))
    add(tied, noise=0.0)
    guard(1088 - TIE_SHIFT - model_detect.PATTERN_LEN, noise=0.0)
    add(sign_burst(read_signs(root, aco), 0), noise=0.0)
    truth.append(("tied best position", start, True))
    print(f"tied best position: boundary {start}")
    guard(4352)

    # Commit a lower release level, then dip the ratio between the two levels
    events.append((position - 200, "commit", DIP_CFG["thresh"] | (DIP_CFG["release"] << 16)))
    tagged = position - 200 + COMMIT_LEAD
    for i in range(tagged, position):
        epoch[i] = 1
    start = position
    add(repeat_with_dip(directed), epoch_value=1)
    guard(6000)
    for i in range(start, position):
        epoch[i] = 1
    print(f"ratio dip in the new epoch: samples {start} to {start + DIP_REPEAT_LEN}")

    # Flush 20 samples into the first training body, so that its peak forms
    # before the timebase history holds 127 samples from after the flush
    start = position
    add(frame_symbols(directed, 1, aco))
    early_flush = start + 1152 + EARLY_FLUSH
    controls.append((early_flush, "flush"))
    truth.append(("flushed early in the training", start + 1152, False))
    print(f"frame flushed early in the training: boundary {start + 1152}, flush at {early_flush}")
    guard(4352)
    start = position
    add(frame_symbols(directed, 1, aco))
    truth.append(("after the early flush", start + 1152, True))
    print(f"frame after the early flush: boundary {start + 1152}")
    guard(3000)
    return finish(root, out, prefix, rng, noise_sigma, signal, noise_scale, epoch, enable, controls, events, truth,
                  recross, quiet_span, aco, default_cfg)


def edge_parts(index):
    # Draw the preamble, the training symbol and their noise apart from the
    # gap, so that only the gap moves when the search changes its length
    parts = np.random.default_rng(EDGE_SEED + index)
    frame = frame_symbols(parts, 0, False)
    sigma = SIGNAL_RMS / 10 ** (SNR_DB / 20)
    preamble = frame[:NFFT + 64] + parts.normal(0.0, sigma, NFFT + 64)
    training = frame[NFFT + 64:2 * (NFFT + 64)] + parts.normal(0.0, sigma, NFFT + 64)
    gap_noise = parts.normal(0.0, sigma, 2 * EDGE_FIRST_GAP)
    return preamble, training, gap_noise


def edge_segment(parts, gap):
    preamble, training, gap_noise = parts
    clean = np.concatenate([preamble, gap_noise[:gap], training, np.zeros(EDGE_TAIL)])
    return np.clip(np.round(clean), -128, 127).astype(int)


def edge_run(root, samples, start, extend_at_store, extend_spacing=model_detect.PEAK_SPACING):
    """Run the model over a segment that follows silence; return its events and the samples
    that form its peaks."""
    detector = model_detect.Detector(read_signs(root, False), extend_at_store=extend_at_store,
                                     extend_spacing=extend_spacing)
    events = []
    for i, sample in enumerate(samples):
        index = (INDEX_BASE + start + i) & 0xFFFFFFFF
        for kind, _, boundary in detector.step(int(sample), index, 0, DEFAULT_CFG, True, INDEX_BASE):
            events.append((kind, i, boundary))
    return events, detector.forms


def place_segments(root, prefix, segments, peaks, variant, variant_name, accept):
    """Place each segment's training symbol against the window its preamble opens, check the
    stream under the specification's rule and the variant rule, and write the vectors."""
    out = os.path.join(root, "dv", "tests", "cases")
    print("searching the training symbol placements")
    silence = 6000
    stream = [np.zeros(silence, dtype=int)]
    position = silence
    for case, (parts, distance) in enumerate(segments):
        # Find the window's end without a peak, and the forming samples
        alone = edge_segment((parts[0], np.zeros_like(parts[1]), parts[2]), EDGE_FIRST_GAP)
        alone_events, _ = edge_run(root, alone, position, False)
        ends = [at for kind, at, _ in alone_events if kind == "false"]
        if len(ends) != 1:
            sys.exit(f"case {case}: the preamble alone gives {alone_events}, not one false alarm")
        end = ends[0]
        first = edge_segment(parts, EDGE_FIRST_GAP)
        _, forms = edge_run(root, first, position, False)
        if len(forms) != peaks:
            sys.exit(f"case {case}: the training symbol forms peaks at {forms}, not {peaks}")
        gap = EDGE_FIRST_GAP + end - distance - forms[0]
        print(f"case {case}: window runs out at {end}, peaks formed at {forms} with gap {EDGE_FIRST_GAP}, "
              f"trying gaps around {gap}")

        # Search the gap with the model, near the estimate
        chosen = None
        for candidate in (gap, gap - 1, gap + 1, gap - 2, gap + 2):
            samples = edge_segment(parts, candidate)
            spec, forms = edge_run(root, samples, position, False)
            other, other_forms = edge_run(root, samples, position, **variant)
            alarms = [at for kind, at, _ in spec if kind == "false"]
            held = [at for kind, at, _ in other if kind == "false"]
            seen = end - forms[0] if forms else None
            print(f"  gap {candidate}: formed at {forms}, distance {seen}, false alarms {alarms}, "
                  f"{variant_name} {held}")
            if seen == distance and accept(end, distance, forms, other_forms, spec, other, alarms, held):
                chosen = samples
                break
        if chosen is None:
            sys.exit(f"case {case}: no gap places the first peak {distance} samples before the window's end")
        stream.append(chosen)
        position += len(chosen)
    samples = np.concatenate(stream)
    total = len(samples)
    print(f"{total} samples")

    # Check the whole stream under both rules
    print("running the reference model")
    expected, _ = edge_run(root, samples, 0, False)
    other, _ = edge_run(root, samples, 0, **variant)
    for kind, at, boundary in other:
        print(f"  {variant_name}: {kind} at sample {at}, boundary {boundary}")
    if other == expected:
        sys.exit(f"{variant_name} gives the same outcomes, so the case does not tell the two rules apart")
    if any(kind != "false" for kind, _, _ in expected):
        sys.exit("the lone training symbols must give false alarms only")
    for kind, at, boundary in expected:
        print(f"  expected {kind} at sample {at}, boundary {boundary}")
    write_vectors(out, prefix, samples, [0] * total, [1] * total, [], [], expected, DEFAULT_CFG)


def window_edge(root):
    """Write the window edge case: each short preamble opens a window, and a lone training
    symbol forms its peak close to that window's end."""
    hold = model_detect.WINDOW_HOLD

    # Keep one peak, and with the store-only rule one more false alarm, or
    # for a window that ran out before the peak the same two under both rules
    def accept(end, distance, forms, other_forms, spec, other, alarms, held):
        if len(forms) != 1:
            return False
        if distance >= 0:
            return alarms == [forms[0] + hold] and len(held) == 2
        return alarms == [end, forms[0] + hold] and held == alarms

    segments = [(edge_parts(case), distance) for case, distance in enumerate(EDGE_DISTANCES)]
    place_segments(root, "detect_window_edge", segments, 1, dict(extend_at_store=True),
                   "extending at the store", accept)


def spacing_parts(index, echo):
    # Draw the parts as for the window edge case, and delay a copy of the
    # training symbol by the peak spacing, so that its marks start a second
    # peak exactly five samples after the first
    parts = np.random.default_rng(SPACING_SEED + index)
    frame = frame_symbols(parts, 0, False)
    sigma = SIGNAL_RMS / 10 ** (SNR_DB / 20)
    channel = np.zeros(model_detect.PEAK_SPACING + 1)
    channel[0] = 1.0
    channel[model_detect.PEAK_SPACING] = echo
    preamble = frame[:NFFT + 64] + parts.normal(0.0, sigma, NFFT + 64)
    training = np.convolve(frame[NFFT + 64:2 * (NFFT + 64)], channel)[:NFFT + 64]
    training = training + parts.normal(0.0, sigma, NFFT + 64)
    gap_noise = parts.normal(0.0, sigma, 2 * EDGE_FIRST_GAP)
    return preamble, training, gap_noise


def peak_spacing(root):
    """Write the peak spacing case: each short preamble opens a window, and a lone training
    symbol with an echo forms two peaks five samples apart before that window's end."""
    spacing = model_detect.PEAK_SPACING
    hold = model_detect.WINDOW_HOLD

    # Keep two peaks five samples apart, whose window ends on the second under
    # the specification's rule and on the first under the variant
    def accept(end, distance, forms, other_forms, spec, other, alarms, held):
        return (len(forms) == 2 and forms[1] - forms[0] == spacing and other_forms == forms
                and alarms == [forms[1] + hold] and held == [forms[0] + hold] and len(spec) == len(other) == 1)

    segments = [(spacing_parts(case, echo), distance) for case, (echo, distance) in enumerate(SPACING_CASES)]
    place_segments(root, "detect_spacing", segments, 2, dict(extend_at_store=False, extend_spacing=SPACING_VARIANT),
                   f"extending at spacing {SPACING_VARIANT} and up", accept)


def run_model(root, aco, samples, epoch, enable, controls, events, default_cfg, table_age):
    """Run the model over the stream; return the expected events, the restart samples and the
    peaks formed after each restart."""
    detector = model_detect.Detector(read_signs(root, aco), table_age)
    cfg = dict(default_cfg)
    cfg_epoch = 0
    cfg_other = dict(default_cfg)
    gain = INDEX_BASE & 0xFFFFFFFF
    expected = []
    event_at = {}
    for at, kind, value in events:
        event_at.setdefault(at, []).append((kind, value))
    control_at = dict(controls)
    restarted_peaks = []
    restart_at = [0]
    for i in range(len(samples)):
        if i in event_at:
            for kind, value in event_at[i]:
                if kind == "thresh":
                    cfg["thresh"] = value & 0xFFFF
                    cfg["release"] = value >> 16
                    cfg_other.update(thresh=cfg["thresh"], release=cfg["release"])
                elif kind == "commit":
                    cfg_other = cfg
                    cfg = dict(cfg, thresh=value & 0xFFFF, release=value >> 16)
                    cfg_epoch ^= 1
                elif kind == "gain":
                    gain = value
        if control_at.get(i) in ("flush", "reset"):
            restarted_peaks.append(detector.peaks)
            restart_at.append(i + 1)
            detector.restart()
            continue
        index = (INDEX_BASE + i) & 0xFFFFFFFF
        sample_cfg = cfg if epoch[i] == cfg_epoch else cfg_other
        for kind, _, boundary in detector.step(int(samples[i]), index, epoch[i], sample_cfg, bool(enable[i]), gain):
            expected.append((kind, i, boundary))
    return expected, restart_at, restarted_peaks + [detector.peaks]


def finish(root, out, prefix, rng, noise_sigma, signal, noise_scale, epoch, enable, controls, events, truth,
           recross, quiet_span, aco, default_cfg, age_check=False):
    clean = np.concatenate(signal)

    # Repeat a stretch at lag 512 after the first training peak, so that the
    # trigger falls after that peak and then rises once more.
    if recross is not None:
        burst = recross + 1600
        clean[burst:burst + 260] = clean[burst - 512:burst - 252]
    noisy = clean + rng.normal(0.0, noise_sigma, len(clean)) * np.array(noise_scale)
    samples = np.clip(np.round(noisy), -128, 127).astype(int)
    total = len(samples)
    print(f"{total} samples")

    # Run the model over the stream
    print("running the reference model")
    expected, restart_at, peaks = run_model(root, aco, samples, epoch, enable, controls, events, default_cfg,
                                            model_detect.TABLE_AGE)

    # Check that a peak forms before the timebase history is refilled after
    # the early flush
    segments = dict(zip(restart_at, peaks))
    for at, kind in controls:
        if kind == "flush" and any(at == boundary + EARLY_FLUSH for _, boundary, _ in truth):
            early = [peak for peak in segments[at + 1] if peak < HISTORY_LAG]
            print(f"  peaks in the first {HISTORY_LAG} samples after the flush at sample {at}: {early}")
            if not early:
                sys.exit(f"no peak forms in the first {HISTORY_LAG} samples after the flush at sample {at}")

    # Check the model against the frames it was given
    for name, boundary, expect in truth:
        found = [e for e in expected if e[0] == "cand" and e[2] == (INDEX_BASE + boundary) & 0xFFFFFFFF]
        print(f"  {name}: {'accepted' if found else 'no candidate'}")
        if bool(found) != expect:
            sys.exit(f"model result for frame '{name}' is not the intended one")
    if quiet_span is not None:
        alarms = [at for kind, at, _ in expected if kind == "false" and quiet_span[0] <= at < quiet_span[1]]
        if alarms:
            sys.exit(f"model raised a false alarm at samples {alarms} in the quiet guard")

    # Check that a table that never ages gives other outcomes, so the case
    # depends on the age-out
    if age_check:
        kept, _, _ = run_model(root, aco, samples, epoch, enable, controls, events, default_cfg, NO_AGE)
        for kind, at, boundary in kept:
            print(f"  without the age-out: {kind} at sample {at}, boundary {boundary}")
        if kept == expected:
            sys.exit("a table that never ages gives the same outcomes, so the case does not check the age-out")
    for kind, at, boundary in expected:
        print(f"  expected {kind} at sample {at}, boundary {boundary}")
    write_vectors(out, prefix, samples, epoch, enable, controls, events, expected, default_cfg)


def write_vectors(out, prefix, samples, epoch, enable, controls, events, expected, default_cfg):
    total = len(samples)
    control_at = dict(controls)
    header = "# Generated by dv/unit/detect/gen_detect_vectors.py, do not edit.\n"
    with open(os.path.join(out, f"{prefix}_stream.txt"), "w") as handle:
        handle.write(header + "# per sample, hex: [7:0] sample, [8] epoch, [9] rx_enable, [10] flush, [11] reset\n")
        for i in range(total):
            word = (samples[i] & 0xFF) | (epoch[i] << 8) | (enable[i] << 9)
            if control_at.get(i) == "flush":
                word |= 1 << 10
            if control_at.get(i) == "reset":
                word |= 1 << 11
            handle.write(f"{word:03x}\n")
    with open(os.path.join(out, f"{prefix}_events.txt"), "w") as handle:
        handle.write(header + f"# index base {INDEX_BASE}, then: sample kind value "
                     "(1 thresholds, 2 gain index, 3 commit of new thresholds)\n")
        handle.write(f"{INDEX_BASE} {default_cfg['xthresh']} {total}\n")
        for at, kind, value in events:
            code = {"thresh": 1, "gain": 2, "commit": 3}[kind]
            handle.write(f"{at} {code} {value}\n")
    with open(os.path.join(out, f"{prefix}_expected.txt"), "w") as handle:
        handle.write(header + "# kind (1 candidate, 2 reject, 3 false alarm), sample, boundary\n")
        for kind, at, boundary in expected:
            code = {"cand": 1, "reject": 2, "false": 3}[kind]
            handle.write(f"{code} {at} {boundary}\n")
    print("vectors written")


if __name__ == "__main__":
    main()
