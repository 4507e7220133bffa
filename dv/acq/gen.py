import argparse
import json
import os
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
from cupref import acq as ref_acq  # noqa: E402
from cupref import waveform as wf  # noqa: E402

import model  # noqa: E402

FS = 400e6
T_ONE = 1 << 16
FRAME_LEN = wf.FRAME_LEN
SYM_LEN = wf.SYM_LEN
RMS = 8192.0
LEAD = 3000          # samples streamed ahead of the gate
TAIL = 28000         # samples streamed after the predicted preamble start
CHAIN_TAIL = 36000   # the same with the FFT and channel estimator in the loop
POST_SPAN = 2300     # last inverse bin to the end of a segment, first-path scan included
FWD_DELAY = 4144     # window end to first forward bin
FINV_GAP = 32        # last forward bin to first o_finv bin
INV_DELAY = 4144     # last o_finv bin to first inverse bin
MODE = dict(disabled=0, acquire=1, sync=2, track=3, holdover=4)


def bitrev12(n):
    return int(f"{n:012b}"[::-1], 2)


BITREV = np.array([bitrev12(p) for p in range(4096)])


def symbol_body(grid):
    spectrum = np.zeros(4096, dtype=complex)
    spectrum[wf.ACTIVE_BIN] = grid
    body = np.fft.ifft(spectrum) * 4096
    return np.concatenate([body[-wf.CP_LEN:], body])


def data_grid(rng, symbol):
    grid = np.zeros(wf.ACTIVE_BINS, dtype=complex)
    bins = wf.data_bins(symbol)
    grid[bins] = ((1 - 2 * rng.integers(0, 2, bins.size)) + 1j * (1 - 2 * rng.integers(0, 2, bins.size))) / np.sqrt(2)
    p = wf.pilots(symbol)
    grid[p] = wf.PILOT_VALUE[p]
    return grid


def pattern_grid(rng):
    """Random QPSK on the preamble's even bins: 2,048-periodic but not the ZC sequence."""
    grid = np.zeros(wf.ACTIVE_BINS, dtype=complex)
    values = np.exp(1j * np.pi / 2 * rng.integers(0, 4, wf.PREAMBLE_A.size) + 1j * np.pi / 4)
    grid[wf.PREAMBLE_A] = np.sqrt(2) * values
    return grid


def transmit(rng, root, before, after, decoy_gain=None):
    """TX samples from `before` symbols ahead of the preamble to `after` symbols after it.

    With decoy_gain, the symbol just ahead of the preamble (symbol 127 of the
    previous frame) is a 2,048-periodic pattern scaled by that gain.
    """
    parts = []
    for s in range(-before, after + 1):
        if s == 0:
            parts.append(symbol_body(wf.preamble_grid(root)))
        elif s == -1 and decoy_gain is not None:
            parts.append(decoy_gain * symbol_body(pattern_grid(rng)))
        else:
            parts.append(symbol_body(data_grid(rng, (s - 1) % 127 + 1)))
    return np.concatenate(parts), before * SYM_LEN


def delayed(x, delay):
    """Band-limited circular delay by a fractional number of samples."""
    f = np.fft.fftfreq(x.size)
    return np.fft.ifft(np.fft.fft(x) * np.exp(-2j * np.pi * f * delay))


def quantize(x):
    q = np.round(x)
    return np.clip(q.real, -32768, 32767).astype(int) + 1j * np.clip(q.imag, -32768, 32767).astype(int)


def block_exponent(block):
    a = np.abs(block.real).astype(np.int64)
    b = np.abs(block.imag).astype(np.int64)
    bound = int(np.sum(np.maximum(a, b) + (np.minimum(a, b) + 1) // 2))
    for e in range(13):
        if bound < 1 << (15 + e):
            return e
    return 12


def fft_block(block, inverse):
    e = block_exponent(block)
    if inverse:
        y = np.fft.ifft(block) * 4096
    else:
        y = np.fft.fft(block)
    return quantize(y / 2.0 ** e), e


def preamble_product(y, root, cfo):
    """Channel estimator's o_finv: Y with the CFO shifted out, times conj(X_0) / 2 on the even active bins."""
    x0 = np.zeros(4096, dtype=complex)
    x0[wf.ACTIVE_BIN] = wf.preamble_grid(root)
    return quantize(ref_acq.shift_bins(y, cfo) * np.conj(x0) / 2)


class Stream:
    def __init__(self):
        self.cols = {name: [] for name in (
            "rst", "mode", "abort", "valid", "gap", "i", "q", "t", "pt",
            "fflags", "fi", "fq", "bflags", "bi", "bq", "bin", "frame", "exp",
            "txv", "txdisc", "txframe", "txsym", "txsample", "pv")}

    def add(self, count, **values):
        for name, col in self.cols.items():
            v = values.get(name, 0)
            if np.isscalar(v):
                col.append(np.full(count, v, dtype=object))
            else:
                assert len(v) == count
                col.append(np.asarray(v, dtype=object))

    def arrays(self):
        return {name: np.concatenate(col) if col else np.zeros(0, dtype=object)
                for name, col in self.cols.items()}


def build_attempt(rng, att, cfg, epoch, frame, tail, spec_root):
    """Samples, truth and port streams of one attempt's segment."""
    window = min(cfg["window"], 1000)
    backoff = cfg["backoff"]
    d_pred = att.get("d_pred", 52_000)
    predicted = epoch + frame * FRAME_LEN + d_pred
    tau = att["tau"]
    taps = att.get("taps", [(0.0, 1.0)])
    cfo = att.get("cfo_hz", 0.0) / FS
    snr = 10 ** (att.get("snr_db", 15.0) / 10)
    root = att.get("root", spec_root)

    first = -window - LEAD
    count = tail - first
    u = np.arange(first, first + count)
    if att.get("noise_only"):
        signal = np.zeros(count, dtype=complex)
    else:
        tx, origin = transmit(rng, root, before=3, after=9, decoy_gain=att.get("decoy_gain"))
        rx = np.zeros(tx.size, dtype=complex)
        for delay, gain in taps:
            rx += gain * delayed(tx, tau + delay)
        signal = rx[origin + u]
        if att.get("pattern"):
            pat = att["pattern"]
            body = symbol_body(pattern_grid(rng))
            ext = np.zeros(tx.size, dtype=complex)
            start = origin + int(np.floor(pat["offset"]))
            ext[start:start + SYM_LEN] = body
            ext = delayed(ext, pat["offset"] - np.floor(pat["offset"])) * pat["gain"]
            ext *= np.exp(2j * np.pi * pat["cfo_hz"] / FS * np.arange(tx.size))
            signal = signal + ext[origin + u]
        signal = signal * np.exp(1j * (2 * np.pi * cfo * u + rng.uniform(0, 2 * np.pi)))
    sig_power = np.mean(np.abs(signal) ** 2) if np.any(signal) else 0.0
    if sig_power > 0:
        signal *= RMS / np.sqrt(sig_power * (1 + 1 / snr))
        noise_rms = RMS / np.sqrt(1 + snr)
    else:
        noise_rms = RMS
    noise = noise_rms / np.sqrt(2) * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    if att.get("silent"):
        signal, noise = np.zeros(count, dtype=complex), np.zeros(count, dtype=complex)
    samples = quantize(signal + noise)

    power = np.array([abs(g) ** 2 for _, g in taps])
    delays = np.array([d for d, _ in taps], dtype=float)
    centroid = float(np.sum(power * delays) / power.sum())
    kept = power >= cfg["fp_threshold"] / 65536.0 * power.max()
    first_path = float(np.min(delays[kept]))
    truth = dict(frame=frame, predicted=predicted, tau=tau, centroid=tau + centroid,
                 first_path=tau + first_path, cfo=cfo, snr_db=att.get("snr_db", 15.0), root=root)
    return samples, u, predicted, truth


def default_timing_tol(att, backoff):
    """First-path error allowed against the channel, in samples.

    A preamble that starts more than B samples early or 512 - B late leaves
    part of a data symbol in the FFT window, which costs about 0.4 samples
    RMS at 15 dB. What the bin shift leaves of the CFO's effect is covered by
    a quarter sample above 8 kHz.
    """
    cfo = abs(att.get("cfo_hz", 0.0))
    tol = 0.5 if -backoff <= att["tau"] <= 512 - backoff else 2.0
    if cfo > 8e3:
        tol += 0.25
    if len(att.get("taps", [[0, 1]])) > 1:
        tol += 0.5
    return tol


def play(args):
    spec = json.loads(pathlib.Path(args.case).read_text())
    rng = np.random.default_rng(args.seed)
    cfg = dict(window=1000, ac_threshold=0x4CCD, peak_threshold=0x1000, agree_tol=16, backoff=128,
               fp_threshold=0x1000)
    cfg.update(spec.get("cfg", {}))
    epoch = (0x0123_4567 << 20) + int(rng.integers(0, 1 << 20))
    frame0 = int(rng.integers(0, 60000))
    stream = Stream()
    reset_cycles = spec.get("reset_cycles", 6)
    stream.add(reset_cycles, rst=0, mode=MODE["acquire"])
    cycle = reset_cycles
    attempts = []
    invalid_rate = spec.get("invalid_rate", 0.01)
    gap_rate = spec.get("gap_rate", 0.005)
    for index, att in enumerate(spec["attempts"]):
        frame = frame0 + index
        samples, u, predicted, truth = build_attempt(rng, att, cfg, epoch, frame,
                                                     CHAIN_TAIL if spec.get("chain") else TAIL,
                                                     spec.get("root", 25))
        mode = MODE[att.get("mode", spec.get("mode", "acquire"))]

        # slots: invalid slots carry no sample, gap slots carry zero
        n = len(samples)
        slots = []
        k = 0
        while k < n:
            if rng.random() < invalid_rate:
                slots.append(-1)
            else:
                slots.append(k)
                k += 1
        slots = np.array(slots)
        count = slots.size
        valid = (slots >= 0).astype(int)
        gap = np.zeros(count, dtype=int)
        gap[(slots >= 0) & (rng.random(count) < gap_rate)] = 1
        # an invalid slot repeats the position of the last sample for the prediction
        sample_index = np.maximum.accumulate(np.where(slots >= 0, slots, 0))
        data = np.where(gap == 1, 0, samples[sample_index])
        data = np.where(valid == 1, data, 0)
        # an invalid slot carries the T of the last sample
        t_slot = (predicted + u[sample_index]) * T_ONE
        # The prediction moves to the next frame once the preamble has started,
        # or at moves_at. With valid_from it is marked valid only from that
        # sample on, as after a re-anchor that ends late.
        moves_at = att.get("moves_at", 40)
        pt = np.where(u[sample_index] <= moves_at, predicted, predicted + FRAME_LEN) * T_ONE
        pv = np.ones(count, dtype=int)
        if "valid_from" in att:
            pv[u[sample_index] < att["valid_from"]] = 0

        # received stream as the FFT window sees it
        eff = samples.copy()
        eff[sample_index[(gap == 1) & (valid == 1)]] = 0
        backoff = cfg["backoff"]
        w0 = 512 - backoff - u[0]
        window_samples = eff[w0:w0 + 4096]
        window_end = int(np.flatnonzero(slots == w0 + 4095)[0])
        preamble_end = int(np.flatnonzero(slots == 4607 - u[0])[0])

        y, e_fwd = fft_block(window_samples, inverse=False)
        # the estimator takes the CFO of the unit's own plateau
        seen = valid == 1
        plateau = model.autocorrelation(data[seen], t_slot[seen] // T_ONE - predicted, 0,
                                        model.Config(cfg["window"], cfg["ac_threshold"], cfg["peak_threshold"],
                                                     cfg["agree_tol"]))
        hp = preamble_product(y, truth["root"], plateau["cfo"] if plateau else 0.0)
        h, e_inv = fft_block(hp, inverse=True)

        jitter = int(rng.integers(0, 64))
        fwd_start = window_end + FWD_DELAY + jitter
        finv_start = fwd_start + 4096 + FINV_GAP + jitter
        inv_start = finv_start + 4096 + INV_DELAY + jitter
        end = count if spec.get("chain") else inv_start + 4096 + POST_SPAN
        assert end <= count, "segment too short"

        fflags = np.zeros(count, dtype=int)
        fi = np.zeros(count, dtype=int)
        fq = np.zeros(count, dtype=int)
        blocks = not att.get("no_blocks")
        if blocks:
            fflags[finv_start:finv_start + 4096] = 1
            fflags[finv_start] |= 2
            fflags[finv_start + 4095] |= 4
            fi[finv_start:finv_start + 4096] = hp.real.astype(int)
            fq[finv_start:finv_start + 4096] = hp.imag.astype(int)

        bflags = np.zeros(count, dtype=int)
        bi = np.zeros(count, dtype=int)
        bq = np.zeros(count, dtype=int)
        bbin = np.zeros(count, dtype=int)
        bexp = np.zeros(count, dtype=int)
        for start, block, e, inverse in ((fwd_start, y, e_fwd, 0), (inv_start, h, e_inv, 1))[:1 + blocks]:
            sl = slice(start, start + 4096)
            bflags[sl] = 1 | (inverse << 3)
            bflags[start] |= 2
            bflags[start + 4095] |= 4
            bi[sl] = block.real[BITREV].astype(int)
            bq[sl] = block.imag[BITREV].astype(int)
            bbin[sl] = BITREV
            bexp[sl] = e

        rst = np.ones(count, dtype=int)
        abort = np.zeros(count, dtype=int)
        modes = np.full(count, mode, dtype=int)
        marks = dict(gate=window_end - 1200, finv=finv_start + 2000, cir=inv_start + 3000,
                     post=inv_start + 4096 + 12, start=0,
                     pred=int(np.flatnonzero(slots == -u[0])[0]))
        expect = att.get("expect", "ok")
        resets = []
        busy_events = []
        for event in att.get("events", []):
            at = marks[event["at"]] + event.get("offset", 0)
            if event["kind"] in ("abort", "reset", "mode"):
                busy_events.append(cycle + at)
            if event["kind"] == "reset":
                resets.append(cycle + at)
            if event["kind"] == "abort":
                abort[at] = 1
            elif event["kind"] == "reset":
                rst[at:at + event.get("length", 3)] = 0
            elif event["kind"] == "mode":
                modes[at:at + event.get("length", 20)] = MODE[event["mode"]]
            elif event["kind"] == "mode_until":
                modes[:at] = MODE[event["mode"]]

        # A stale prefix: invalid slots with T running on ahead of the segment,
        # then predictions that the resampler has not marked valid, each held
        # for its number of cycles from the start of the prefix
        stale = att.get("stale")
        prefix = None
        if stale:
            idle = stale.get("idle", 0)
            t_first = predicted + u[0]
            prefix = dict(rst=np.ones(idle, dtype=int),
                          mode=np.full(idle, MODE[stale.get("mode", "disabled")], dtype=int),
                          abort=np.zeros(idle, dtype=int),
                          t=np.array([(t_first - idle + k) * T_ONE for k in range(idle)], dtype=object),
                          pt=np.zeros(idle, dtype=object), pv=np.zeros(idle, dtype=int))
            prefix["mode"][max(idle - stale.get("enable_lead", 0), 0):] = mode
            prefix["rst"][:stale.get("reset", 0)] = 0
            if stale.get("abort"):
                (prefix["abort"] if idle else abort)[0] = 1
            at = 0
            for length, value in stale["steps"]:
                value = epoch if value == "epoch" else predicted + value
                for k in range(at, at + length):
                    if k < idle:
                        prefix["pt"][k] = value * T_ONE
                    else:
                        pt[k - idle] = value * T_ONE
                        pv[k - idle] = 0
                at += length
            stream.add(idle, **prefix)
            cycle += idle

        # TX-grid stream for the FFT when the real FFT and estimator are in the loop
        m = frame * FRAME_LEN + u[sample_index]
        txv = valid.copy()
        txdisc = np.zeros(count, dtype=int)
        txdisc[int(np.flatnonzero(valid)[0])] = 1

        stream.add(end, txv=txv[:end], txdisc=txdisc[:end], txframe=(m[:end] // FRAME_LEN) & 0xFFFF,
                   txsym=(m[:end] % FRAME_LEN) // SYM_LEN, txsample=m[:end] % SYM_LEN,
                   rst=rst[:end], mode=modes[:end], abort=abort[:end], valid=valid[:end],
                   gap=gap[:end], i=data.real[:end].astype(int), q=data.imag[:end].astype(int),
                   t=t_slot[:end], pt=pt[:end], pv=pv[:end], fflags=fflags[:end], fi=fi[:end], fq=fq[:end],
                   bflags=bflags[:end], bi=bi[:end], bq=bq[:end], bin=bbin[:end],
                   frame=frame & 0xFFFF, exp=bexp[:end])

        # a segment without product and inverse blocks runs into the unit's timeout
        idle = att.get("idle_after", 0)
        if idle:
            stream.add(idle, rst=1, mode=mode, pt=int(pt[end - 1]), pv=1)
        # reference model inputs: the valid samples of this segment as the unit sees them
        take = valid[:end] == 1
        attempts.append(dict(
            truth=truth, expect=expect, first_cycle=cycle, last_cycle=cycle + end + idle,
            preamble_end_cycle=cycle + preamble_end, cir_end_cycle=cycle + inv_start + 4095, mode=mode, predicted=predicted,
            backoff=backoff, pattern=att.get("pattern"), marginal=att.get("marginal", False),
            no_blocks=not blocks, taps=[list(t) for t in att.get("taps", [(0.0, 1.0)])],
            cfo_tol=att.get("cfo_tol", 0.01), resets=resets, busy_events=busy_events, timing_tol=att.get("timing_tol", default_timing_tol(att, cfg["backoff"])),
        ))
        np.savez_compressed(
            args.out / f"attempt{index}.npz",
            samples=data[:end][take], times=(t_slot[:end][take] // T_ONE).astype(np.int64) - predicted,
            finv=hp, cir=h)
        cycle += end + idle

    stream.add(64, rst=1, mode=MODE["acquire"])
    cols = stream.arrays()
    total = len(cols["rst"])
    if spec.get("chain"):
        with open(args.out / "stim.txt", "w") as f:
            for c in range(total):
                f.write("%x %x %x %x %x %x %x %x %x %x %x %x %x %x %x\n" % (
                    cols["rst"][c], cols["mode"][c], cols["abort"][c], cols["valid"][c], cols["gap"][c],
                    int(cols["i"][c]) & 0xFFFF, int(cols["q"][c]) & 0xFFFF,
                    int(cols["t"][c]) & ((1 << 64) - 1), int(cols["pt"][c]) & ((1 << 64) - 1),
                    cols["txv"][c], cols["txdisc"][c], cols["txframe"][c], cols["txsym"][c],
                    cols["txsample"][c], cols["pv"][c]))
    with open(args.out / "stim.txt", "w") if not spec.get("chain") else open(os.devnull, "w") as f:
        for c in range(total if not spec.get("chain") else 0):
            f.write("%x %x %x %x %x %x %x %x %x %x %x %x %x %x %x %x %x %x %x\n" % (
                cols["rst"][c], cols["mode"][c], cols["abort"][c], cols["valid"][c], cols["gap"][c],
                int(cols["i"][c]) & 0xFFFF, int(cols["q"][c]) & 0xFFFF, int(cols["t"][c]) & ((1 << 64) - 1),
                int(cols["pt"][c]) & ((1 << 64) - 1), cols["fflags"][c],
                int(cols["fi"][c]) & 0xFFFF, int(cols["fq"][c]) & 0xFFFF, cols["bflags"][c],
                int(cols["bi"][c]) & 0xFFFF, int(cols["bq"][c]) & 0xFFFF, cols["bin"][c],
                cols["frame"][c], cols["exp"][c], cols["pv"][c]))
    meta = dict(case=spec.get("name", args.case), cfg=cfg, attempts=attempts, cycles=total,
                root=spec.get("root", 25),
                chain=bool(spec.get("chain")))
    (args.out / "meta.json").write_text(json.dumps(meta, indent=1))
    (args.out / "plusargs.txt").write_text(
        f"+window={cfg['window']} +ac_thr={cfg['ac_threshold']} +peak_thr={cfg['peak_threshold']} "
        f"+tol={cfg['agree_tol']} +backoff={cfg['backoff']} +root={spec.get('root', 25)} "
        f"+fp_thr={cfg['fp_threshold']}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    play(args)


if __name__ == "__main__":
    main()
