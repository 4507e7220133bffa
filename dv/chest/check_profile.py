"""Profile symbols of a case with late blocks, and the profile result against the reference model."""

import importlib.util
import pathlib

import numpy as np

# The profile testbench's checker holds the tolerances and the model's frame result
_SPEC = importlib.util.spec_from_file_location(
    "profile_check", pathlib.Path(__file__).resolve().parents[1] / "profile" / "check.py")
pc = importlib.util.module_from_spec(_SPEC)
_SPEC.loader.exec_module(pc)

PROMPT_GAP = 6912  # 1.5 symbol periods between the first bins of two blocks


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
                                first_path=v[5] / pc.Q16, mean_path=v[6] / pc.Q16, last_tap=v[7] / pc.Q16,
                                kept_power=v[8], offset=v[9] / pc.Q16))
    return blocks, passes, estimates, accepts, results, stored


def profile_symbols(blocks):
    """Symbols of pilot phase 3 whose block follows the previous block by at most PROMPT_GAP cycles."""
    chosen = []
    for (symbol, last), (_, previous) in zip(blocks[1:], blocks[:-1]):
        if symbol != 0 and symbol % 4 == 0 and last - previous <= PROMPT_GAP:
            chosen.append(symbol)
    return chosen


def predict(profiles, backoff, code):
    frame = pc.Frame()
    frame.profiles = [(h, backoff, symbol, pc.pm.terms(0.0, 0.0, 0.0, 0)) for symbol, h in profiles]
    return pc.predict(frame, code)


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
    chk.expect(len(estimates) == pc.PASS * len(offered), "%d estimates for %d passes" % (len(estimates), len(offered)))
    if len(estimates) != pc.PASS * len(offered):
        return
    starts = [p["cycle"] for p in passes if p["refresh"]]
    print("profile passes %s, least spacing %s cycles, longest profile %s cycles"
          % (offered, min(np.diff(starts)) if len(starts) > 1 else "-", max(busy) if busy else "-"))

    profiles = [(symbol, pc.comb_of(estimates[n * pc.PASS:(n + 1) * pc.PASS])) for n, symbol in enumerate(offered)]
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
    for field, tol in (("first_path", pc.DELAY_TOL), ("mean_path", pc.DELAY_TOL), ("offset", pc.DELAY_TOL),
                       ("last_tap", pc.LAST_TOL)):
        chk.expect(abs(rtl[field] - model[field]) <= tol,
                   "profile %s %.5f, model %.5f" % (field, rtl[field], model[field]))
    bounds = [predict(profiles, backoff, min(0xFFFF, round(code * factor)))["kept_power"] / pc.POWER_SCALE
              for factor in (1 - pc.THRESHOLD_SPREAD, 1 + pc.THRESHOLD_SPREAD)]
    power = model["kept_power"] / pc.POWER_SCALE
    low, high = min(bounds + [power]), max(bounds + [power])
    chk.expect(low * (1 - pc.POWER_TOL) <= rtl["kept_power"] <= high * (1 + pc.POWER_TOL),
               "profile kept power %d, model %.1f" % (rtl["kept_power"], power))
    print("profile of frame %d: count %d, o %.5f (model %.5f), kept power %d (model %.1f)"
          % (frame, rtl["count"], rtl["first_path"], model["first_path"], rtl["kept_power"], power))
