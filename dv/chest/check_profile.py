"""Profile symbols of a case with late blocks, and the profile result against the reference model."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
from cupref import profile as pm  # noqa: E402

N = 4096
PASS = 3200
PROMPT_GAP = 6912  # 1.5 symbol periods between the first bins of two blocks
Q16 = float(1 << 16)
POWER_SCALE = float(1 << 20)  # model power over the unit's power
DELAY_TOL = 1.0 / 256
LAST_TOL = 1e-3
POWER_TOL = 0.005
THRESHOLD_SPREAD = 0.005
ACTIVE = np.concatenate([np.arange(-1600, 0), np.arange(1, 1601)])


def parse(path):
    blocks, passes, estimates, accepts, results, stored = [], [], [], [], [], []
    for line in pathlib.Path(path).read_text().split("\n"):
        f = line.split()
        if not f:
            continue
        if f[0] == "L":
            blocks.append((int(f[1]), int(f[2])))
        elif f[0] == "J":
            passes.append(dict(frame=int(f[1]), symbol=int(f[2]), refresh=bool(int(f[3])), cycle=int(f[4])))
        elif f[0] == "H":
            estimates.append(int(f[1]) + 1j * int(f[2]))
        elif f[0] == "N":
            accepts.append((int(f[1]), int(f[2])))
        elif f[0] == "S":
            stored.append(int(f[1]))
        elif f[0] == "Y":
            v = [int(x) for x in f[1:]]
            results.append(dict(frame=v[0], found=bool(v[1]), outside=bool(v[2]), count=v[3], backoff=v[4],
                                first_path=v[5] / Q16, mean_path=v[6] / Q16, last_tap=v[7] / Q16,
                                kept_power=v[8], offset=v[9] / Q16))
    return blocks, passes, estimates, accepts, results, stored


def profile_symbols(blocks):
    """Symbols of pilot phase 3 whose block follows the previous block by at most PROMPT_GAP cycles."""
    chosen = []
    for (symbol, last), (_, previous) in zip(blocks[1:], blocks[:-1]):
        if symbol != 0 and symbol % 4 == 0 and last - previous <= PROMPT_GAP:
            chosen.append(symbol)
    return chosen


def comb_of(values):
    return {int(k): v for k, v in zip(ACTIVE, values) if k % 3 == 0 and abs(k) <= 1599}


def predict(profiles, backoff, code):
    groups = [pm.Group(), pm.Group()]
    for symbol, h in profiles:
        groups[pm.group_of(symbol)].add(pm.powers(pm.entries(h, backoff)), *pm.terms(0.0, 0.0, 0.0, 0))
    return pm.frame_result(groups[0], groups[1], backoff, code)


def check(chk, folder, settings):
    cfg = settings["profile"]
    code, frame = cfg["threshold"], cfg["frame"]
    backoff = settings["backoff"][0]
    blocks, passes, estimates, accepts, results, stored = parse(pathlib.Path(folder) / "out.txt")

    want = profile_symbols(blocks)
    offered = [p["symbol"] for p in passes if p["refresh"]]
    chk.expect(offered == want, "profile passes %s want %s" % (offered, want))
    chk.expect([symbol for symbol, _ in accepts] == offered, "profile accepts %s for passes %s" % (accepts, offered))
    chk.expect(len(stored) == len(accepts), "%d profiles accumulated of %d accepted" % (len(stored), len(accepts)))
    busy = [done - start for (_, start), done in zip(accepts, stored)]
    chk.expect(len(estimates) == PASS * len(offered), "%d estimates for %d passes" % (len(estimates), len(offered)))
    if len(estimates) != PASS * len(offered):
        return
    starts = [p["cycle"] for p in passes if p["refresh"]]
    print("profile passes %s, least spacing %s cycles, longest profile %s cycles"
          % (offered, min(np.diff(starts)) if len(starts) > 1 else "-", max(busy) if busy else "-"))

    profiles = [(symbol, comb_of(estimates[n * PASS:(n + 1) * PASS])) for n, symbol in enumerate(offered)]
    model = predict(profiles, backoff, code)
    mine = [r for r in results if r["frame"] == frame]
    chk.expect(len(mine) == 1, "%d profile results for frame %d" % (len(mine), frame))
    if len(mine) != 1:
        return
    rtl = mine[0]
    chk.expect(rtl["count"] == model["count"] == len(want), "profile count %d, model %d, rule %d"
               % (rtl["count"], model["count"], len(want)))
    chk.expect(rtl["found"] == model["found"], "profile found %s, model %s" % (rtl["found"], model["found"]))
    if not model["found"]:
        return
    chk.expect(rtl["outside"] == model["outside"], "profile outside %s, model %s" % (rtl["outside"], model["outside"]))
    for field, tol in (("first_path", DELAY_TOL), ("mean_path", DELAY_TOL), ("offset", DELAY_TOL),
                       ("last_tap", LAST_TOL)):
        chk.expect(abs(rtl[field] - model[field]) <= tol,
                   "profile %s %.5f, model %.5f" % (field, rtl[field], model[field]))
    bounds = [predict(profiles, backoff, min(0xFFFF, round(code * factor)))["kept_power"] / POWER_SCALE
              for factor in (1 - THRESHOLD_SPREAD, 1 + THRESHOLD_SPREAD)]
    power = model["kept_power"] / POWER_SCALE
    low, high = min(bounds + [power]), max(bounds + [power])
    chk.expect(low * (1 - POWER_TOL) <= rtl["kept_power"] <= high * (1 + POWER_TOL),
               "profile kept power %d, model %.1f" % (rtl["kept_power"], power))
    print("profile of frame %d: count %d, o %.5f (model %.5f), kept power %d (model %.1f)"
          % (frame, rtl["count"], rtl["first_path"], model["first_path"], rtl["kept_power"], power))
