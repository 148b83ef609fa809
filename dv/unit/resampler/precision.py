#!/usr/bin/env python3
import math
import pathlib
import sys

import numpy as np
from scipy import linalg
from scipy.signal import windows

ROOT = pathlib.Path(__file__).resolve().parents[3]
TABLE_PATH = ROOT / "dv/tests/cases/coef_table.hex"

TAPS = 64
PHASES = 128
WORDS = 4096
HISTORY = 31
COEF_BITS = 22
DELTA_BITS = 18
ICOEF_BITS = 23
ACC_BITS = 48
SAMPLE_BITS = 24
COEF_LSB = 2.0 ** -21

SETTLE = 256
MIN_OUTPUTS = 1 << 15
PAD = 8
BAND = (20.0, 20000.0)
SPUR_LOW = 20.0
THDN_TONE = 997.0

# targets hold within 200 ppm, the extremes keep a sanity bound
TARGET_PPM = 200.0
THDN_TARGET = -100.0
SPUR_TARGET = -75.0
THDN_SANITY = -90.0
SPUR_SANITY = -70.0
GAIN_LIMIT_DB = 0.1
CALIBRATION_LEVEL = 10.0 ** (-90.0 / 20.0)


class CheckError(Exception):
    pass


def signed(values, bits):
    values = values & ((1 << bits) - 1)
    return np.where(values >= 1 << (bits - 1), values - (1 << bits), values)


def load_table(path):
    words = []
    for line in path.read_text().splitlines():
        text = line.strip()
        if not text or text.startswith("//"):
            continue
        try:
            words.append(int(text, 16))
        except ValueError as error:
            raise CheckError(f"{path}: unparsed line '{text}'") from error
    if len(words) != WORDS:
        raise CheckError(f"{path}: {len(words)} words, expected {WORDS}")
    words = np.array(words, dtype=np.int64)
    coef = signed(words >> DELTA_BITS, COEF_BITS)
    delta = signed(words, DELTA_BITS)
    return coef, delta


def read_params(path):
    segments = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if len(fields) % 2 or fields[0] != "segment":
            raise CheckError(f"{path}: unparsed line '{line}'")
        pairs = dict(zip(fields[0::2], fields[1::2]))
        try:
            segments.append({
                "segment": int(pairs["segment"]),
                "rate": float(pairs["rate"]),
                "tone": float(pairs["tone"]),
                "ratio": int(pairs["ratio"]),
                "frac0": int(pairs["frac0"]),
                "amplitude": float(pairs["amplitude"]),
                "phase": float(pairs["phase"]),
                "outputs": int(pairs["outputs"]),
            })
        except (KeyError, ValueError) as error:
            raise CheckError(f"{path}: unparsed line '{line}'") from error
    if not segments:
        raise CheckError(f"{path}: no segment")
    return segments


def read_columns(path, columns):
    try:
        data = np.loadtxt(path, dtype=np.int64, ndmin=2)
    except (OSError, ValueError) as error:
        raise CheckError(f"{path}: {error}") from error
    if data.shape[1] != columns:
        raise CheckError(f"{path}: {data.shape[1]} columns, expected {columns}")
    return data


# tap points and weights, as the Resampler arithmetic states them
def tap_points(frac):
    phase = (frac >> 25) & (PHASES - 1)
    phi = (frac >> 9) & 0xFFFF
    taps = np.arange(TAPS)
    point = PHASES * (TAPS - 1 - taps)[None, :] + phase[:, None]
    low = point < WORDS
    address = np.where(low, point, 2 * WORDS - 1 - point)
    weight = np.where(low, phi[:, None], (1 << 16) - phi[:, None])
    return address, weight


def windows_of(inputs, index):
    taps = index[:, None] - HISTORY + np.arange(TAPS)[None, :]
    if taps.min() < 0 or taps.max() >= len(inputs):
        raise CheckError("a tap reads outside the recorded input")
    return inputs[taps]


def fixed_model(window, frac, coef, delta):
    address, weight = tap_points(frac)
    icoef = signed(((coef[address] << 16) + delta[address] * weight) >> 15, ICOEF_BITS)
    acc = signed((window * icoef).sum(axis=1), ACC_BITS)
    rounded = (acc + (1 << 21)) >> 22
    top = (1 << (SAMPLE_BITS - 1)) - 1
    return np.clip(rounded, -top - 1, top)


# the prototype on its 8,193 points, linear between them
def float_model(window, frac, coef, delta):
    peak = coef[WORDS - 1] + delta[WORDS - 1]
    points = np.concatenate([coef, [peak], coef[::-1]]) * COEF_LSB
    position = frac.astype(np.float64) / 2.0 ** 32 * PHASES
    taps = np.arange(TAPS)
    where = PHASES * (TAPS - 1 - taps)[None, :] + position[:, None]
    grid = np.arange(len(points), dtype=np.float64)
    weights = np.interp(where, grid, points)
    return (window.astype(np.float64) * weights).sum(axis=1)


def measure(output, position, segment):
    count = len(output)
    nu = segment["tone"] / segment["rate"]
    theta = 2.0 * math.pi * nu * position + segment["phase"]

    # fit the ideal tone at the output positions, leaving the residual
    basis = np.column_stack([np.cos(theta), np.sin(theta)])
    weights, _, _, _ = linalg.lstsq(basis, output)
    fitted = basis @ weights
    residual = output - fitted
    amplitude = math.hypot(weights[0], weights[1])
    signal_power = amplitude ** 2 / 2.0

    # in-band residual power through a Blackman-Harris window
    window = windows.blackmanharris(count, sym=False)
    spectrum = np.abs(np.fft.rfft(window * residual)) ** 2
    freq = np.fft.rfftfreq(count, 1.0 / segment["rate"])
    band = (freq >= BAND[0]) & (freq <= BAND[1])
    band_power = 2.0 * spectrum[band].sum() / (count * np.sum(window ** 2))
    thdn = 10.0 * math.log10(band_power / signal_power)

    # largest spur, padded so that no tone falls between bins
    padded = np.abs(np.fft.rfft(window * residual, PAD * count)) * 2.0 / window.sum()
    padded_freq = np.fft.rfftfreq(PAD * count, 1.0 / segment["rate"])
    search = padded_freq >= SPUR_LOW
    worst = np.argmax(np.where(search, padded, 0.0))
    spur = 20.0 * math.log10(padded[worst] / amplitude)

    gain = 20.0 * math.log10(amplitude / segment["amplitude"])
    return {
        "gain": gain,
        "thdn": thdn,
        "spur": spur,
        "spur_freq": padded_freq[worst],
        "residual": residual,
        "signal_power": signal_power,
    }


# a known spur on an ideal tone must read back at its level
def calibrate(segment):
    count = MIN_OUTPUTS
    position = 64.0 + np.arange(count) * 1.0002
    nu = segment["tone"] / segment["rate"]
    tone = segment["amplitude"] * np.sin(2.0 * math.pi * nu * position + segment["phase"])
    spur_freq = segment["tone"] + 3217.0
    if spur_freq > BAND[1]:
        spur_freq = segment["tone"] - 3217.0
    spur = segment["amplitude"] * CALIBRATION_LEVEL
    spur *= np.sin(2.0 * math.pi * spur_freq / segment["rate"] * np.arange(count))
    result = measure(tone + spur, position, segment)
    expected = 20.0 * math.log10(CALIBRATION_LEVEL)
    for key in ("thdn", "spur"):
        if abs(result[key] - expected) > 0.5:
            raise CheckError(f"calibration: {key} reads {result[key]:.2f} dB for a spur "
                             f"at {expected:.2f} dB")


def check_segment(outdir, segment, coef, delta):
    number = segment["segment"]
    inputs = read_columns(outdir / f"input_{number}.txt", 1)[:, 0]
    records = read_columns(outdir / f"output_{number}.txt", 3)
    if len(records) != segment["outputs"]:
        raise CheckError(f"segment {number}: {len(records)} outputs, expected {segment['outputs']}")
    if len(records) - SETTLE < MIN_OUTPUTS:
        raise CheckError(f"segment {number}: {len(records) - SETTLE} outputs after settling, "
                         f"at least {MIN_OUTPUTS} needed")

    # the recorded input is the rounded tone
    nu = segment["tone"] / segment["rate"]
    ideal = segment["amplitude"] * np.sin(
        2.0 * math.pi * nu * np.arange(len(inputs)) + segment["phase"])
    input_error = np.abs(inputs - ideal).max()
    if input_error > 0.501:
        raise CheckError(f"segment {number}: input departs from the tone by {input_error:.3f} LSB")

    # positions advance by the ratio from the start fraction
    index = records[:, 0]
    frac = records[:, 1]
    output = records[:, 2]
    fixed = (index << 32) + frac
    steps = np.diff(fixed)
    if fixed[0] & 0xFFFFFFFF != segment["frac0"] or np.any(steps != segment["ratio"]):
        raise CheckError(f"segment {number}: positions do not advance by the ratio")

    window = windows_of(inputs, index)
    mismatches = int(np.count_nonzero(fixed_model(window, frac, coef, delta) != output))
    reference = float_model(window, frac, coef, delta)

    keep = slice(SETTLE, None)
    position = index[keep].astype(np.float64) + frac[keep].astype(np.float64) / 2.0 ** 32
    design = measure(output[keep].astype(np.float64), position, segment)
    floating = measure(reference[keep], position, segment)
    fixed_noise = design["residual"] - floating["residual"]
    fixed_db = 10.0 * math.log10(np.mean(fixed_noise ** 2) / design["signal_power"])

    return {
        "outputs": len(records) - SETTLE,
        "mismatches": mismatches,
        "design": design,
        "float": floating,
        "fixed": fixed_db,
    }


def limits(segment):
    ppm = (segment["ratio"] / 2.0 ** 32 - 1.0) * 1e6
    if abs(ppm) <= TARGET_PPM + 1e-6:
        return ppm, THDN_TARGET, SPUR_TARGET, "target"
    return ppm, THDN_SANITY, SPUR_SANITY, "sanity"


def main():
    if len(sys.argv) != 3:
        print("usage: precision.py OUTDIR NAME", file=sys.stderr)
        return 2
    outdir = pathlib.Path(sys.argv[1])
    name = sys.argv[2]
    failures = []
    try:
        coef, delta = load_table(TABLE_PATH)
        segments = read_params(outdir / "params.txt")
        calibrate(segments[0])
        print(f"{'rate':>7} {'ppm':>8} {'tone':>7} {'gain dB':>8} {'THD+N':>7} {'spur':>7} "
              f"{'at Hz':>9} {'float':>7} {'fl spur':>7} {'fixed':>7} {'bits':>5} bound")
        for segment in segments:
            result = check_segment(outdir, segment, coef, delta)
            ppm, thdn_limit, spur_limit, kind = limits(segment)
            design = result["design"]
            floating = result["float"]
            print(f"{segment['rate']:7.0f} {ppm:+8.1f} {segment['tone']:7.0f} "
                  f"{design['gain']:+8.4f} {design['thdn']:7.1f} {design['spur']:7.1f} "
                  f"{design['spur_freq']:9.1f} {floating['thdn']:7.1f} {floating['spur']:7.1f} "
                  f"{result['fixed']:7.1f} {result['mismatches']:5d} {kind}")
            label = f"{segment['tone']:g} Hz at {segment['rate']:g} Hz, {ppm:+.1f} ppm"
            if result["mismatches"]:
                failures.append(f"{label}: {result['mismatches']} outputs differ from the "
                                "fixed-point arithmetic")
            if abs(design["gain"]) > GAIN_LIMIT_DB:
                failures.append(f"{label}: gain {design['gain']:+.4f} dB")
            if segment["tone"] == THDN_TONE and design["thdn"] > thdn_limit:
                failures.append(f"{label}: THD+N {design['thdn']:.1f} dB above "
                                f"{thdn_limit:g} dB ({kind})")
            if design["spur"] > spur_limit:
                failures.append(f"{label}: spur {design['spur']:.1f} dB at "
                                f"{design['spur_freq']:.1f} Hz above {spur_limit:g} dB ({kind})")
    except CheckError as error:
        failures.append(str(error))

    for failure in failures:
        print(f"error: {failure}")
    if failures:
        print(f"FAIL {name}")
        return 1
    print(f"PASS {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
