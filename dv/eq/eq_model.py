#!/usr/bin/env python3
"""Stimulus and floating-point reference for the equalizer testbench."""
import argparse
import pathlib
import sys

import numpy as np

ACTIVE = 3200
BITS = {0: 2, 1: 4, 2: 6, 3: 8}
NORM = {0: 2.0, 1: 10.0, 2: 42.0, 3: 170.0}


def constellation(modulation):
    """Points and bit labels from the waveform's Gray mapping formulas."""
    q = BITS[modulation]
    points, labels = [], []
    for value in range(1 << q):
        b = [(value >> i) & 1 for i in range(q)]
        s = [1 - 2 * bit for bit in b]
        if modulation == 0:
            re, im = s[0], s[1]
        elif modulation == 1:
            re, im = s[0] * (2 - s[2]), s[1] * (2 - s[3])
        elif modulation == 2:
            re = s[0] * (4 - s[2] * (2 - s[4]))
            im = s[1] * (4 - s[3] * (2 - s[5]))
        else:
            re = s[0] * (8 - s[2] * (4 - s[4] * (2 - s[6])))
            im = s[1] * (8 - s[3] * (4 - s[5] * (2 - s[7])))
        points.append(complex(re, im) / np.sqrt(NORM[modulation]))
        labels.append(b)
    return np.array(points), np.array(labels)


def active_to_bin(a):
    k = a - 1600 if a < 1600 else a - 1599
    return k % 4096


def round_away(value):
    return np.sign(value) * np.floor(np.abs(value) + 0.5)


class Stimulus:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.lines = []
        self.symbols = []

    @staticmethod
    def tail(cfg, reset=0, chain=0, cut=0):
        # cfg holds the tables of both chains, chain 0 first
        return cfg[:4] + [reset, chain, cut] + (cfg[4:] if len(cfg) > 4 else [0, 64, 0, 64])

    def idle(self, count, cfg, cut=0):
        for index in range(count):
            self.lines.append([0] * 14 + self.tail(cfg, cut=cut if index == 0 else 0))

    def reset(self, count, cfg):
        # bins offered during the reset must be ignored
        for _ in range(count):
            self.lines.append([1, 1, 0, 0, 1] + [0] * 9 + self.tail(cfg, reset=1))

    def symbol(self, frame, number, gen, demap, modulation, scale, cfg, quality, gap_prob,
               chain=0, cut_first=0):
        rng = self.rng
        phase = (number - 1) % 4
        points, _ = constellation(modulation)
        mag_log2 = rng.uniform(*quality["h_log2"])
        gain = 2.0 ** mag_log2
        snr_db = rng.uniform(*quality["snr_db"])
        signal = gain * gain
        sigma2 = signal / (2 * 10 ** (snr_db / 10))
        nvar = int(min(max(round(sigma2 * 256), quality.get("nvar_min", 0)), 2**32 - 1))
        taps = rng.normal(size=3) + 1j * rng.normal(size=3)
        freq = np.fft.fft(taps, 4096)[:ACTIVE]
        freq = freq / np.sqrt(np.mean(np.abs(freq) ** 2))
        bins = []
        for a in range(ACTIVE):
            if a > 0 and rng.random() < gap_prob:
                self.idle(int(rng.integers(1, 4)), cfg)
            pilot = int(a % 12 == 3 * phase)
            h = gain * freq[a]
            d = points[rng.integers(len(points))] if not pilot else 4 / 3
            noise = np.sqrt(sigma2) * (rng.normal() + 1j * rng.normal())
            y = h * d + noise
            if quality.get("random_y"):
                y = complex(*rng.integers(-32768, 32768, size=2))
            hi, hq = np.clip(np.round([h.real, h.imag]), -32768, 32767).astype(int)
            yi, yq = np.clip(np.round([y.real, y.imag]), -32768, 32767).astype(int)
            if quality.get("zero_h") and rng.random() < 0.01:
                hi = hq = 0
            line = [1, int(a == 0), int(a == ACTIVE - 1), pilot, demap, yi, yq, hi, hq,
                    nvar, active_to_bin(a), gen, frame, number] + self.tail(
                        cfg, chain=chain, cut=cut_first if a == 0 else 0)
            self.lines.append(line)
            bins.append((len(self.lines) - 1, line))
            if quality.get("cut_at") == a:
                break
        self.symbols.append(dict(frame=frame, number=number, gen=gen, demap=demap,
                                 modulation=modulation, scale=scale, bins=bins, chain=chain,
                                 cut=False))

    def write(self, path):
        with open(path / "stim.txt", "w") as out:
            for line in self.lines:
                out.write(" ".join(str(int(v)) for v in line) + "\n")


def build_chains(stim):
    """Whole symbols of two chains in turn, each chain with its own table, and
    symbols cut at a random bin, the cut on an idle line or on the next first bin."""
    rng = stim.rng
    quality = {"h_log2": (4, 13), "snr_db": (-5, 35)}
    # per chain and table entry: modulation, llr_scale
    tables = [[(0, 64), (2, int(rng.integers(8, 200)))],
              [(3, int(rng.integers(1, 4096))), (1, 64)]]
    cfg = [tables[0][0][0], tables[0][0][1], tables[0][1][0], tables[0][1][1],
           tables[1][0][0], tables[1][0][1], tables[1][1][0], tables[1][1][1]]
    stim.reset(4, cfg)
    pending_cut = 0
    for index in range(16):
        chain = int(rng.integers(0, 2))
        gen = int(rng.integers(0, 2))
        modulation, scale = tables[chain][gen]
        number = int(rng.integers(1, 128))
        cut_at = int(rng.integers(10, 3000)) if index % 3 == 1 else None
        stim.symbol(60 + chain * 100 + index, number, gen, 1, modulation, scale, list(cfg),
                    dict(quality, cut_at=cut_at), 0.01, chain=chain, cut_first=pending_cut)
        if pending_cut:
            # the cut came with this symbol's first bin, so it ends the one before
            stim.symbols[-2]["cut"] = True
        pending_cut = 0
        if cut_at is not None:
            if rng.random() < 0.5:
                stim.idle(int(rng.integers(1, 20)), list(cfg), cut=1)
                stim.symbols[-1]["cut"] = True
            else:
                pending_cut = 1
        else:
            stim.idle(int(rng.integers(0, 30)), list(cfg))
    stim.idle(40, list(cfg))
    return stim


def build(case, seed):
    stim = Stimulus(seed)
    rng = stim.rng
    if case == "chains":
        return build_chains(stim)
    stim.reset(4, [0, 64, 0, 64])
    quality = {"h_log2": (4, 13), "snr_db": (-5, 35)}
    gap_prob = 0.02
    if case == "saturation":
        quality = {"h_log2": (9, 14.5), "snr_db": (25, 60), "zero_h": True}
    if case == "extremes":
        quality = {"h_log2": (0, 14.5), "snr_db": (-20, 60), "random_y": True, "zero_h": True}
    frames = []
    if case == "modchange":
        plan = [(3, 0), (0, 3), (2, 1), (1, 2)]
    else:
        plan = [(m, m) for m in range(4)]
    # Each frame: (modulation, llr_scale); the table entry of the next frame is
    # loaded before the last symbols of the current one are equalized.
    cfg = [0, 64, 0, 64]
    frame = 40
    for index, (modulation, _) in enumerate(plan):
        gen = index % 2
        scale = int(rng.choice([64, int(rng.integers(1, 4096)), int(rng.integers(8, 200))]))
        if case == "saturation":
            scale = int(rng.choice([4095, 2048, 640]))
        cfg[2 * gen] = modulation
        cfg[2 * gen + 1] = scale
        frames.append((frame + index, gen, modulation, scale))
    cfg = [0, 64, 0, 64]
    for index, (frame, gen, modulation, scale) in enumerate(frames):
        cfg[2 * gen], cfg[2 * gen + 1] = modulation, scale
        # a modulation change puts a frame's last symbols next to the first of the next
        count = 3 if case != "modchange" else 4
        for position in range(count):
            number = [1, 2, 3, 126, 127][(position + index) % 5] if case != "modchange" \
                else [1, 2, 126, 127][position]
            demap = 1
            if case == "random" and position == 1 and index == 1:
                demap = 0
            if position == count - 1 and index + 1 < len(frames):
                # the next frame's entry is committed while this frame is still in flight
                nframe, ngen, nmod, nscale = frames[index + 1]
                cfg[2 * ngen], cfg[2 * ngen + 1] = nmod, nscale
            cut = case == "reset" and position == 1
            stim.symbol(frame, number, gen, demap, modulation, scale, list(cfg),
                        dict(quality, cut_at=1500 + 7 * index if cut else None),
                        gap_prob if case != "back2back" else 0.0)
            if cut:
                stim.reset(int(rng.integers(1, 6)), list(cfg))
            elif case != "back2back":
                stim.idle(int(rng.integers(0, 40)), list(cfg))
    stim.idle(40, list(cfg))
    return stim


def reference(stim, latency):
    resets = np.array([line[18] for line in stim.lines] + [0] * (latency + 1))
    expected = []
    for sym in stim.symbols:
        if not sym["demap"]:
            if sym["cut"]:
                expected.append(dict(cut=True))
            continue
        points, labels = constellation(sym["modulation"])
        q = BITS[sym["modulation"]]
        data = [(cycle, b) for cycle, b in sym["bins"] if not b[3]]
        for index, (cycle, b) in enumerate(data):
            # an output seen in a reset cycle is ignored, as downstream is in reset too
            if resets[cycle:cycle + latency + 1].any():
                continue
            yi, yq, hi, hq, nvar = b[5], b[6], b[7], b[8], b[9]
            y = complex(yi, yq)
            g = complex(hi, hq)
            p = abs(g) ** 2
            nv = max(nvar, 1) / 256.0
            x = np.conj(g) * y / (p + nv)
            llr = np.zeros(8)
            terms = np.zeros(8)
            if p > 0:
                xu = np.conj(g) * y / p
                dist = np.abs(xu - points) ** 2
                for i in range(q):
                    d1 = dist[labels[:, i] == 1].min()
                    d0 = dist[labels[:, i] == 0].min()
                    llr[i] = (p / nv) * (d1 - d0) * sym["scale"] / 64.0
                    c1 = points[labels[:, i] == 1][dist[labels[:, i] == 1].argmin()]
                    c0 = points[labels[:, i] == 0][dist[labels[:, i] == 0].argmin()]
                    # size of the two line terms that cancel in the difference
                    terms[i] = (p / nv) * sym["scale"] / 64.0 * (
                        2 * abs(xu) * abs(c0 - c1) + abs(c0) ** 2 + abs(c1) ** 2)
            expected.append(dict(bin=b[10], frame=sym["frame"], symbol=sym["number"],
                                 gen=sym["gen"], first=int(index == 0), last=b[2],
                                 modulation=sym["modulation"], llr=llr, terms=terms,
                                 x=x * 4096, chain=sym["chain"], cut=False))
        if sym["cut"]:
            expected.append(dict(cut=True))
    return expected


def check(directory, expected):
    lines = [line.split() for line in open(directory / "out.txt")]
    errors = []
    # cut markers must sit between the right bins
    marks = [index for index, line in enumerate(lines) if line[0] == "cut"]
    wanted = [index for index, exp in enumerate(expected) if exp["cut"]]
    if marks != wanted:
        errors.append(f"cut markers at output rows {marks[:10]}, expected {wanted[:10]}")
    rows = [list(map(int, line)) for line in lines if line[0] != "cut"]
    expected = [exp for exp in expected if not exp["cut"]]
    if len(rows) != len(expected):
        errors.append(f"{len(rows)} output bins, expected {len(expected)}")
    worst_llr = 0.0
    unclamped = differing = 0
    err_power = sig_power = 0.0
    mismatch_fields = 0
    for row, exp in zip(rows, expected):
        bin_, frame, symbol, gen, first, last, modulation = row[:7]
        llr = np.array(row[7:15])
        xi, xq = row[15], row[16]
        if row[17] != exp["chain"]:
            mismatch_fields += 1
            if mismatch_fields < 5:
                errors.append(f"chain {row[17]} expected {exp['chain']}")
        if (bin_, frame, symbol, gen, first, last, modulation) != (
                exp["bin"], exp["frame"], exp["symbol"], exp["gen"], exp["first"],
                exp["last"], exp["modulation"]):
            mismatch_fields += 1
            if mismatch_fields < 5:
                errors.append(f"fields {row[:7]} expected {[exp[k] for k in ('bin', 'frame', 'symbol', 'gen', 'first', 'last', 'modulation')]}")
        ref = np.clip(round_away(exp["llr"]), -31, 31)
        diff = np.abs(llr - ref)
        worst_llr = max(worst_llr, diff.max())
        inner = (np.abs(ref) < 31) & (np.arange(8) < BITS[exp["modulation"]])
        unclamped += int(inner.sum())
        differing += int((diff[inner] > 0).sum())
        if (diff > 1 + exp["terms"] / 2**13).any():
            if len(errors) < 20:
                errors.append(f"bin {bin_} sym {symbol}: llr {llr.tolist()} ref {exp['llr'].round(2).tolist()}")
        xr = np.clip(exp["x"].real, -32767, 32767)
        xm = np.clip(exp["x"].imag, -32767, 32767)
        err_power += (xi - xr) ** 2 + (xq - xm) ** 2
        sig_power += xr ** 2 + xm ** 2
        # outside the constellation the error grows with |x|^2, because P
        # then keeps fewer significant bits than u after normalization
        tolerance = 1 + abs(exp["x"]) ** 2 / 4096 / 2 ** 15
        if abs(xi - xr) > tolerance or abs(xq - xm) > tolerance:
            if len(errors) < 20:
                errors.append(f"bin {bin_} sym {symbol}: x ({xi},{xq}) ref {exp['x']:.2f}")
    x_db = 10 * np.log10(err_power / sig_power) if sig_power and err_power else -999
    rate = differing / max(unclamped, 1)
    print(f"bins {len(rows)}, worst LLR error {worst_llr} LSB, "
          f"{100 * rate:.3f} % of unclamped LLRs off, x error {x_db:.1f} dB")
    # the unit's own accuracy: rounding differs only next to a half LSB
    if rate > 0.01:
        errors.append(f"{100 * rate:.2f} % of unclamped LLRs differ from the rounded model")
    if x_db > -70:
        errors.append(f"x error {x_db:.1f} dB above -70 dB")
    if len(expected) == 0:
        errors.append("no expected bins")
    for line in errors:
        print("ERROR", line)
    return not errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["gen", "check"])
    parser.add_argument("--case", default="random")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--latency", type=int, default=20)
    args = parser.parse_args()
    directory = pathlib.Path(args.dir)
    directory.mkdir(parents=True, exist_ok=True)
    stim = build(args.case, args.seed)
    if args.command == "gen":
        stim.write(directory)
        return
    sys.exit(0 if check(directory, reference(stim, args.latency)) else 1)


if __name__ == "__main__":
    main()
