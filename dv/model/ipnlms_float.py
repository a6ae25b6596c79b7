#!/usr/bin/env python3
"""Floating-point IPNLMS against the fixed-point ERLE."""

import argparse
import re
import sys

import numpy as np
from scipy.signal import lfilter

MODE_ADAPT = 0
MODE_CLEAR = 1
MODE_HOLD = 2
MODE_HOLD_ZERO = 3

WINDOW_MS = 10
TOLERANCE_DB = 1.0
COEF_SCALE = 2.0**23
REGISTER_SCALE = 65536.0
SAMPLE_MIN = -32768.0
SAMPLE_MAX = 32767.0

HEADER = re.compile(
    r"#\s*channel\s+(\d+)\s+wideband\s+(\d+)\s+taps\s+(\d+)\s+mu\s+(\d+)\s+ka\s+(\d+)"
    r"\s+delta\s+(\d+)\s+eps\s+(\d+)"
)


class DumpError(Exception):
    pass


def read_dump(path):
    header = None
    with open(path) as handle:
        for line in handle:
            if line.startswith("#"):
                match = HEADER.match(line.strip())
                if match:
                    header = [int(field) for field in match.groups()]
                    break
    if header is None:
        raise DumpError(f"{path}: no '# channel ... eps ...' header line")
    channel, wideband, taps, mu, ka, delta, eps = header

    data = np.loadtxt(path, comments="#", ndmin=2)
    if data.shape[0] == 0:
        raise DumpError(f"{path}: no samples")
    if data.shape[1] == 7:
        raise DumpError(f"{path}: no mu_eff column, the float IPNLMS needs the step of every "
                        f"sample in 8 columns 'n x d echo noise e mode mu_eff'")
    if data.shape[1] != 8:
        raise DumpError(f"{path}: expected 8 columns 'n x d echo noise e mode mu_eff'")
    index = data[:, 0].astype(np.int64)
    if np.any(np.diff(index) != 1):
        raise DumpError(f"{path}: sample numbers are not consecutive")
    mode = data[:, 6].astype(np.int64)
    if np.any((mode < MODE_ADAPT) | (mode > MODE_HOLD_ZERO)):
        raise DumpError(f"{path}: mode outside 0 to 3")
    step = data[:, 7].astype(np.int64)
    if np.any((step < 0) | (step > 0xFFFF)):
        raise DumpError(f"{path}: mu_eff outside 0 to 65535")

    return {
        "channel": channel,
        "wideband": wideband,
        "taps": taps,
        "mu": mu,
        "ka": ka,
        "delta": delta,
        "eps": eps,
        "x": data[:, 1],
        "d": data[:, 2],
        "echo": data[:, 3],
        "noise": data[:, 4],
        "e": data[:, 5],
        "mode": mode,
        "step": step,
    }


def run_ipnlms(dump):
    """Return the float error as Sout would carry it, with the dump's pass modes and steps."""
    taps = dump["taps"]
    x = dump["x"]
    d = dump["d"]
    mode = dump["mode"]
    step = dump["step"] / REGISTER_SCALE
    uniform_gain = (dump["ka"] / REGISTER_SCALE) / taps
    proportional_gain = 2.0 * (1.0 - dump["ka"] / REGISTER_SCALE)
    delta = float(dump["delta"])
    eps = 2.0 * dump["eps"] / COEF_SCALE

    # History is empty at the first sample of the dump
    padded = np.concatenate((np.zeros(taps), x))
    h = np.zeros(taps)
    output = np.zeros(len(x))
    previous_error = 0.0
    previous_step = 0.0

    for n in range(len(x)):
        current = padded[n + 1:n + taps + 1][::-1]

        # Update with the error, step and regressor of the previous sample
        if mode[n] == MODE_ADAPT:
            regressor = padded[n:n + taps][::-1]
            magnitude = np.abs(h)
            gain = uniform_gain + proportional_gain * magnitude / (2.0 * magnitude.sum() + eps)
            norm = np.dot(gain, regressor * regressor) + delta
            h += (previous_step * previous_error / norm) * gain * regressor
        elif mode[n] == MODE_CLEAR:
            h[:] = 0.0

        estimate = 0.0 if mode[n] in (MODE_CLEAR, MODE_HOLD_ZERO) else np.dot(h, current)
        previous_error = d[n] - estimate
        previous_step = step[n]

        # Round the output to a whole sample. The update above keeps the unrounded error.
        rounded = min(max(np.floor(estimate + 0.5), SAMPLE_MIN), SAMPLE_MAX)
        output[n] = min(max(d[n] - rounded, SAMPLE_MIN), SAMPLE_MAX)

    return output


def step_counts(dump):
    """Each mu_eff that an adapting pass used, with its number of passes."""
    used = dump["step"][:-1][dump["mode"][1:] == MODE_ADAPT]
    values, counts = np.unique(used, return_counts=True)
    if len(values) == 0:
        return "none"
    return ", ".join(f"0x{value:04X} on {count}" for value, count in zip(values, counts))


def window_sums(values, length):
    sums = lfilter(np.ones(length), 1.0, values)
    return sums[length - 1::length]


def erle_db(echo_power, residual_power):
    with np.errstate(divide="ignore"):
        return 10.0 * np.log10(echo_power / np.maximum(residual_power, 1e-30))


def check_channel(path, args):
    dump = read_dump(path)
    channel = dump["channel"]
    rate = 16000 if dump["wideband"] else 8000
    length = rate * WINDOW_MS // 1000
    count = len(dump["x"]) // length
    if count == 0:
        raise DumpError(f"{path}: fewer samples than one {WINDOW_MS} ms window")

    print(f"channel {channel}: {len(dump['x'])} samples, {dump['taps']} taps, running float IPNLMS",
          flush=True)
    print(f"channel {channel}: steps of the adapting passes {step_counts(dump)}", flush=True)
    float_output = run_ipnlms(dump)

    echo_power = window_sums(dump["echo"] ** 2, length)[:count]
    fixed_power = window_sums((dump["e"] - dump["noise"]) ** 2, length)[:count]
    float_power = window_sums((float_output - dump["noise"]) ** 2, length)[:count]
    fixed_erle = erle_db(echo_power, fixed_power)
    float_erle = erle_db(echo_power, float_power)

    failed = []
    undefined = []
    worst = 0.0
    worst_window = -1
    for window in range(count):
        start_ms = window * WINDOW_MS
        if echo_power[window] == 0.0:
            undefined.append(window)
            if not args.summary:
                print(f"  ch {channel} window {window:4d} {start_ms:6d} ms  no echo, ERLE undefined")
            continue
        difference = abs(fixed_erle[window] - float_erle[window])
        if difference > worst:
            worst = difference
            worst_window = window
        bad = difference > TOLERANCE_DB
        if bad:
            failed.append(window)
        if bad or not args.summary:
            flag = "  OVER 1 dB" if bad else ""
            print(f"  ch {channel} window {window:4d} {start_ms:6d} ms  "
                  f"fixed {fixed_erle[window]:7.2f} dB  float {float_erle[window]:7.2f} dB  "
                  f"diff {difference:5.2f}{flag}")

    compared = count - len(undefined)
    verdict = "FAIL" if failed or compared == 0 else "PASS"
    final = f"fixed {fixed_erle[-1]:.2f} dB float {float_erle[-1]:.2f} dB"
    note = ""
    if undefined:
        note = f", {len(undefined)} windows without echo not compared (first {undefined[0]})"
    if failed:
        note += f", over 1 dB in windows {failed[:10]}{' ...' if len(failed) > 10 else ''}"
    if compared == 0:
        note += ", no window had echo"
    print(f"channel {channel} {verdict}: {compared} of {count} windows compared, "
          f"max diff {worst:.2f} dB at window {worst_window}, last window {final}{note}",
          flush=True)
    return verdict == "PASS", worst, compared


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dumps", nargs="+", metavar="DUMP")
    parser.add_argument("--summary", action="store_true",
                        help="print only failing windows and the channel summaries")
    parser.add_argument("--expect", type=int, default=0,
                        help="number of channel dumps that must be present")
    args = parser.parse_args()

    passed = 0
    failed = 0
    worst = 0.0
    compared = 0
    for path in args.dumps:
        try:
            ok, channel_worst, channel_compared = check_channel(path, args)
            worst = max(worst, channel_worst)
            compared += channel_compared
        except (DumpError, OSError, ValueError) as error:
            print(f"{path}: cannot check: {error}", flush=True)
            ok = False
        if ok:
            passed += 1
        else:
            failed += 1

    print(f"ipnlms_float: largest difference {worst:.2f} dB over {compared} compared windows")
    print(f"ipnlms_float: {passed} passed, {failed} failed")
    if args.expect and len(args.dumps) != args.expect:
        print(f"ipnlms_float: FAILED, {len(args.dumps)} dumps where {args.expect} are expected")
        return 1
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
