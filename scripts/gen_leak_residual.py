#!/usr/bin/env python3
"""Write the equalizer's tables of the training drift leakage per subcarrier as a Verilog include.

The training and header bodies are placed at rate zero, so they drift inside
the body. The channel estimator subtracts the first-order leakage with its
kernel (signed mirror above k = 511, nothing below k = 1), and what is left
enters every data bin's effective SNR. The header body keeps its own leakage
as well.

For a rate r, bin k of a drifting body is Y = Kp W + Kn conj(W), where W holds
the drift-free bins of the positive frequencies and the mirrored negative
frequencies enter through conj(W). The kernel is applied to Y in double
precision with the quantized coefficients, and the residual power of bin k is
taken as its expected value over independent sources of random phase with
unit power on the active subcarriers (1 - 2/pi on the even ones in the ACO
build, the zero clip's share), relative to the power of bin k:

  TR[s][k] = round(16 E|Y'[k] - W[k]|^2 / r^2)         (data bins)
  TH[k]    = round(16 max_s (E|Y[k] - W[k]|^2 + E|Y'[k] - W[k]|^2) / r^2)

at r = s 100 ppm, s = +1 (entries 0 to 511) and -1 (entries 512 to 1023).
The table of the data bins is written per sign, because the second-order
terms add to the first-order residual with the sign of the rate.
"""
import math
import os

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
NFFT = 1024
NHALF = 512
HALF = 96
SCALE = 16.0
WIDTH = 24
RATE = 100e-6
EVEN_ACO = 1.0 - 2.0 / math.pi


def coefficients():
    values = [0.0]
    for tap in range(1, HALF + 1):
        values.append(math.floor(4096.0 * math.pi / NFFT / math.tan(math.pi * tap / NFFT) + 0.5) / 4096.0)
    return np.array(values)


def dirichlet(y):
    numerator = (1.0 - np.exp(2j * np.pi * y)) / NFFT
    denominator = 1.0 - np.exp(2j * np.pi * y / NFFT)
    small = np.abs(denominator) < 1e-12
    return np.where(small, 1.0 + 0j, numerator / np.where(small, 1.0, denominator))


def drift_maps(rate):
    """Maps of W and conj(W) (sources m = 1 to 511) onto bins k = 0 to 511."""
    k = np.arange(NHALF)[:, None]
    m = np.arange(1, NHALF)[None, :]
    turn = np.pi * m * rate * (NFFT - 1) / NFFT
    positive = np.exp(1j * turn) * dirichlet(m * (1.0 - rate) - k)
    negative = np.exp(-1j * turn) * dirichlet(-m * (1.0 - rate) - k)
    return positive, negative


def corrected_maps(positive, negative, rate, taps):
    """Apply the kernel with the signed mirror above k = 511."""
    top = NHALF + HALF
    source_w = np.zeros((top + 1, NHALF - 1), complex)
    source_c = np.zeros((top + 1, NHALF - 1), complex)
    j = np.arange(1, NHALF)[:, None]
    source_w[1:NHALF] = j * rate * positive[1:]
    source_c[1:NHALF] = j * rate * negative[1:]
    # Source j above 512 is -conj of source 1024 - j
    for index in range(NHALF + 1, top + 1):
        source_w[index] = -np.conj(source_c[NFFT - index])
        source_c[index] = -np.conj(source_w[NFFT - index])
    out_w = positive.copy()
    out_c = negative.copy()
    for t in range(1, HALF + 1):
        for k in range(1, NHALF):
            low = k - t
            if low >= 1:
                out_w[k] -= taps[t] * source_w[low]
                out_c[k] -= taps[t] * source_c[low]
            out_w[k] += taps[t] * source_w[k + t]
            out_c[k] += taps[t] * source_c[k + t]
    return out_w, out_c


def residual(map_w, map_c, power):
    identity = np.zeros((NHALF, NHALF - 1))
    identity[1:, :] = np.eye(NHALF - 1)
    error = (np.abs(map_w - identity) ** 2 + np.abs(map_c) ** 2) @ power[1:]
    out = np.zeros(NHALF)
    out[1:] = error[1:] / power[1:]
    return out


def build_tables(aco):
    taps = coefficients()
    k = np.arange(NHALF)
    active = (k % 2 == 1) if aco else (k >= 1)
    power = np.where(active, 1.0, EVEN_ACO if aco else 0.0)
    power[0] = 0.0
    data = []
    header = np.zeros(NHALF)
    for sign in (1, -1):
        rate = sign * RATE
        positive, negative = drift_maps(rate)
        left = residual(*corrected_maps(positive, negative, rate, taps), power) / rate ** 2
        raw = residual(positive, negative, power) / rate ** 2
        data.append(np.where(active, np.floor(SCALE * left + 0.5), 0).astype(int))
        header = np.maximum(header, left + raw)
        print(f"  rate {sign * 100:+d} ppm: residual {10 * np.log10(left[active].max() * rate ** 2):.1f} dB worst, "
              f"{10 * np.log10(left[401] * rate ** 2):.1f} dB at k = 401, "
              f"header {10 * np.log10(header[active].max() * rate ** 2):.1f} dB worst")
    header = np.where(active, np.floor(SCALE * header + 0.5), 0).astype(int)
    return data, header


def check_rates(aco, data):
    """Print the table against the exact residual at other rates."""
    taps = coefficients()
    k = np.arange(NHALF)
    active = (k % 2 == 1) if aco else (k >= 1)
    power = np.where(active, 1.0, EVEN_ACO if aco else 0.0)
    power[0] = 0.0
    for ppm in (50.0, -50.0, 120.0, -120.0):
        rate = ppm * 1e-6
        positive, negative = drift_maps(rate)
        exact = residual(*corrected_maps(positive, negative, rate, taps), power)
        table = data[0 if ppm > 0 else 1] / SCALE * rate ** 2
        ratio = 10.0 * np.log10(table[active] / exact[active])
        print(f"  {ppm:+.0f} ppm: table from {ratio.min():+.2f} to {ratio.max():+.2f} dB of the exact residual")


def write_function(lines, name, values):
    lines.append(f"function automatic [{WIDTH - 1}:0] {name};")
    lines.append("  input [9:0] index;")
    lines.append("  begin")
    lines.append("    case (index)")
    for index, value in enumerate(values):
        if value:
            lines.append(f"      10'd{index}: {name} = {WIDTH}'d{value};")
    lines.append(f"      default: {name} = {WIDTH}'d0;")
    lines.append("    endcase")
    lines.append("  end")
    lines.append("endfunction")
    lines.append("")


def interp_table():
    path = os.path.join(ROOT, "rtl", "pvl_eq_interp_table.vh")
    values = [0] * NHALF
    with open(path) as handle:
        for line in handle:
            if ": interp_error = " in line and "default" not in line:
                index, value = line.strip().rstrip(";").split(": interp_error = ")
                values[int(index.split("'d")[1])] = int(value.split("'d")[1])
    return values


def main():
    interp = interp_table()
    lines = ["// Generated by scripts/gen_leak_residual.py, do not edit", ""]
    for aco in (False, True):
        build = "aco" if aco else "dco"
        print(f"computing the drift leakage left per subcarrier, {build.upper()} build")
        data, header = build_tables(aco)
        check_rates(aco, data)
        # Keep the sum with the interpolation table within 24 bits
        for value in list(data[0]) + list(data[1]) + list(header):
            assert 0 <= value < (1 << WIDTH)
        for k in range(NHALF):
            assert interp[k] + max(data[0][k], data[1][k]) < (1 << WIDTH)
        write_function(lines, f"leak_residual_{build}", list(data[0]) + list(data[1]))
        write_function(lines, f"header_drift_{build}", list(header))
    path = os.path.join(ROOT, "rtl", "pvl_eq_leak_table.vh")
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    print(f"wrote {path}")


if __name__ == "__main__":
    main()
