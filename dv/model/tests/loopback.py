"""Run folders whose DUT outputs are produced by the reference model itself."""
import pathlib
import subprocess
import sys

import numpy as np

MODEL = pathlib.Path(__file__).resolve().parents[1]
sys.path.insert(0, str(MODEL))

from cupref import channel, config, files  # noqa: E402
from cupref import waveform as wf  # noqa: E402

ARM_CYCLE = 100
START_CYCLE = 70000


def make_run(run, case_lines, delay=80000.25, snr_db=None, taps=((0.0, 1.0),), delay_b=None):
    """A run folder whose input records carry the generated stream through a fixed channel.

    With delay_b (a case with chains 2) chain 1's records carry satellite B's stream.
    """
    run = pathlib.Path(run)
    run.mkdir(parents=True, exist_ok=True)
    (run / "input.cfg").write_text("".join(line + "\n" for line in case_lines))
    subprocess.run([sys.executable, str(MODEL / "gen_tx.py"), str(run / "input.cfg"), str(run)],
                   check=True)
    cfg = config.with_defaults(config.read(run / "case.cfg"))
    write_chain(run, config.chain_view(cfg, 0), "", delay, snr_db, taps, seed=0)
    if delay_b is not None:
        write_chain(run, config.chain_view(cfg, 1), "_1", delay_b, snr_db, taps, seed=1, stream="tx_b.txt")
    return run, cfg


def write_chain(run, cfg, suffix, delay, snr_db, taps, seed, stream="tx.txt"):
    tx_epoch = int(cfg["tx_epoch"])
    text = np.loadtxt(run / stream)
    sent = text[:, 0] + 1j * text[:, 1]

    # channel: constant delay, a phase, AWGN; the record starts at cycle 0
    lead = tx_epoch + int(np.floor(delay))
    body = channel.awgn_channel(sent, delay=delay - np.floor(delay), phase=0.3, snr_db=snr_db,
                                taps=taps, seed=seed)
    record = np.concatenate([np.zeros(lead, dtype=complex), body])
    record *= 0.25 * 32768 / np.sqrt(np.mean(np.abs(body) ** 2))
    i = np.clip(np.round(record.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(record.imag), -32768, 32767).astype(np.int64)
    cycles = np.arange(record.size)
    with open(run / f"in{suffix}.txt", "w") as f:
        f.write("".join(f"{c} 1 {a} {b}\n" for c, a, b in zip(cycles, i, q)))
    (run / f"eph{suffix}.txt").write_text(
        f"{ARM_CYCLE} {START_CYCLE << 16} 0 0 0 0 {int(round(delay * 2 ** 40))} 0 0 0\n")

    centroid = sum(d * abs(g) ** 2 for d, g in taps) / sum(abs(g) ** 2 for _, g in taps)
    with open(run / f"truth{suffix}.txt", "w") as f:
        for frame in range(int(cfg["frames"])):
            start = tx_epoch + frame * wf.FRAME_LEN
            arrival = int(round((start + delay + centroid) * 65536))
            f.write(f"{frame} {start << 16} {arrival} 0.0 {delay} 0.0\n")


def reference(run, cfg):
    """The reference receiver's symbols on a run folder, as write_dut takes them."""
    import check_top  # noqa: E402

    truth = files.read_truth(run / "truth.txt")
    return check_top.run_reference(run, cfg, truth, "ephem")[0]


def write_dut(run, cfg, corrupt=None, results=None):
    """llr.txt and obs.txt from the reference, optionally with one kind of fault. Pass the results of
    reference() to write several faults of one run without receiving it again."""
    if results is None:
        results = reference(run, cfg)
    cycle = 0
    with open(run / "llr.txt", "w") as llr_file, open(run / "obs.txt", "w") as obs_file:
        for n, r in enumerate(results):
            codes = r.codes.ravel().copy()
            if corrupt == "sign" and n % 2 == 0:
                codes[::7] = -codes[::7]
            beats = [codes[j:j + 8] for j in range(0, codes.size, 8)]
            if corrupt == "beats" and n == 3:
                beats = beats[:-1]
            for b, values in enumerate(beats):
                tdata, tuser = files.pack_beat(values, r.symbol, r.frame, wf.MOD_CODE[r.modulation], 0)
                last = int(b == len(beats) - 1)
                llr_file.write(f"{cycle} {tdata:012x} {tuser:08x} {last}\n")
                cycle += 1
            x = r.x * (1.0 if corrupt != "evm" else 1.05)
            re = np.clip(np.round(x.real * 4096), -32768, 32767).astype(np.int64) & 0xFFFF
            im = np.clip(np.round(x.imag * 4096), -32768, 32767).astype(np.int64) & 0xFFFF
            tag = ((r.frame & 1) << 23) | ((r.frame & 0xFFFF) << 7) | r.symbol
            obs_file.write("".join(f"{cycle} {(b << 16) | a:08x} {n_bin} {tag:06x}\n"
                                   for a, b, n_bin in zip(re, im, r.bins)))


def write_packets(path, packets):
    """llr.txt from (start cycle, chain, result, drop) packets, serialized in order of their start."""
    cycle = 0
    with open(path, "w") as f:
        for start, chain, r, drop in sorted(packets, key=lambda p: p[0]):
            codes = r.codes.ravel()
            beats = [codes[j:j + 8] for j in range(0, codes.size, 8)]
            cycle = max(cycle, int(start))
            for b, values in enumerate(beats):
                tdata, tuser = files.pack_beat(values, r.symbol, r.frame, wf.MOD_CODE[r.modulation], drop, chain)
                f.write(f"{cycle} {tdata:012x} {tuser:08x} {int(b == len(beats) - 1)} {chain}\n")
                cycle += 1


def write_obs(path, traced):
    with open(path, "w") as f:
        for start, chain, r in sorted(traced, key=lambda p: p[0]):
            re = np.clip(np.round(r.x.real * 4096), -32768, 32767).astype(np.int64) & 0xFFFF
            im = np.clip(np.round(r.x.imag * 4096), -32768, 32767).astype(np.int64) & 0xFFFF
            tag = ((r.frame & 1) << 23) | ((r.frame & 0xFFFF) << 7) | r.symbol
            f.write("".join(f"{start + n} {(b << 16) | a:08x} {n_bin} {tag:06x} {chain}\n"
                            for n, (a, b, n_bin) in enumerate(zip(re, im, r.bins))))
