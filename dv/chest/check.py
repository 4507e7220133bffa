import json
import os
import sys

import numpy as np

import chest_model as cm
import check_profile

U32 = 2 ** 32 - 1
COMB_FRAC = 3  # comb fraction bits below the preamble's LSB
SLOPE_PERIOD = 4096 / 12 * 256  # pilot slope ambiguity, Q8.8 samples


def parse(path):
    eq, disc, finv, inits, comb, final, pre = {}, [], [], 0, [], None, []
    overruns = []
    with open(path) as handle:
        for line in handle:
            f = line.split()
            if f[0] == "Q":
                key = (int(f[1]), int(f[2]), int(f[3]))
                eq.setdefault(key, []).append([int(v) for v in f[4:]])
            elif f[0] == "D":
                disc.append([int(v) for v in f[1:]])
            elif f[0] == "V":
                finv.append([int(v) for v in f[1:]])
            elif f[0] == "I":
                inits += 1
            elif f[0] == "C":
                comb.append(int(f[1]))
            elif f[0] == "O":
                final = [int(v) for v in f[1:]]
            elif f[0] == "P":
                pre.append([int(v) for v in f[1:]])
            elif f[0] == "X":
                overruns.append([int(v) for v in f[1:]])
    return eq, disc, finv, inits, comb, final, pre, overruns


class Checker:
    def __init__(self):
        self.errors = 0
        self.checks = 0

    def expect(self, condition, message):
        self.checks += 1
        if not condition:
            self.errors += 1
            if self.errors < 30:
                print("ERROR " + message)


def err_db(got, want):
    return 10 * np.log10(np.sum(np.abs(got - want) ** 2) / max(np.sum(np.abs(want) ** 2), 1e-30) + 1e-30)


def odd_entry_errors(comb, truth):
    """Largest magnitude and angle error of the odd-k comb entries against the true channel."""
    odd = cm.active_to_k(3 * np.arange(cm.COMB)) % 2 == 1
    ratio = comb[odd] / truth[odd]
    return np.max(np.abs(np.abs(ratio) - 1)), np.max(np.abs(np.angle(ratio)))


def check_truth(chk, key, hp, comb, paths, scale):
    """Flat channel without noise: the preamble's comb against the channel it was built from."""
    k = cm.active_to_k(3 * np.arange(cm.COMB))
    even_k = np.concatenate([np.arange(-1600, 0, 2), np.arange(2, 1601, 2)])

    def channel(ks):
        return sum(complex(re, im) * np.exp(-2j * np.pi * ks * delay / cm.N) for delay, re, im in paths)

    # Gain of the received preamble, fitted on the even bins of the input
    h_even = channel(even_k)
    gain = np.sum(hp[cm.k_to_bin(even_k)] * np.conj(h_even)) / np.sum(np.abs(h_even) ** 2)
    truth = gain * channel(k) * 2 ** COMB_FRAC / scale

    # Former rule: plain average of the neighbours, Hp(-2) alone at k = -1
    plain = np.zeros(cm.COMB, dtype=complex)
    for c, kk in enumerate(k):
        if kk % 2 == 0:
            plain[c] = hp[cm.k_to_bin(kk)]
        elif kk == -1:
            plain[c] = hp[cm.k_to_bin(-2)]
        else:
            plain[c] = (hp[cm.k_to_bin(kk - 1)] + hp[cm.k_to_bin(kk + 1)]) / 2
    plain *= 2 ** COMB_FRAC / scale
    mag, ang = odd_entry_errors(comb, truth)
    plain_mag, plain_ang = odd_entry_errors(plain, truth)
    print("comb %s odd entries vs truth: magnitude %.2e angle %.2e rad (plain average %.2e, %.2e rad)"
          % (key, mag, ang, plain_mag, plain_ang))
    # The limits sit above the rounding of 16-bit input bins near 400 LSB and well
    # below the former rule's 2 % and 0.2 rad at B = 128
    chk.expect(mag < 5e-3 and ang < 5e-3, "comb %s odd entries off the true channel" % (key,))
    chk.expect(plain_mag > 5e-3 and plain_ang > 5e-3, "comb %s ramp too small to show" % (key,))


def check_finv(chk, key, rows, hp, scale):
    """One preamble product on o_finv against Hp in units of the block's 2^e."""
    chk.expect(len(rows) == cm.N, "finv length %d" % len(rows))
    if len(rows) != cm.N:
        return
    got = rows[:, 2] + 1j * rows[:, 3]
    want = hp / scale
    e = err_db(got, want)
    print("finv %s error %.1f dB" % (key, e))
    chk.expect(e < -50, "finv error %.1f dB" % e)
    chk.expect(rows[0, 0] == 1 and rows[-1, 1] == 1 and rows[:, 0].sum() == 1 and rows[:, 1].sum() == 1,
               "finv first/last flags")
    chk.expect(np.all(got[hp == 0] == 0), "finv nonzero off the even active bins")


def main():
    folder = sys.argv[1]
    case = json.load(open(os.path.join(folder, "case.json")))
    data = np.load(os.path.join(folder, "data.npy"))
    settings = case["settings"]
    eq, disc, finv, inits, comb_trace, final, pre, overruns = parse(os.path.join(folder, "out.txt"))
    sets = cm.default_sets()
    if settings["coef"] is not None:
        pairs = np.array(settings["coef"])
        sets[1] = pairs[..., 0] + 1j * pairs[..., 1]
    model = cm.Model(sets)
    chk = Checker()
    disc_rows = {(row[1], row[2], row[3]): row for row in disc}
    disc_count = {}
    for row in disc:
        key = (row[1], row[2], row[3])
        disc_count[key] = disc_count.get(key, 0) + 1
    # Outputs expected per tag: a new run may take a frame again, and then
    # only the count shows a symbol delivered twice
    eq_expect, disc_expect = {}, {}
    cut_keys = [tuple(key) for key in settings.get("cut", [])]
    expected_inits = 0
    finv_at = 0
    pre_at = 0
    truth_done = 0
    centroid_done = 0
    truth_paths = settings.get("truth_paths", {})
    worst_h = -300.0
    reset_after = settings.get("reset_after")
    defaults_after = settings.get("defaults_after")
    cpe_errors = []

    partial_done = 0
    pending_disc = False
    for index, (info, y) in enumerate(zip(case["blocks"], data)):
        if reset_after is not None and index == reset_after:
            model.reset()
            pending_disc = False
        if defaults_after is not None and index == defaults_after:
            model.sets = cm.default_sets()
            model.reset()
            pending_disc = False
        if info["inverse"]:
            pending_disc = pending_disc or bool(info["disc"])
            continue
        if not info["complete"]:
            continue
        disc_flag = bool(info["disc"]) or pending_disc
        pending_disc = False
        if [info["gen"], info["frame"], info["symbol"]] in settings.get("dropped", []):
            key = (info["gen"], info["frame"], info["symbol"])
            chk.expect(key not in eq and key not in disc_rows, "dropped symbol %s has output" % (key,))
            continue
        key = (info["gen"], info["frame"], info["symbol"])
        scale = 2.0 ** info["exponent"]
        ydft = y * scale
        fate = info.get("fate", "normal")
        # A block queued at a re-anchor, or completed before it, leaves no trace
        if fate == "drop":
            eq_expect.setdefault(key, 0)
            disc_expect.setdefault(key, 0)
            continue
        if disc_flag:
            model.valid = False
        # A preamble pass in flight at a re-anchor writes the comb but leaves it
        # invalid, with no comb_init and no discriminator set
        if fate == "stale":
            model.preamble(ydft, info["cfg"]["root"], info["cfg"]["backoff"])
            model.valid = False
            pre_at += cm.COMB
            disc_expect.setdefault(key, 0)
            continue
        # A preamble whose window head reads as zeros leaves the comb, its
        # exponent and the discriminators alone, and feeds acquisition exactly
        # as a whole one
        if info.get("partial"):
            disc_expect.setdefault(key, 0)
            chk.expect(key not in eq, "partial preamble produced eq output %s" % (key,))
            if info["mode"] in (cm.MODE_ACQUIRE, cm.MODE_HOLDOVER):
                hp = cm.preamble_product(ydft, info["cfg"]["root"])
                check_finv(chk, key, np.array(finv[finv_at:finv_at + cm.N]), hp, scale)
                finv_at += cm.N
            partial_done += 1
            continue
        if key not in cut_keys:
            disc_expect[key] = disc_expect.get(key, 0) + 1
        if info["symbol"] == 0:
            hp = model.preamble(ydft, info["cfg"]["root"], info["cfg"]["backoff"])
            expected_inits += 1
            rows = np.array(pre[pre_at:pre_at + cm.COMB]).reshape(-1, 3)
            pre_at += cm.COMB
            chk.expect(len(rows) == cm.COMB and np.array_equal(np.sort(rows[:, 0]), np.arange(cm.COMB)),
                       "preamble %s comb writes" % (key,))
            if len(rows) == cm.COMB:
                comb = np.zeros(cm.COMB, dtype=complex)
                comb[rows[:, 0]] = rows[:, 1] + 1j * rows[:, 2]
                e = err_db(comb, model.comb * 2 ** COMB_FRAC / scale)
                print("comb %s error %.1f dB" % (key, e))
                chk.expect(e < -50, "comb %s error %.1f dB" % (key, e))
                if str(info["frame"]) in truth_paths:
                    check_truth(chk, key, hp, comb, truth_paths[str(info["frame"])], scale)
                    truth_done += 1
            chk.expect(key in disc_rows and disc_rows[key][0] == 1, "preamble disc missing for %s" % (key,))
            if key in disc_rows:
                backoff = info["cfg"]["backoff"]
                pre_want = float(np.clip(np.round(cm.preamble_timing(hp, backoff) * 256), -32768, 32767))
                pre_got = disc_rows[key][5]
                print("preamble %s timing %d want %.0f" % (key, pre_got, pre_want))
                chk.expect(abs(pre_got - pre_want) <= 2, "preamble timing %d want %.0f %s" % (pre_got, pre_want, key))
                chk.expect(disc_rows[key][8] == 0, "preamble wrapped timing %d %s" % (disc_rows[key][8], key))
                truth = settings.get("centroid", {}).get(str(info["frame"]))
                if truth is not None:
                    truth -= backoff
                    print("preamble %s timing %.3f, centroid %.3f" % (key, pre_got / 256, truth))
                    chk.expect(abs(pre_got / 256 - truth) < settings["centroid_tol"],
                               "preamble timing %.3f vs centroid %.3f" % (pre_got / 256, truth))
                    centroid_done += 1
            chk.expect(key not in eq, "preamble produced eq output %s" % (key,))
            # Acquisition runs on the preambles of ACQUIRE and HOLDOVER
            if info["mode"] in (cm.MODE_ACQUIRE, cm.MODE_HOLDOVER):
                check_finv(chk, key, np.array(finv[finv_at:finv_at + cm.N]), hp, scale)
                finv_at += cm.N
            continue

        res = model.data(ydft, info["symbol"], info["cfg"]["set"], info["cfg"]["backoff"])
        if info.get("reanchor_after"):
            demap_before = model.valid
            model.valid = False
        else:
            demap_before = model.valid
        if list(key) in settings.get("cut", []):
            continue
        eq_expect[key] = eq_expect.get(key, 0) + 1
        demap = demap_before and info["mode"] == cm.MODE_TRACK
        rows = eq.get(key)
        chk.expect(rows is not None and len(rows) == 3200, "symbol %s has %s eq bins" % (key, None if rows is None else len(rows)))
        if rows is None or len(rows) != 3200:
            continue
        rows = np.array(rows)
        bins = cm.active_to_bin(np.arange(3200))
        chk.expect(np.array_equal(rows[:, 0], bins), "bin order %s" % (key,))
        pilot = np.zeros(3200, dtype=int)
        pilot[res["pilots"]] = 1
        chk.expect(np.array_equal(rows[:, 1], pilot), "pilot flags %s" % (key,))
        chk.expect(np.all(rows[:, 2] == int(demap)), "demap %s want %d" % (key, demap))
        chk.expect(rows[0, 3] == 1 and rows[-1, 4] == 1 and rows[:, 3].sum() == 1 and rows[:, 4].sum() == 1,
                   "first/last %s" % (key,))
        ygot = rows[:, 5] + 1j * rows[:, 6]
        chk.expect(np.array_equal(ygot, y[bins]), "y differs %s" % (key,))
        hgot = (rows[:, 7] + 1j * rows[:, 8]) * scale
        # h saturates per component at the 16-bit range of y
        g = res["g"] / scale
        g = (np.clip(g.real, -32767, 32767) + 1j * np.clip(g.imag, -32767, 32767)) * scale
        saturated = np.sum(np.abs(res["g"] - g) > 0)
        if saturated:
            print("symbol %s: %d saturated h components expected" % (key, saturated))
        e = err_db(hgot, g)
        worst_h = max(worst_h, e)
        chk.expect(e < settings["h_tol_db"], "G error %.1f dB at %s" % (e, key))
        nvar_want = min(res["nvar"] / scale ** 2 * 256, U32)
        chk.expect(np.all(rows[:, 9] == rows[0, 9]), "nvar not constant %s" % (key,))
        chk.expect(abs(rows[0, 9] - nvar_want) <= 0.01 * nvar_want + 4, "eq nvar %d want %.0f %s" % (rows[0, 9], nvar_want, key))
        d = disc_rows.get(key)
        chk.expect(d is not None, "no disc for %s" % (key,))
        if d is None:
            continue
        cpe_want = res["phi"] / (2 * np.pi) * 65536
        cpe_err = (d[4] - cpe_want + 32768) % 65536 - 32768
        cpe_errors.append(cpe_err)
        print("symbol %s cpe error %.2f LSB" % (key, cpe_err))
        chk.expect(abs(cpe_err) <= 4, "cpe %d want %.1f %s" % (d[4], cpe_want, key))
        timing_want = float(np.clip(res["timing"] * 256, -32768, 32767))
        chk.expect(abs(d[5] - timing_want) <= 3, "timing %d want %.1f %s" % (d[5], timing_want, key))
        if settings["truth_timing"] is not None:
            chk.expect(abs(d[5] / 256 - settings["truth_timing"]) < 0.5, "timing %.2f vs truth %s" % (d[5] / 256, settings["truth_timing"]))
        # The wrapped timing may land on either edge of the period, and the
        # period multiples it adds are rounded to the LSB
        wrapped_want = (res["timing"] * 256 + SLOPE_PERIOD / 2) % SLOPE_PERIOD - SLOPE_PERIOD / 2
        wrapped_err = (d[8] - wrapped_want + SLOPE_PERIOD / 2) % SLOPE_PERIOD - SLOPE_PERIOD / 2
        chk.expect(abs(wrapped_err) <= 3 + 1 / 3 and abs(d[8]) <= SLOPE_PERIOD / 2 + 1,
                   "wrapped timing %d want %.1f %s" % (d[8], wrapped_want, key))
        chk.expect(abs(d[6] - nvar_want) <= 0.01 * nvar_want + 4, "disc nvar %d want %.0f %s" % (d[6], nvar_want, key))
        ppow_want = min(res["ppow"] / scale ** 2 * 256, U32)
        chk.expect(abs(d[7] - ppow_want) <= 0.002 * ppow_want + 4, "ppow %d want %.0f %s" % (d[7], ppow_want, key))

    for key, want in eq_expect.items():
        got = len(eq.get(key, [])) / 3200
        chk.expect(got == want, "symbol %s delivered %g times, want %d" % (key, got, want))
    for key, want in disc_expect.items():
        chk.expect(disc_count.get(key, 0) == want,
                   "%d discriminator sets for %s, want %d" % (disc_count.get(key, 0), key, want))
    chk.expect(inits == expected_inits, "comb_init pulses %d want %d" % (inits, expected_inits))
    chk.expect(finv_at == len(finv), "finv rows %d want %d" % (len(finv), finv_at))
    chk.expect(pre_at == len(pre), "preamble comb writes %d want %d" % (len(pre), pre_at))
    chk.expect(centroid_done == len(settings.get("centroid", {})), "centroid checks %d" % centroid_done)
    partial_want = sum(1 for info in case["blocks"] if info.get("partial"))
    chk.expect(partial_done == partial_want, "partial preamble checks %d want %d" % (partial_done, partial_want))
    chk.expect(truth_done == len(truth_paths), "true-channel comb checks %d want %d" % (truth_done, len(truth_paths)))
    chk.expect(final is not None and final[0] == settings["overrun"], "overrun count %s" % (final,))
    # Each overrun count change shows the tag of the symbol lost
    want_overruns = [[n + 1] + tag for n, tag in enumerate(settings.get("dropped", []))]
    chk.expect(overruns == want_overruns, "overrun tags %s want %s" % (overruns, want_overruns))
    chk.expect(final is not None and final[1] == int(model.valid), "final comb_valid %s want %d" % (final, model.valid))
    if "profile" in settings:
        check_profile.check(chk, folder, settings)
    print("worst G error %.1f dB, cpe error max %.2f LSB" % (worst_h, max(np.abs(cpe_errors)) if cpe_errors else 0))
    print("%d checks, %d errors" % (chk.checks, chk.errors))
    sys.exit(1 if chk.errors or chk.checks == 0 else 0)


if __name__ == "__main__":
    main()
