"""Compare the derotator's recorded output with a floating-point model."""
import json
import pathlib
import sys

import numpy as np

PHASE_MOD = 1 << 48
LATENCY = 27
GAIN = 32760 / 32768
SAMPLE_MAX = 32767
SAMPLE_MIN = -32768
ROUND_ERROR = 0.6  # LSB per component, output rounding and CORDIC residual
NCO_ERROR = 1.25 / 32768  # per unit of input magnitude, cos and sin quantization
MIN_SFDR_DB = 80.0
MAX_GAIN_ERROR_DB = 0.01


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def word_value(word):
    """Unknown bits read as -1, which no check accepts."""
    return -1 if any(c in "xXzZ" for c in word) else int(word, 16)


def load(path, count):
    rows = [[word_value(word) for word in line.split()] for line in open(path)]
    return np.array(rows, dtype=object).reshape(-1, count)


def model(stim):
    """Expected output per cycle index, None where no valid slot is due."""
    cycles = len(stim)
    phase = 0
    held = 0
    expected = [None] * (cycles + LATENCY + 64)
    reset_cycles = [c for c in range(cycles) if stim[c][0] == 0]
    killed_until = -1
    reset_marks = np.zeros(cycles + LATENCY + 1, dtype=bool)
    for c in reset_cycles:
        reset_marks[c] = True
    for cycle in range(cycles):
        rst, valid, gap, i, q, t, fcw, delay, loop, load_cmd, value, update, sw = stim[cycle]
        if rst == 0:
            phase = 0
            held = 0
            continue
        # The loop word is held from its update; a switch slot clears it for itself
        # and later slots unless an update comes in the same cycle.
        if update:
            held = loop
        elif sw:
            held = 0
        if load_cmd:
            phase = value
        this_phase = phase
        if valid:
            phase = (phase + fcw + held) % PHASE_MOD
        # A reset while the slot is in flight removes it
        if reset_marks[cycle:cycle + LATENCY].any():
            continue
        if not valid:
            continue
        x = complex(signed(i, 16), signed(q, 16))
        y = x * np.exp(-2j * np.pi * this_phase / PHASE_MOD) * GAIN
        expected[cycle + LATENCY] = dict(y=y, gap=gap, sw=sw, t=t, fcw=fcw, delay=delay,
                                         cycle=cycle)
    del killed_until
    return expected


def clamp(value):
    return min(max(value, SAMPLE_MIN), SAMPLE_MAX)


def main():
    folder = pathlib.Path(sys.argv[1])
    meta = json.loads((folder / "meta.json").read_text())
    stim = load(folder / "stim.txt", 13)
    out = load(folder / "out.txt", 9)
    expected = model(stim)
    resets = [c for c in range(len(stim)) if stim[c][0] == 0]
    last_reset = resets[-1] if resets else -1
    errors = []
    sat_low = 0
    sat_high = 0
    got = []
    max_error = 0.0
    for index in range(len(out)):
        valid, gap, i, q, t, fcw, delay, _, sw = out[index]
        want = expected[index] if index < len(expected) else None
        if want is None:
            if valid != 0:
                errors.append(f"cycle {index}: unexpected valid slot")
            continue
        if valid != 1:
            errors.append(f"cycle {index}: slot of input cycle {want['cycle']} missing")
            continue
        if (gap, sw, t, fcw, delay) != (want["gap"], want["sw"], want["t"], want["fcw"],
                                        want["delay"]):
            errors.append(f"cycle {index}: tag fields differ")
        y = want["y"]
        ri, rq = y.real, y.imag
        sure = abs(ri) > SAMPLE_MAX + 1 or abs(rq) > SAMPLE_MAX + 1
        maybe = abs(ri) > SAMPLE_MAX - 1 or abs(rq) > SAMPLE_MAX - 1
        if index > last_reset:
            sat_low += sure
            sat_high += maybe
        di = signed(i, 16) - clamp(ri)
        dq = signed(q, 16) - clamp(rq)
        if not maybe:
            max_error = max(max_error, abs(di), abs(dq))
        bound = ROUND_ERROR + NCO_ERROR * abs(y) / GAIN
        if abs(di) > bound + 0.5 * maybe or abs(dq) > bound + 0.5 * maybe:
            errors.append(f"cycle {index}: data {signed(i, 16)},{signed(q, 16)} expected {ri:.2f},{rq:.2f}")
        got.append(complex(signed(i, 16), signed(q, 16)))
    # Flags of every output slot, valid or not: those of the input slot if it
    # survived, and zero for a slot that a reset removed or never entered
    flag_errors = 0
    for index in range(len(out)):
        source = index - LATENCY
        kept = 0 <= source < len(stim) and stim[source][0] == 1 and \
            not any(stim[c][0] == 0 for c in range(source, min(source + LATENCY, len(stim))))
        want = (stim[source][2], stim[source][12]) if kept else (0, 0)
        if (out[index][1], out[index][8]) != want:
            flag_errors += 1
            if flag_errors <= 5:
                errors.append(f"cycle {index}: gap and switch flags {out[index][1]},{out[index][8]} "
                              f"expected {want[0]},{want[1]}")
    print(f"flag errors {flag_errors}")
    sat_count = out[-1][7]
    print(f"{len(got)} slots compared, max error {max_error:.3f} LSB outside saturation, saturations {sat_count} "
          f"(model {sat_low}..{sat_high})")
    if not sat_low <= sat_count <= sat_high:
        errors.append(f"saturation count {sat_count} outside {sat_low}..{sat_high}")
    if not got:
        errors.append("no output slots")

    if meta["case"] == "tone":
        # Spectrum of the last FFT_LEN outputs
        fft_len = meta["fft_len"]
        block = np.array(got[-fft_len:])
        spectrum = np.abs(np.fft.fft(block)) / fft_len
        bin_out = (meta["bin_in"] - meta["bin_fcw"]) % fft_len
        peak = spectrum[bin_out]
        gain_db = 20 * np.log10(peak / meta["amplitude"])
        others = np.delete(spectrum, bin_out)
        sfdr_db = 20 * np.log10(peak / others.max())
        print(f"tone: output bin {bin_out}, gain {gain_db:+.4f} dB, SFDR {sfdr_db:.1f} dBc, "
              f"strongest other bin {int(np.argmax(spectrum * (np.arange(fft_len) != bin_out)))}")
        if abs(gain_db) > MAX_GAIN_ERROR_DB:
            errors.append(f"gain error {gain_db:.4f} dB")
        if sfdr_db < MIN_SFDR_DB:
            errors.append(f"SFDR {sfdr_db:.1f} dBc below {MIN_SFDR_DB}")

    for line in errors[:20]:
        print(line)
    if errors:
        print(f"FAIL: {len(errors)} errors")
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
