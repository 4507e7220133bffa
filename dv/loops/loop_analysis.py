import argparse
import re
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
SYM_LEN = 4608
FS = 400.0e6
T_SYM = SYM_LEN / FS
DELAY = 2  # symbols from a correction to its first measured effect
DELAY_WORST = 3

# Acceptance per gear
MIN_PHASE_MARGIN = 45.0  # degrees
MIN_GAIN_MARGIN = 6.0  # dB
MAX_PEAKING = 3.0  # dB
MIN_DELAY_MARGIN = 1.0  # symbols beyond DELAY

# Discriminator noise at 10 dB SNR per data subcarrier, pilots boosted by 16/9
SNR_DB = 10.0
PILOTS = 267
PILOT_PAIRS = 265


def parse_registers():
    text = (ROOT / "rtl/regs/cup_reg_pkg.sv").read_text()
    regs = {}
    for name, value in re.findall(r"localparam reg_data_t (RST_\w+) = 32'h([0-9A-Fa-f_]+);", text):
        regs[name] = int(value.replace("_", ""), 16)
    return regs


def parse_bases():
    text = (ROOT / "rtl/loops/cup_loops.sv").read_text()
    bases = {}
    for name, value in re.findall(r"localparam logic \[SHIFT_W-1:0\] (\w+_BASE) = 6'd(\d+);", text):
        bases[name] = int(value)
    for name in ("SPEED_FRAC_W",):
        match = re.search(name + r" = (\d+);", text)
        bases[name] = int(match.group(1))
    return bases


def field(value, lsb, width=5):
    return (value >> lsb) & ((1 << width) - 1)


def char_poly(a, b, c, delay, order):
    """Closed-loop characteristic polynomial in q = z^-1, lowest power first."""
    p = np.polynomial.polynomial
    one = [1.0, -1.0]
    den = p.polypow(one, order)
    num = p.polyadd(p.polyadd(p.polymul([a], p.polypow(one, order - 1)),
                              p.polymul([b], p.polypow(one, order - 2))),
                    p.polymul([c], p.polypow(one, order - 3)) if order == 3 else [0.0])
    num = p.polymul(num, [0.0] * delay + [1.0])
    return p.polyadd(den, num)


def open_loop(a, b, c, delay, w):
    q = np.exp(-1j * w)
    integral = 1.0 / (1.0 - q)
    return q ** delay * (a + b * integral + c * integral ** 2) * integral


def analyse(a, b, c, order):
    w = np.logspace(-6, np.log10(np.pi), 40000)
    loop = open_loop(a, b, c, DELAY, w)
    mag = np.abs(loop)
    phase = np.unwrap(np.angle(loop))
    cross = np.where(np.diff(np.sign(mag - 1.0)))[0]
    wc = w[cross[-1]]
    pm = np.degrees(phase[cross[-1]]) + 180.0
    pm = (pm + 180.0) % 360.0 - 180.0
    # The frequency loop is conditionally stable: a gain decrease also has a limit
    phase_cross = [i for i in np.where(np.diff(np.sign(loop.imag)))[0] if loop.real[i] < 0.0]
    gain_db = [20.0 * np.log10(mag[i]) for i in phase_cross]
    gm = min([-g for g in gain_db if g < 0.0], default=np.inf)
    gm_low = min([g for g in gain_db if g > 0.0], default=np.inf)
    closed = loop / (1.0 + loop)
    peaking = 20.0 * np.log10(np.abs(closed).max())
    noise_bw = np.trapezoid(np.abs(closed) ** 2, w) / (2.0 * np.pi)  # one-sided, per symbol
    roots = np.roots(char_poly(a, b, c, DELAY, order))
    roots_worst = np.roots(char_poly(a, b, c, DELAY_WORST, order))
    s = np.log(roots[np.abs(roots.imag) > 1e-9].astype(complex))
    zeta = min((-x.real / abs(x)) for x in s) if len(s) else 1.0
    return {
        "radius": np.abs(roots).max(),
        "radius_worst": np.abs(roots_worst).max(),
        "pm": pm,
        "gm": gm,
        "gm_low": gm_low,
        "peaking": peaking,
        "delay_margin": np.radians(pm) / wc if pm > 0 else -1.0,
        "bandwidth_hz": wc / (2.0 * np.pi * T_SYM),
        "noise_bw": noise_bw,
        "zeta": zeta,
    }


def ramp_error(a, b, c, order, symbols=20000):
    """Error at the end of a unit ramp (phase for the frequency loop, delay for timing)."""
    state = [0.0, 0.0, 0.0]
    out = [0.0] * (DELAY + 1)
    error = 0.0
    for k in range(symbols):
        if order == 3:
            # phase error of a unit frequency ramp, phase quadratic in time
            target = 0.5 * k * k * 1e-6
        else:
            target = k * 1e-3
        error = target - out[-DELAY]
        if order == 3:
            state[2] += c * error
            state[1] += b * error + state[2]
            correction = state[1] + a * error
            state[0] += correction
        else:
            state[1] += b * error
            state[0] += state[1] + a * error
        out.append(state[0])
    return abs(error)


def main():
    parser = argparse.ArgumentParser(description="stability margins of the tracking-loop gears")
    parser.add_argument("--fl-gear", nargs=4, type=int, action="append", default=[],
                        metavar=("GEAR", "K1", "K2", "K3"), help="override a frequency gear")
    parser.add_argument("--tl-gear", nargs=3, type=int, action="append", default=[],
                        metavar=("GEAR", "K1", "K2"), help="override a timing gear")
    parser.add_argument("--quiet", action="store_true")
    args = parser.parse_args()

    regs = parse_registers()
    bases = parse_bases()
    fl = [[field(regs[f"RST_FL_GEAR{g}"], lsb) for lsb in (0, 8, 16)] for g in range(4)]
    tl = [[field(regs[f"RST_TL_GEAR{g}"], lsb) for lsb in (0, 8)] for g in range(4)]
    for gear, *shifts in args.fl_gear:
        fl[gear] = shifts
    for gear, *shifts in args.tl_gear:
        tl[gear] = shifts

    snr = 16.0 / 9.0 * 10.0 ** (SNR_DB / 10.0)
    cpe_sigma = 1.0 / (2.0 * np.pi * np.sqrt(2.0 * PILOTS * snr))  # cycles
    timing_sigma = 4096.0 / (2.0 * np.pi * 12.0) * np.sqrt((1.0 / snr + 0.5 / snr ** 2) / PILOT_PAIRS)

    failures = []
    rows = []
    for loop in ("frequency", "timing"):
        for gear in range(4):
            if loop == "frequency":
                k1, k2, k3 = fl[gear]
                # output in 2^-64 cycles per sample, error in 2^-16 cycles
                a = SYM_LEN * 2.0 ** (bases["FL_PROP_BASE"] - k1 - 48)
                b = SYM_LEN * 2.0 ** (bases["FL_INT_BASE"] - k2 - 48)
                c = SYM_LEN * 2.0 ** (bases["FL_RATE_BASE"] - k3 - 48)
                order = 3
            else:
                k1, k2 = tl[gear]
                k3 = None
                # delay in 2^-40 samples, speed with extra fraction bits, error in 2^-8 samples
                a = 2.0 ** (bases["TL_PROP_BASE"] - k1 - 32)
                b = 2.0 ** (bases["TL_INT_BASE"] - k2 - 32 - bases["SPEED_FRAC_W"])
                c = 0.0
                order = 2
            r = analyse(a, b, c, order)
            r["ramp"] = ramp_error(a, b, c, order)
            sigma_in = cpe_sigma if loop == "frequency" else timing_sigma
            r["jitter"] = sigma_in * np.sqrt(2.0 * r["noise_bw"])
            rows.append((loop, gear, a, b, c, r))
            name = f"{loop} gear {gear}"
            if r["radius"] >= 1.0 or r["radius_worst"] >= 1.0:
                failures.append(f"{name}: unstable (pole radius {r['radius']:.5f}, "
                                f"{r['radius_worst']:.5f} at {DELAY_WORST} symbols)")
            if r["pm"] < MIN_PHASE_MARGIN:
                failures.append(f"{name}: phase margin {r['pm']:.1f} deg")
            if min(r["gm"], r["gm_low"]) < MIN_GAIN_MARGIN:
                failures.append(f"{name}: gain margin {r['gm']:.1f} dB up, {r['gm_low']:.1f} dB down")
            if r["peaking"] > MAX_PEAKING:
                failures.append(f"{name}: closed-loop peaking {r['peaking']:.1f} dB")
            if r["delay_margin"] < MIN_DELAY_MARGIN:
                failures.append(f"{name}: delay margin {r['delay_margin']:.2f} symbols")
            if r["ramp"] > 1e-6:
                failures.append(f"{name}: ramp error {r['ramp']:.3g} does not vanish")

    if not args.quiet:
        print(f"{'loop':10} {'gear':>4} {'a':>9} {'b':>9} {'c':>9} {'BW Hz':>7} {'BL*T':>8} "
              f"{'PM':>5} {'GM up':>6} {'GM dn':>6} {'DM sym':>6} {'peak':>5} {'zeta':>5} {'jitter':>9}")
        for loop, gear, a, b, c, r in rows:
            unit = "cyc" if loop == "frequency" else "smp"
            print(f"{loop:10} {gear:4d} {a:9.3g} {b:9.3g} {c:9.3g} {r['bandwidth_hz']:7.1f} "
                  f"{r['noise_bw']:8.5f} {r['pm']:5.1f} {r['gm']:6.1f} {r['gm_low']:6.1f} {r['delay_margin']:6.1f} "
                  f"{r['peaking']:5.2f} {r['zeta']:5.2f} {r['jitter']:7.4f}{unit}")
        print(f"discriminator noise at {SNR_DB:.0f} dB: CPE {cpe_sigma:.5f} cycles, "
              f"timing {timing_sigma:.3f} samples per symbol")
    for message in failures:
        print("FAIL " + message)
    if failures:
        return 1
    print("loop analysis passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
