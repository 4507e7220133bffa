import functools
import io
import pathlib
import warnings

import numpy as np

FULL_SCALE = 32768.0


def _decimal_rows(path, columns):
    """A file of decimal integers, columns a row, parsed in C; malformed text raises."""
    text = pathlib.Path(path).read_text()
    if not text.strip():
        return np.zeros((0, columns), dtype=np.int64)
    rows = np.loadtxt(io.StringIO(text), dtype=np.int64, ndmin=2, comments=None)
    if rows.shape[1] != columns:
        raise ValueError(f"{path}: {rows.shape[1]} columns, expected {columns}")
    return rows


def _integer_rows(path, hex_columns):
    """Rows of decimal and hexadecimal (hex_columns) integers parsed in C, or None unless every line
    has the same number of fields (the callers then parse line by line)."""
    converters = {column: functools.partial(int, base=16) for column in hex_columns}
    try:
        with warnings.catch_warnings():
            warnings.simplefilter("ignore", UserWarning)
            rows = np.loadtxt(path, dtype=np.int64, comments=None, ndmin=2, converters=converters)
    except ValueError:
        return None
    return rows if rows.size else None


def read_input(path):
    """in.txt as (first cycle, complex samples per cycle); gaps and missing cycles are zero."""
    rows = _decimal_rows(path, 4)
    if rows.size == 0:
        return 0, np.zeros(0, dtype=complex)
    first = int(rows[0, 0])
    samples = np.zeros(int(rows[-1, 0]) - first + 1, dtype=complex)
    valid = rows[:, 1] != 0
    index = rows[valid, 0] - first
    samples[index] = (rows[valid, 2] + 1j * rows[valid, 3]) / FULL_SCALE
    return first, samples


def read_truth(path, sat=0):
    """truth.txt: frame tx_start_T true_arrival_T doppler_hz delay_samples doppler_rate_hz_s [sat].

    Only the frames carried by channel state sat (0 when the column is absent).
    """
    truth = {}
    p = pathlib.Path(path)
    if not p.exists():
        return truth
    for line in p.read_text().splitlines():
        f = line.split()
        if len(f) < 6:
            continue
        state = int(f[6]) if len(f) > 6 else 0
        if state != sat:
            continue
        truth[int(f[0])] = dict(tx_start_t=int(f[1]), arrival_t=int(f[2]), doppler_hz=float(f[3]),
                                delay=float(f[4]), doppler_rate=float(f[5]), sat=state)
    return truth


def transmission_end_t(path):
    """T (Q48.16) at which the last transmitted frame has arrived, over every channel state; None without truth."""
    p = pathlib.Path(path)
    if not p.exists():
        return None
    arrivals = [int(line.split()[2]) for line in p.read_text().splitlines() if len(line.split()) >= 6]
    return max(arrivals) + 589824 * 65536 if arrivals else None


def read_pairs(path):
    """'name value' or 'cycle name value' lines into a dict of the last value per name."""
    out = {}
    p = pathlib.Path(path)
    if not p.exists():
        return out
    for line in p.read_text().splitlines():
        f = line.split()
        if len(f) == 2:
            out[f[0]] = int(f[1], 0)
        elif len(f) >= 3:
            out[f[1]] = int(f[2], 0)
    return out


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def read_llr(path):
    """llr.txt beats: (cycle, tdata, tuser, tlast, chain) as Python ints, chain None without its column."""
    beats = []
    p = pathlib.Path(path)
    if not p.exists():
        return beats
    rows = _integer_rows(p, (1, 2))
    if rows is not None and rows.shape[1] in (4, 5):
        chain = rows[:, 4].tolist() if rows.shape[1] == 5 else [None] * rows.shape[0]
        return list(zip(*(rows[:, n].tolist() for n in range(4)), chain))
    for line in p.read_text().splitlines():
        f = line.split()
        if len(f) in (4, 5):
            beats.append((int(f[0]), int(f[1], 16), int(f[2], 16), int(f[3]), int(f[4]) if len(f) == 5 else None))
    return beats


def unpack_tuser(tuser):
    return dict(symbol=tuser & 0x7F, frame=(tuser >> 7) & 0xFFFF, modulation=(tuser >> 23) & 3,
                drop=(tuser >> 25) & 1, count=((tuser >> 26) & 7) + 1, zero=(tuser >> 29) & 7,
                chain=(tuser >> 29) & 1, high=(tuser >> 30) & 3)


def unpack_llrs(tdata):
    return [to_signed(tdata >> (6 * j), 6) for j in range(8)]


def pack_beat(llrs, symbol, frame, modulation, drop, chain=0):
    tdata = 0
    for j, v in enumerate(llrs):
        tdata |= (int(v) & 0x3F) << (6 * j)
    tuser = (symbol & 0x7F) | ((frame & 0xFFFF) << 7) | ((modulation & 3) << 23) \
        | ((drop & 1) << 25) | (((len(llrs) - 1) & 7) << 26) | ((chain & 1) << 29)
    return tdata, tuser


def read_obs(path, chain=None):
    """obs.txt: arrays cycle, complex value (1.0 = 4096), bin, frame, symbol; only chain's rows when given."""
    p = pathlib.Path(path)
    table = _integer_rows(p, (1, 3)) if p.exists() else None
    if table is not None and table.shape[1] >= 4:
        if chain is not None:
            own = table[:, 4] if table.shape[1] > 4 else np.zeros(table.shape[0], dtype=np.int64)
            table = table[own == chain]
        if table.shape[0] == 0:
            return None
        data, tag = table[:, 1], table[:, 3]
        re = np.where(data & 0x8000, (data & 0xFFFF) - 0x10000, data & 0xFFFF)
        im = np.where(data & 0x80000000, ((data >> 16) & 0xFFFF) - 0x10000, (data >> 16) & 0xFFFF)
        return dict(cycle=table[:, 0].copy(), x=(re + 1j * im) / 4096.0, bin=table[:, 2].copy(),
                    frame=(tag >> 7) & 0xFFFF, symbol=tag & 0x7F)
    rows = [line.split() for line in p.read_text().splitlines() if line.strip()] if p.exists() else []
    if chain is not None:
        rows = [r for r in rows if (int(r[4]) if len(r) > 4 else 0) == chain]
    if not rows:
        return None
    data = np.array([int(r[1], 16) for r in rows], dtype=np.int64)
    tag = np.array([int(r[3], 16) for r in rows], dtype=np.int64)
    re = np.where(data & 0x8000, (data & 0xFFFF) - 0x10000, data & 0xFFFF)
    im = np.where(data & 0x80000000, ((data >> 16) & 0xFFFF) - 0x10000, (data >> 16) & 0xFFFF)
    return dict(cycle=np.array([int(r[0]) for r in rows]), x=(re + 1j * im) / 4096.0,
                bin=np.array([int(r[2]) for r in rows]), frame=(tag >> 7) & 0xFFFF, symbol=tag & 0x7F)


def read_regs(path):
    """regs.txt as a list of (cycle, name, value)."""
    rows = []
    p = pathlib.Path(path)
    if not p.exists():
        return rows
    for line in p.read_text().splitlines():
        f = line.split()
        if len(f) == 3:
            rows.append((int(f[0]), f[1], int(f[2], 0)))
    return rows


def epochs(regs, cycles):
    """(first, end) cycle ranges of the time base between block resets; T is 0 at first."""
    ranges = []
    start = 0
    for cycle, name, value in regs:
        if name == "RESET" and value == 0:
            ranges.append((start, cycle))
            start = None
        elif name == "RESET" and value == 1:
            start = cycle
    if start is not None:
        ranges.append((start, cycles))
    return [(a, b) for a, b in ranges if b > a]


# FILES OF THE CLOSED-LOOP RUNS
def read_table(path, names, kinds=None):
    """Whitespace table of integers or floats into a dict of arrays; None when the file is missing."""
    p = pathlib.Path(path)
    if not p.exists():
        return None
    rows = [line.split() for line in p.read_text().splitlines() if line.strip() and not line.startswith("#")]
    rows = [r for r in rows if len(r) >= len(names)]
    out = {}
    for n, name in enumerate(names):
        kind = (kinds or {}).get(name, int)
        out[name] = np.array([kind(r[n]) for r in rows], dtype=object if kind is int else float)
    return out


LOOP_COLUMNS = ("cycle", "mode", "loop_status", "fl_corr", "tl_corr", "eph_t", "eph_fcw", "eph_delay",
                "truth_hz", "truth_delay", "sat", "tl_offset")
MET_COLUMNS = ("cycle", "met_frame", "arrival_t", "cfo", "ppow", "nvar", "evm_err", "evm_ref", "drop", "gap",
               "truth_arrival_t", "truth_hz", "sat", "first_path", "last_tap", "kept_power", "profile")
WIN_COLUMNS = ("cycle", "frame", "symbol", "backoff", "mode", "block_delay", "truth_delay", "offset", "early",
               "late", "ok")
ACQ_COLUMNS = ("cycle", "frame", "ok", "cfo", "timing", "preamble_t")


def read_loop(path):
    return read_table(path, LOOP_COLUMNS, dict(truth_hz=float, truth_delay=float))


def read_met(path):
    return read_table(path, MET_COLUMNS, dict(truth_hz=float))


def read_win(path):
    floats = {n: float for n in ("block_delay", "truth_delay", "offset", "early", "late")}
    return read_table(path, WIN_COLUMNS, floats)


def read_acq(path):
    return read_table(path, ACQ_COLUMNS)


def read_evq(path, chain=None):
    """evq.txt; with chain, only the events that carry that chain (chain 0 without the column)."""
    table = read_table(path, ("cycle", "code", "t", "data"))
    if table is None or chain is None:
        return table
    p = pathlib.Path(path)
    rows = [line.split() for line in p.read_text().splitlines() if line.strip() and not line.startswith("#")]
    chains = np.array([int(r[4]) if len(r) > 4 else 0 for r in rows if len(r) >= 4])
    keep = chains == chain
    return {name: values[keep] for name, values in table.items()}


def read_events(path):
    """evq.txt as a list of dicts with the chain (0 without the column); None when the file is missing."""
    p = pathlib.Path(path)
    if not p.exists():
        return None
    out = []
    for line in p.read_text().splitlines():
        f = line.split()
        if len(f) >= 4 and not line.startswith("#"):
            out.append(dict(cycle=int(f[0]), code=int(f[1]), t=int(f[2]), data=int(f[3]),
                            chain=int(f[4]) if len(f) > 4 else 0))
    return out


def read_slot_times(path):
    """slot_t.txt as (cycles, T in samples), or None."""
    table = read_table(path, ("cycle", "T"))
    if table is None or table["cycle"].size == 0:
        return None
    return table["cycle"].astype(np.int64), np.array([int(t) for t in table["T"]], dtype=float) / 65536.0


# Fields after the kind word of each sw.txt record; one more is the chain
SWITCH_FIELDS = dict(arm=12, mark=2, channel=2, eph=5, disc=4, phase=2, cancel=3, clear=2, result=2)


def read_switch(path, chain=None):
    """sw.txt records as a list of (kind, fields); None when the file is missing.

    With chain, only that chain's records, the chain column taken off (a
    record without it is chain 0's).
    """
    p = pathlib.Path(path)
    if not p.exists():
        return None
    records = [(line.split()[0], line.split()[1:]) for line in p.read_text().splitlines() if line.strip()]
    if chain is None:
        return records
    out = []
    for kind, fields in records:
        base = SWITCH_FIELDS.get(kind)
        own = 0
        if base is not None and len(fields) == base + 1:
            own = int(fields[-1])
            fields = fields[:-1]
        if own == chain:
            out.append((kind, fields))
    return out


def read_sel(path):
    """sel.txt as {(name, chain): last value}, chain None for a common register; None when missing."""
    p = pathlib.Path(path)
    if not p.exists():
        return None
    out = {}
    for line in p.read_text().splitlines():
        f = line.split()
        if len(f) == 4:
            f = f[1:]
        if len(f) != 3:
            continue
        out[(f[0], None if f[1] == "-" else int(f[1]))] = int(f[2], 0)
    return out
