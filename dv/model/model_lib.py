"""Build the reference model as a shared library and load it with ctypes."""
import ctypes
import os
import subprocess

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
BUILD = os.path.join(ROOT, "build", "model")

c_double_p = ctypes.POINTER(ctypes.c_double)
c_int_p = ctypes.POINTER(ctypes.c_int)
c_int64_p = ctypes.POINTER(ctypes.c_int64)

PROTOTYPES = {
    "pvl_model_reset": (None, []),
    "pvl_model_set_channel": (ctypes.c_int, [ctypes.c_char_p]),
    "pvl_model_set_build": (None, [ctypes.c_int]),
    "pvl_model_set_snr": (None, [ctypes.c_double]),
    "pvl_model_set_sco": (None, [ctypes.c_double]),
    "pvl_model_set_seed": (None, [ctypes.c_int]),
    "pvl_model_set_lead_in": (None, [ctypes.c_int]),
    "pvl_model_set_backoff": (None, [ctypes.c_int]),
    "pvl_model_set_frames": (None, [ctypes.c_int]),
    "pvl_model_set_frame": (None, [ctypes.c_int] * 5),
    "pvl_model_set_table_entry": (None, [ctypes.c_int] * 3),
    "pvl_model_get_table_entry": (ctypes.c_int, [ctypes.c_int] * 2),
    "pvl_model_build": (ctypes.c_int, []),
    "pvl_model_error": (ctypes.c_char_p, []),
    "pvl_model_next_adc": (ctypes.c_int, []),
    "pvl_model_advance": (ctypes.c_int64, [ctypes.c_int64]),
    "pvl_model_gain_apply": (None, [ctypes.c_int, ctypes.c_int64]),
    "pvl_model_inverse_gain_q14": (ctypes.c_int, [ctypes.c_int]),
    "pvl_model_true_start": (ctypes.c_double, [ctypes.c_int]),
    "pvl_model_channel_delay": (ctypes.c_double, []),
    "pvl_model_frame_b": (ctypes.c_int64, [ctypes.c_int]),
    "pvl_model_frame_end": (ctypes.c_int64, [ctypes.c_int]),
    "pvl_model_symbol_start": (ctypes.c_double, [ctypes.c_int, ctypes.c_int]),
    "pvl_model_frame_header": (ctypes.c_int64, [ctypes.c_int]),
    "pvl_model_frame_field": (ctypes.c_int, [ctypes.c_int, ctypes.c_int]),
    "pvl_model_symbol_bits": (ctypes.c_int, [ctypes.c_int, ctypes.c_int]),
    "pvl_model_llr_beats": (ctypes.c_int, [ctypes.c_int]),
    "pvl_model_llr_beat": (ctypes.c_int, [ctypes.c_int, ctypes.c_int, c_int64_p,
                                          c_int_p, c_int_p, c_int_p, c_int_p, c_int_p]),
    "pvl_model_rx_frame": (ctypes.c_int, [ctypes.c_int]),
    "pvl_model_rx_evm_db": (ctypes.c_double, [ctypes.c_int]),
    "pvl_model_rx_ber": (ctypes.c_double, [ctypes.c_int]),
    "pvl_model_rx_chest": (ctypes.c_int, [ctypes.c_int, c_double_p, c_double_p, c_double_p]),
    "pvl_model_rx_bins": (ctypes.c_int, [ctypes.c_int, ctypes.c_int, c_double_p, c_double_p]),
    "pvl_model_tx_spectrum": (ctypes.c_int, [ctypes.c_int, ctypes.c_int, c_double_p, c_double_p]),
    "pvl_model_tx_scale": (ctypes.c_double, [ctypes.c_int, ctypes.c_int]),
    "pvl_model_codes": (ctypes.c_int, [ctypes.c_int64, ctypes.c_int, c_int_p]),
    "pvl_model_noise_var": (ctypes.c_double, []),
    "pvl_model_fft": (None, [ctypes.c_int, c_double_p, c_double_p, c_double_p, c_double_p,
                             ctypes.c_int]),
    "pvl_model_bussgang": (None, [ctypes.c_double] * 4 + [c_double_p, c_double_p]),
    "pvl_model_crc16": (ctypes.c_uint16, [ctypes.c_uint64]),
    "pvl_model_pn_bit": (ctypes.c_int, [ctypes.c_int, ctypes.c_int]),
    "pvl_model_bitexact_unit": (ctypes.c_int, [ctypes.c_int]),
    "pvl_model_rx_track_term": (ctypes.c_double, [ctypes.c_int, ctypes.c_int]),
    "pvl_model_rx_track_slope": (ctypes.c_double, [ctypes.c_int, c_double_p]),
    "pvl_model_rx_track_inputs": (ctypes.c_int, [c_double_p, c_double_p]),
    "pvl_model_track_table": (ctypes.c_int, [ctypes.c_int, ctypes.c_int]),
    "pvl_model_fixed_pilots": (ctypes.c_int, [ctypes.c_int, ctypes.c_int] + [c_int_p] * 6),
    "pvl_model_fixed_bulk": (ctypes.c_int, [ctypes.c_int, ctypes.c_int, c_int_p]),
    "pvl_model_bitexact_name": (ctypes.c_char_p, [ctypes.c_int]),
    "pvl_model_bitexact_note": (ctypes.c_char_p, [ctypes.c_int]),
}


def build():
    """Compile the model the way a testbench build does, without -march=native."""
    os.makedirs(BUILD, exist_ok=True)
    library = os.path.join(BUILD, "libpvl_model.so")
    source = os.path.join(HERE, "pvl_model.c")
    command = ["gcc", "-std=c99", "-O2", "-Wall", "-Wextra", "-Werror", "-fPIC", "-shared",
               "-o", library, source, "-lm"]
    print("building the model:", " ".join(command[:-3]), "...", flush=True)
    subprocess.run(command, check=True)
    return library


_library = None


def load():
    global _library
    if _library is None:
        _library = ctypes.CDLL(build())
        for name, (result, arguments) in PROTOTYPES.items():
            function = getattr(_library, name)
            function.restype = result
            function.argtypes = arguments
    return _library


def doubles(count):
    return np.zeros(count, dtype=np.float64)


def pointer(array):
    if array.dtype == np.float64:
        return array.ctypes.data_as(c_double_p)
    if array.dtype == np.int32:
        return array.ctypes.data_as(c_int_p)
    raise TypeError(array.dtype)


def scenario(model, channel="flat", snr=30.0, frames=((2, 0, 4),), aco=0, seed=1, sco=None,
             gain=8, run=True):
    """Build a scenario, run its whole ADC stream and return its length."""
    if run:
        model.pvl_model_reset()
    if model.pvl_model_set_channel(channel.encode()):
        raise RuntimeError(model.pvl_model_error().decode())
    model.pvl_model_set_build(aco)
    model.pvl_model_set_snr(snr)
    model.pvl_model_set_seed(seed)
    if sco is not None:
        model.pvl_model_set_sco(sco)
    model.pvl_model_set_frames(len(frames))
    for index, (mod, table, nsym) in enumerate(frames):
        model.pvl_model_set_frame(index, mod, table, nsym, 4352)
    length = model.pvl_model_build()
    if length < 0:
        raise RuntimeError(model.pvl_model_error().decode())
    if run:
        model.pvl_model_gain_apply(gain, 0)
        model.pvl_model_advance(length)
    return length


def spectrum(model, frame, symbol):
    re, im = doubles(512), doubles(512)
    if model.pvl_model_tx_spectrum(frame, symbol, pointer(re), pointer(im)):
        raise RuntimeError("no spectrum")
    return re + 1j * im


def codes(model, first, count):
    out = np.zeros(count, dtype=np.int32)
    got = model.pvl_model_codes(first, count, pointer(out))
    return out[:got]


class Checks:
    """Count named checks and print each as it runs."""

    def __init__(self, title):
        self.title = title
        self.passed = 0
        self.failed = 0
        print(f"== {title}", flush=True)

    def check(self, name, ok, detail=""):
        if ok:
            self.passed += 1
            print(f"  ok    {name} {detail}", flush=True)
        else:
            self.failed += 1
            print(f"  FAIL  {name} {detail}", flush=True)
        return ok

PROTOTYPES.update({
    "pvl_model_set_register": (None, [ctypes.c_int, ctypes.c_int]),
    "pvl_model_set_header_plain": (None, [ctypes.c_int]),
    "pvl_model_body_papr_db": (ctypes.c_double, [ctypes.c_int, ctypes.c_int]),
    "pvl_model_fixed_header": (ctypes.c_int, [ctypes.c_int, ctypes.POINTER(ctypes.c_uint64)]),
    "pvl_model_fixed_frame": (ctypes.c_int, [ctypes.c_int, c_int64_p, c_int_p, c_int_p, c_int_p]),
    "pvl_model_fixed_candidates": (ctypes.c_int, []),
    "pvl_model_fixed_false_alarms": (ctypes.c_int, []),
    "pvl_model_afe_samples": (ctypes.c_int, [ctypes.c_int64, ctypes.c_int, c_int_p]),
    "pvl_model_fixed_fine": (ctypes.c_int, [ctypes.c_int, c_int_p]),
    "pvl_model_fixed_llr": (ctypes.c_int, [ctypes.c_int] * 3),
    "pvl_model_fft_fixed": (None, [c_int_p] * 3),
    "pvl_model_fixed_recip": (ctypes.c_int, [ctypes.c_int, c_int_p]),
    "pvl_model_fixed_cordic": (ctypes.c_int, [ctypes.c_int, ctypes.c_int]),
    "pvl_model_fixed_sincos": (None, [ctypes.c_int, c_int_p, c_int_p]),
    "pvl_model_fixed_report_beat": (ctypes.c_int, [ctypes.c_int, ctypes.c_int, c_int64_p]),
    "pvl_model_set_rx_timing": (None, [ctypes.c_int]),
    "pvl_model_fixed_equalize": (ctypes.c_int, [ctypes.c_int] * 9 + [c_int_p, c_int_p]),
})

PROTOTYPES.update({
    "pvl_model_set_drive": (None, [ctypes.c_double, ctypes.c_double]),
    "pvl_model_set_data_gain": (None, [ctypes.c_double]),
    "pvl_model_data_alpha": (ctypes.c_double, []),
    "pvl_model_train_alpha": (ctypes.c_double, []),
    "pvl_model_rx_snr_db": (ctypes.c_double, [ctypes.c_int] + [c_double_p] * 4),
    "pvl_model_rx_evm_zf_db": (ctypes.c_double, [ctypes.c_int]),
    "pvl_model_rx_evm_mmse_db": (ctypes.c_double, [ctypes.c_int]),
    "pvl_model_rx_k_error_db": (ctypes.c_double, [ctypes.c_int, ctypes.c_int]),
    "pvl_model_loading_from_snr": (ctypes.c_int, [ctypes.c_int, ctypes.c_double, ctypes.c_int]),
    "pvl_model_rx_k_error_pilot_db": (ctypes.c_double, [ctypes.c_int, ctypes.c_int]),
    "pvl_model_rx_evm_pilot_db": (ctypes.c_double, [ctypes.c_int]),
    "pvl_model_rx_k_claim_db": (ctypes.c_double, [ctypes.c_int] * 3),
    "pvl_model_fixed_eq": (ctypes.c_int, [ctypes.c_int] * 3 + [c_int_p] * 3),
    "pvl_model_clip_levels": (None, [c_int_p, c_int_p]),
    "pvl_model_rx_leak_db": (ctypes.c_double, [ctypes.c_int]),
    "pvl_model_rx_k_common": (ctypes.c_int, [ctypes.c_int, ctypes.c_int, c_double_p, c_double_p]),
    "pvl_model_rx_header_snr_db": (ctypes.c_double, [ctypes.c_int] + [c_double_p] * 4),
    "pvl_model_rx_header_pilot": (ctypes.c_double, [ctypes.c_int]),
    "pvl_model_header_point": (ctypes.c_int, [ctypes.c_int, ctypes.c_int, c_double_p, c_double_p]),
})


def fixed_frame(model, frame):
    boundary, background, fine, ambient = (ctypes.c_int64(), ctypes.c_int(), ctypes.c_int(),
                                           ctypes.c_int())
    if model.pvl_model_fixed_frame(frame, ctypes.byref(boundary), ctypes.byref(background),
                                   ctypes.byref(fine), ctypes.byref(ambient)):
        return None
    return boundary.value, background.value, fine.value, ambient.value
