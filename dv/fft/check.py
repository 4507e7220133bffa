"""Check the recorded FFT output against NumPy and the expected framing and counts."""
import json
import pathlib
import sys

import numpy as np

N = 4096
SQNR_MIN_DB = 50.0
ERROR_MAX_LSB = 1.0


def bit_reversed(n):
    return int(format(n, "012b")[::-1], 2)


def read_output(path):
    blocks, current, counts, anchors = [], None, None, []
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields[0] == "ANCHOR":
            # the number of blocks already out, to place the pulse in the stream
            anchors.append(len(blocks))
            continue
        if fields[0] == "RESET":
            current = None
            continue
        if fields[0] == "COUNTS":
            counts = (int(fields[1]), int(fields[2]))
            continue
        (first, last, inverse, disc, partial, re, im, index, gen, frame, symbol,
         exponent) = map(int, fields)
        if first:
            current = {"inverse": inverse, "disc": disc, "partial": partial,
                       "tag": [gen, frame, symbol], "exponent": exponent,
                       "bins": np.zeros(N, complex), "seen": []}
        current["bins"][index] = re + 1j * im
        current["seen"].append(index)
        fields_now = (inverse, disc, partial, exponent)
        if fields_now != tuple(current[k] for k in ("inverse", "disc", "partial", "exponent")):
            raise SystemExit("block fields change inside a block")
        if last:
            blocks.append(current)
            current = None
    return blocks, counts, anchors


def main():
    folder = pathlib.Path(sys.argv[1])
    expected = json.loads((folder / "expected.json").read_text())
    blocks, counts, anchors = read_output(folder / "out.txt")
    if counts is None:
        raise SystemExit("no final counts")
    failures = []
    order = [bit_reversed(n) for n in range(N)]
    position = 0
    skipped = 0
    worst = None
    for want in expected["blocks"]:
        data = np.array(want["re"]) + 1j * np.array(want["im"])
        reference = N * np.fft.ifft(data) if want["inverse"] else np.fft.fft(data)
        got = blocks[position] if position < len(blocks) else None
        tag_ok = got is not None and (want["inverse"] or got["tag"] == want["tag"])
        if got is None or not tag_ok or got["inverse"] != want["inverse"]:
            if want["optional"]:
                skipped += 1
                continue
            failures.append(f"block {want['tag']} inverse={want['inverse']} missing")
            continue
        position += 1
        label = f"{'inverse' if want['inverse'] else 'forward'} {want['tag']}"
        label += " partial" if want["partial"] else ""
        if got["seen"] != order:
            failures.append(f"{label}: bins not in bit-reversed order")
        if got["exponent"] != want["exponent"]:
            failures.append(f"{label}: exponent {got['exponent']} expected {want['exponent']}")
        if bool(got["disc"]) != want["disc"]:
            failures.append(f"{label}: disc {got['disc']} expected {int(want['disc'])}")
        if bool(got["partial"]) != want["partial"]:
            failures.append(f"{label}: partial {got['partial']} expected {int(want['partial'])}")
        value = got["bins"] * 2.0 ** got["exponent"]
        signal = np.sum(np.abs(reference) ** 2)
        noise = np.sum(np.abs(value - reference) ** 2)
        if signal == 0:
            if noise != 0:
                failures.append(f"{label}: zero block gave nonzero bins")
            print(f"{label}: exponent {got['exponent']} zero block exact")
            continue
        sqnr = 10 * np.log10(signal / max(noise, 1e-30))
        # error RMS in output LSBs, the bound for blocks too weak to reach the SQNR
        error_lsb = np.sqrt(noise / N) / 2.0 ** got["exponent"]
        print(f"{label}: exponent {got['exponent']} SQNR {sqnr:.1f} dB, error {error_lsb:.2f} LSB RMS")
        if want["sqnr"]:
            worst = sqnr if worst is None else min(worst, sqnr)
            if sqnr < SQNR_MIN_DB:
                failures.append(f"{label}: SQNR {sqnr:.1f} dB below {SQNR_MIN_DB} dB")
        if sqnr < SQNR_MIN_DB and error_lsb > ERROR_MAX_LSB:
            failures.append(f"{label}: error {error_lsb:.2f} LSB RMS above {ERROR_MAX_LSB}")
    if position != len(blocks):
        failures.append(f"{len(blocks) - position} unexpected output blocks")
    discards = expected["discards"]
    if counts[1] != discards:
        failures.append(f"discard count {counts[1]} expected {discards}")
    # One re-anchor pulse for each first sample after a re-anchor that finds no
    # marked block pending, ahead of the block that it marks
    if len(anchors) != expected["anchors"]:
        failures.append(f"{len(anchors)} re-anchor pulses expected {expected['anchors']}")
    marked = [n for n, block in enumerate(blocks) if block["disc"] and not block["inverse"]]
    for pulse, block_index in zip(anchors, marked):
        if pulse > block_index:
            failures.append(f"re-anchor pulse after its marked block {block_index}")
    if len(marked) > len(anchors):
        failures.append(f"{len(marked)} marked blocks for {len(anchors)} re-anchor pulses")
    print(f"re-anchor pulses {len(anchors)}, marked blocks {len(marked)}")
    print(f"blocks {position}, optional blocks absent {skipped}, saturations {counts[0]}, "
          f"discards {counts[1]}, worst SQNR {worst if worst is None else round(worst, 1)} dB")
    for failure in failures:
        print("FAIL", failure)
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
