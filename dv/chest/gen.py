import argparse
import json
import os

import numpy as np

import chest_model as cm

CASES = ["flat", "twopath", "first", "disc", "mode", "acq", "coef", "keep", "long", "reset", "timing", "overrun", "random",
         "anchor",
         "echo", "ramp", "late", "partial"]


def bitrev(count, bits=12):
    out = np.zeros(count, dtype=int)
    for i in range(count):
        out[i] = int(format(i, "0%db" % bits)[::-1], 2)
    return out


ORDER = bitrev(cm.N)


class Script:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.blocks = []
        self.cfg = {}

    def cmd(self, text):
        self.lines.append(text)

    def block(self, y_dft, gen, frame, symbol, inverse=0, disc=0, count=cm.N, gap=512, partial=0, **meta):
        # Block exponent by the FFT rule: smallest e with S < 2^(15 + e), S the sum of the
        # magnitude bounds of the time samples
        x = np.fft.ifft(y_dft)
        big = np.maximum(np.abs(x.real), np.abs(x.imag))
        small = np.minimum(np.abs(x.real), np.abs(x.imag))
        bound = np.sum(np.round(big) + np.ceil(np.round(small) / 2))
        exponent = 0
        while bound >= 2 ** (15 + exponent):
            exponent += 1
        data = np.round(y_dft / 2 ** exponent)
        data = np.clip(data.real, -32768, 32767) + 1j * np.clip(data.imag, -32768, 32767)
        self.cmd("B %d %d %d %d %d %d %d %d" % (inverse, disc, gen, frame, symbol, exponent, count, partial))
        for n in ORDER[:count]:
            self.lines.append("%d %d %d" % (n, data[n].real, data[n].imag))
        if gap:
            self.cmd("G %d" % gap)
        info = dict(inverse=inverse, disc=disc, gen=gen, frame=frame, symbol=symbol, exponent=exponent,
                    complete=count == cm.N, partial=partial, cfg=dict(self.cfg.get(gen, {})))
        info.update(meta)
        self.blocks.append((info, data))


def channel(paths):
    k = cm.active_to_k(np.arange(3200))
    h = np.zeros(cm.N, dtype=complex)
    for delay, gain in paths:
        h[cm.k_to_bin(k)] += gain * np.exp(-2j * np.pi * k * delay / cm.N)
    return h


def data_symbol(rng, symbol, qam=4):
    x = np.zeros(cm.N, dtype=complex)
    levels = int(np.sqrt(qam))
    points = (2 * np.arange(levels) - levels + 1)
    norm = np.sqrt(np.mean(points ** 2) * 2)
    values = (rng.choice(points, 3200) + 1j * rng.choice(points, 3200)) / norm
    pilots = cm.pilot_set(symbol)
    values[pilots] = cm.PILOT_VALUE[pilots]
    x[cm.active_to_bin(np.arange(3200))] = values
    return x


def received(rng, x, h, snr_db, cpe=0.0, level=1.0):
    """DFT sums of a window at -12 dBFS RMS (times level) in the time domain, no noise for snr_db None."""
    noise = 0.0
    if snr_db is not None:
        noise = np.sqrt(10 ** (-snr_db / 10) / 2) * (rng.standard_normal(cm.N) + 1j * rng.standard_normal(cm.N))
    y = h * x * np.exp(1j * cpe) + noise
    rms = np.sqrt(np.mean(np.abs(np.fft.ifft(y)) ** 2))
    return level * 8192.0 / rms * y


def zero_head(y, head):
    """DFT sums of the same window with its first head samples read as zeros."""
    x = np.fft.ifft(y)
    x[:head] = 0
    return np.fft.fft(x)


def frame(script, rng, gen, frame_no, symbols, h, snr_db=25.0, root=25, cpe_step=0.05, level=1.0,
          qam=4, level_jitter=0.0, mode=cm.MODE_TRACK, first_mode=None, gap=512):
    script.cmd("M %d" % (first_mode if first_mode is not None else mode))
    script.block(received(rng, cm.preamble_x(root), h, snr_db, 0.0, level), gen, frame_no, 0,
                 root=root, mode=first_mode if first_mode is not None else mode, gap=gap)
    script.cmd("M %d" % mode)
    for symbol in range(1, symbols + 1):
        cpe = cpe_step * symbol + rng.uniform(-0.02, 0.02)
        scale = level * 2 ** rng.uniform(-level_jitter, level_jitter)
        script.block(received(rng, data_symbol(rng, symbol, qam), h, snr_db, cpe, scale), gen, frame_no, symbol,
                     mode=mode, cpe=cpe, gap=gap)


def build(case, rng):
    script = Script(rng)
    settings = dict(set=[0, 1], backoff=[128, 128], root=[25, 25], coef=None, truth_timing=None,
                    overrun=0, comb_valid=1, h_tol_db=-40.0, truth_paths={})

    def cfg(gen, root, wiener, backoff):
        script.cmd("F %d %d %d %d" % (gen, root, wiener, backoff))
        script.cfg[gen] = dict(root=root, set=wiener, backoff=backoff)
        settings["root"][gen] = root
        settings["set"][gen] = wiener
        settings["backoff"][gen] = backoff

    if case == "flat":
        cfg(0, 25, 0, 128)
        frame(script, rng, 0, 7, 8, channel([(128, 1.0)]))
    elif case == "twopath":
        cfg(0, 101, 1, 128)
        cfg(1, 1433, 1, 128)
        h = channel([(100, 0.8), (260, 0.6 * np.exp(1j))])
        frame(script, rng, 0, 1, 5, h, root=101, level_jitter=1.0)
        frame(script, rng, 1, 2, 5, h, root=1433, level_jitter=1.0, cpe_step=-0.3)
    elif case == "first":
        cfg(0, 7, 0, 128)
        cfg(1, 1600, 0, 128)
        frame(script, rng, 0, 4, 4, channel([(128, 1.0)]), root=7)
        frame(script, rng, 1, 5, 2, channel([(140, 0.9 * np.exp(2j))]), root=1600, cpe_step=0.4)
    elif case == "disc":
        cfg(0, 33, 0, 128)
        cfg(1, 33, 0, 128)
        h = channel([(128, 1.0)])
        frame(script, rng, 0, 3, 3, h, root=33)
        script.block(received(rng, data_symbol(rng, 4), h, 25.0, 0.1), 0, 3, 4, disc=1, mode=cm.MODE_TRACK)
        script.block(received(rng, data_symbol(rng, 5), h, 25.0, 0.1), 0, 3, 5, mode=cm.MODE_TRACK)
        frame(script, rng, 1, 4, 2, h, root=33)
    elif case == "mode":
        cfg(0, 500, 0, 128)
        cfg(1, 500, 0, 128)
        h = channel([(120, 1.0)])
        frame(script, rng, 0, 9, 2, h, root=500, mode=cm.MODE_SYNC)
        script.cmd("M %d" % cm.MODE_TRACK)
        for symbol in (3, 4):
            script.block(received(rng, data_symbol(rng, symbol), h, 25.0, 0.0), 0, 9, symbol, mode=cm.MODE_TRACK)
        script.cmd("M %d" % cm.MODE_HOLDOVER)
        script.block(received(rng, data_symbol(rng, 5), h, 25.0, 0.0), 0, 9, 5, mode=cm.MODE_HOLDOVER)
        # In HOLDOVER every preamble also feeds acquisition
        frame(script, rng, 1, 10, 2, h, root=500, mode=cm.MODE_HOLDOVER)
    elif case == "acq":
        cfg(0, 1201, 0, 128)
        h = channel([(60, 1.0), (200, 0.5)])
        script.cmd("M %d" % cm.MODE_ACQUIRE)
        script.block(received(rng, cm.preamble_x(1201), h, 20.0), 0, 11, 0, root=1201, mode=cm.MODE_ACQUIRE)
        script.block(received(rng, data_symbol(rng, 1), h, 20.0), 0, 11, 1, inverse=1, disc=1, mode=cm.MODE_ACQUIRE)
        script.block(received(rng, data_symbol(rng, 2), h, 20.0), 0, 11, 2, mode=cm.MODE_ACQUIRE)
        script.cmd("M %d" % cm.MODE_SYNC)
        script.block(received(rng, data_symbol(rng, 3), h, 20.0), 0, 11, 3, mode=cm.MODE_SYNC)
    elif case == "anchor":
        # Frame 3 is taken, the chain is disabled while its preamble pass runs
        # and symbol 1 waits, and a new run takes frame 3 again after the
        # re-anchor. The old run's work must neither initialize the comb nor
        # reach the outputs, so every symbol leaves once.
        cfg(0, 33, 0, 128)
        cfg(1, 47, 0, 128)
        h = channel([(128, 1.0)])
        h_new = channel([(131, 0.9 * np.exp(0.4j))])
        script.cmd("M %d" % cm.MODE_DISABLED)
        script.block(received(rng, cm.preamble_x(33), h, 25.0), 0, 3, 0, gap=0, root=33,
                     mode=cm.MODE_DISABLED, fate="stale")
        script.block(received(rng, data_symbol(rng, 1), h, 25.0), 0, 3, 1, gap=0,
                     mode=cm.MODE_DISABLED, fate="drop")
        script.cmd("A %d" % cm.MODE_SYNC)
        script.cmd("G 90")
        script.cmd("K")
        script.block(received(rng, data_symbol(rng, 2), h, 25.0), 0, 3, 2, mode=cm.MODE_SYNC, fate="drop")
        script.block(received(rng, cm.preamble_x(33), h_new, 25.0), 0, 3, 0, disc=1, root=33, mode=cm.MODE_SYNC)
        script.cmd("M %d" % cm.MODE_TRACK)
        for symbol in (1, 2, 3):
            script.block(received(rng, data_symbol(rng, symbol), h_new, 25.0, 0.05 * symbol), 0, 3, symbol,
                         mode=cm.MODE_TRACK)
        # A re-anchor in TRACK while the pilot engine has symbol 4: it leaves
        # no trace, and the old symbol 5 behind it is dropped too
        script.block(received(rng, data_symbol(rng, 4), h_new, 25.0, 0.2), 0, 3, 4, gap=100,
                     mode=cm.MODE_TRACK, fate="drop")
        script.cmd("K")
        script.cmd("G 412")
        script.block(received(rng, data_symbol(rng, 5), h_new, 25.0, 0.25), 0, 3, 5, mode=cm.MODE_TRACK,
                     fate="drop")
        script.block(received(rng, data_symbol(rng, 6), h_new, 25.0, 0.3), 0, 3, 6, disc=1, mode=cm.MODE_TRACK)
        # A re-anchor while a demapped pass runs: that symbol leaves whole
        frame(script, rng, 1, 4, 1, h, root=47)
        script.block(received(rng, data_symbol(rng, 2), h, 25.0, 0.1), 1, 4, 2, gap=1000,
                     mode=cm.MODE_TRACK, reanchor_after=True)
        script.cmd("K")
        script.cmd("G 512")
        script.block(received(rng, data_symbol(rng, 3), h, 25.0, 0.15), 1, 4, 3, disc=1, mode=cm.MODE_TRACK)
    elif case == "coef":
        cfg(0, 77, 1, 128)
        taps = cm.quantize_q14(cm.wiener_rule(110, 150, 20.0) * np.exp(0.1j))
        settings["coef"] = [[[v.real, v.imag] for v in row] for row in taps]
        for j in range(cm.POSITIONS):
            for t in range(cm.TAPS):
                value = taps[j, t]
                for part, number in ((0, value.real), (1, value.imag)):
                    script.cmd("W %d %d" % ((1 << 9) | (j << 4) | (t << 1) | part, int(round(number * 2 ** 14)) & 0xFFFF))
        frame(script, rng, 0, 12, 4, channel([(128, 1.0), (140, 0.3)]), root=77)
    elif case == "keep":
        # Written coefficients hold through the datapath reset (R) and return to
        # their defaults only with the block reset (Z)
        cfg(0, 77, 1, 128)
        taps = cm.quantize_q14(cm.wiener_rule(110, 150, 20.0) * np.exp(0.1j))
        settings["coef"] = [[[v.real, v.imag] for v in row] for row in taps]
        for j in range(cm.POSITIONS):
            for t in range(cm.TAPS):
                value = taps[j, t]
                for part, number in ((0, value.real), (1, value.imag)):
                    script.cmd("W %d %d" % ((1 << 9) | (j << 4) | (t << 1) | part, int(round(number * 2 ** 14)) & 0xFFFF))
        h = channel([(128, 1.0), (140, 0.3)])
        frame(script, rng, 0, 12, 2, h, root=77)
        script.cmd("G 8000")
        script.cmd("R 16")
        settings["reset_after"] = len(script.blocks)
        frame(script, rng, 0, 14, 3, h, root=77)
        script.cmd("G 8000")
        script.cmd("Z 16")
        settings["defaults_after"] = len(script.blocks)
        frame(script, rng, 0, 16, 3, h, root=77)
    elif case == "long":
        cfg(0, 999, 1, 128)
        cfg(1, 998, 0, 128)
        h = channel([(90, 0.9), (180, 0.4j)])
        frame(script, rng, 0, 20, 40, h, root=999, qam=256, snr_db=30.0, cpe_step=0.01)
        frame(script, rng, 1, 21, 6, h, root=998, qam=256, snr_db=30.0, cpe_step=0.01)
    elif case == "reset":
        cfg(0, 5, 0, 128)
        h = channel([(128, 1.0)])
        frame(script, rng, 0, 13, 3, h, root=5)
        script.block(received(rng, data_symbol(rng, 4), h, 25.0), 0, 13, 4, count=2000, gap=0, mode=cm.MODE_TRACK)
        script.cmd("R 16")
        settings["reset_after"] = len(script.blocks)
        settings["cut"] = [[0, 13, 3], [0, 13, 4]]
        frame(script, rng, 0, 14, 3, h, root=5)
    elif case == "timing":
        cfg(0, 321, 0, 100)
        settings["truth_timing"] = 148 - 100
        settings["centroid"] = {"15": 148.0}
        settings["centroid_tol"] = 0.02
        frame(script, rng, 0, 15, 4, channel([(148, 1.0)]), root=321)
    elif case == "echo":
        # Echoes 40 to 60 samples late, where the 12-bin slope is far from the centroid
        cfg(0, 777, 1, 128)
        cfg(1, 1234, 1, 200)
        near = [(100.25, 1.0), (160.25, 10 ** (-8 / 20) * np.exp(0.7j))]
        far = [(230.6, 1.0), (270.6, 0.5 * np.exp(-2.1j))]
        settings["centroid"] = {"40": cm.centroid(near), "41": cm.centroid(far)}
        settings["centroid_tol"] = 0.05
        frame(script, rng, 0, 40, 2, channel(near), root=777, snr_db=30.0)
        frame(script, rng, 1, 41, 2, channel(far), root=1234, snr_db=30.0)
    elif case == "overrun":
        # Back-to-back blocks: the preamble pass still holds its bank when symbol 2 arrives
        cfg(0, 17, 0, 128)
        frame(script, rng, 0, 16, 6, channel([(128, 1.0)]), root=17, gap=0)
        script.cmd("G 512")
        settings["overrun"] = 1
        settings["dropped"] = [[0, 16, 2]]
    elif case == "random":
        # Short channels go with set 0, channels spread over the prefix with set 1
        for gen, frame_no in ((0, 30), (1, 31), (0, 32), (1, 33)):
            root = int(rng.integers(1, 1601))
            short = bool(rng.integers(0, 2))
            backoff = int(rng.integers(64, 200))
            lo, hi = (backoff - 28, backoff + 28) if short else (0, 480)
            cfg(gen, root, 0 if short else 1, backoff)
            paths = [(float(rng.uniform(lo, hi)), complex(rng.standard_normal(), rng.standard_normal()))
                     for _ in range(int(rng.integers(1, 4)))]
            frame(script, rng, gen, frame_no, int(rng.integers(3, 9)), channel(paths), snr_db=float(rng.uniform(10, 35)),
                  root=root, cpe_step=float(rng.uniform(-0.5, 0.5)), qam=int(rng.choice([4, 16, 64, 256])),
                  level_jitter=0.7)
    elif case == "ramp":
        # A flat channel seen through the window is the backoff ramp alone, so the
        # preamble's comb must hold exp(-j 2 pi k B / 4096) on every entry
        # Set 1 covers the whole prefix, so both ramps stay inside its design band
        for gen, frame_no, backoff, wiener in ((0, 40, 128, 1), (1, 41, 300, 1)):
            cfg(gen, 613 + gen, wiener, backoff)
            settings["truth_paths"][frame_no] = [[backoff, 1.0, 0.0]]
            frame(script, rng, gen, frame_no, 2, channel([(backoff, 1.0)]), snr_db=None, root=613 + gen)
    elif case == "late":
        # The FFT releases a block when the next window is complete. Dropped
        # windows of symbols 9, 25 and 26 hold the blocks of symbols 8 and 24
        # back by one and two periods, so their passes come only 13,824 and
        # 9,216 cycles ahead of the passes of symbols 12 and 28.
        cfg(0, 25, 0, 128)
        h = channel([(140.3, 1.0), (190.0, 0.4 * np.exp(1j))])
        settings["profile"] = dict(threshold=0x1000, frame=7)
        script.cmd("E %d" % settings["profile"]["threshold"])
        script.cmd("M %d" % cm.MODE_TRACK)
        script.cmd("C 7")
        script.block(received(rng, cm.preamble_x(25), h, 25.0), 0, 7, 0, root=25, mode=cm.MODE_TRACK)
        held = {8: 1, 24: 2}
        dropped = {9, 25, 26}
        symbols = [s for s in range(1, 30) if s not in dropped]
        for number, symbol in enumerate(symbols):
            following = symbols[number + 1] if number + 1 < len(symbols) else None
            gap = 512 + 4608 * held.get(following, 0)
            script.block(received(rng, data_symbol(rng, symbol), h, 25.0, 0.05 * symbol), 0, 7, symbol,
                         mode=cm.MODE_TRACK, cpe=0.05 * symbol, gap=gap)
        script.cmd("G 20000")
        script.cmd("C 8")
        script.cmd("G 12000")
    elif case == "partial":
        # After each re-anchor the first block is a preamble whose window head,
        # before the re-anchor, reads as zeros. Its channel differs from the
        # comb's, so a comb written from it would show in the next symbols.
        cfg(0, 211, 0, 128)
        cfg(1, 1013, 0, 128)
        h = channel([(128, 1.0)])
        h_cut = channel([(150, 0.8 * np.exp(-1.1j)), (210, 0.3j)])
        frame(script, rng, 0, 3, 3, h, root=211)
        # Re-anchor into SYNC: the symbols behind the partial preamble read the
        # old comb and are not demapped, even with the mode in TRACK
        script.cmd("G 8000")
        script.cmd("A %d" % cm.MODE_SYNC)
        script.cmd("G 100")
        script.cmd("K")
        script.cmd("G 4608")
        script.block(zero_head(received(rng, cm.preamble_x(1013), h_cut, 25.0, level=0.5), 300), 1, 4, 0,
                     disc=1, partial=1, root=1013, mode=cm.MODE_SYNC)
        script.cmd("M %d" % cm.MODE_TRACK)
        for symbol in (1, 2, 3):
            script.block(received(rng, data_symbol(rng, symbol), h, 25.0, 0.05 * symbol), 1, 4, symbol,
                         mode=cm.MODE_TRACK)
        # The next whole preamble initializes the comb
        frame(script, rng, 0, 5, 2, h_cut, root=211, first_mode=cm.MODE_SYNC)
        # Partial preambles in ACQUIRE and HOLDOVER feed acquisition
        for mode, root, head, bank, frame_no in ((cm.MODE_ACQUIRE, 1013, 700, 1, 6),
                                                 (cm.MODE_HOLDOVER, 211, 1064, 0, 7)):
            script.cmd("G 8000")
            script.cmd("M %d" % mode)
            script.cmd("K")
            script.cmd("G 4608")
            script.block(zero_head(received(rng, cm.preamble_x(root), h, 20.0), head), bank, frame_no, 0,
                         disc=1, partial=1, root=root, mode=mode)
            script.block(received(rng, data_symbol(rng, 1), h_cut, 20.0), bank, frame_no, 1, mode=mode)
        frame(script, rng, 1, 8, 1, h_cut, root=1013, mode=cm.MODE_ACQUIRE)
    else:
        raise ValueError(case)
    return script, settings


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True, choices=CASES)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    script, settings = build(args.case, rng)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "stim.txt"), "w") as handle:
        handle.write("\n".join(script.lines) + "\n")
    blocks = [info for info, _ in script.blocks]
    data = np.array([d for _, d in script.blocks])
    np.save(os.path.join(args.out, "data.npy"), data)
    with open(os.path.join(args.out, "case.json"), "w") as handle:
        json.dump(dict(case=args.case, blocks=blocks, settings=settings), handle)


if __name__ == "__main__":
    main()
