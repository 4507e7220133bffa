import numpy as np

N = 4096
HALF = 1600
COMB = 1067
ZC = 1601
TAPS = 8
POSITIONS = 25

MODE_DISABLED, MODE_ACQUIRE, MODE_SYNC, MODE_TRACK, MODE_HOLDOVER = range(5)


def active_to_k(a):
    a = np.asarray(a)
    return np.where(a < HALF, a - 1600, a - 1599)


def k_to_bin(k):
    return np.asarray(k) % N


def active_to_bin(a):
    return k_to_bin(active_to_k(a))


def prbs():
    w = [1] * 11
    for n in range(11, 3200):
        w.append(w[n - 9] ^ w[n - 11])
    return np.array(w)


PILOT_VALUE = (4.0 / 3.0) * (1 - 2 * prbs())  # by active index


def pilot_set(symbol):
    phase = (symbol - 1) % 4
    return np.arange(3 * phase, 3200, 12)


def preamble_x(root):
    """X_0 by natural bin."""
    x = np.zeros(N, dtype=complex)
    m = np.arange(1600)
    z = np.exp(-1j * np.pi * root * m * (m + 1) / ZC)
    k = np.concatenate([np.arange(-1600, 0, 2), np.arange(2, 1601, 2)])
    x[k_to_bin(k)] = np.sqrt(2) * z
    return x


def wiener_rule(start, end, snr_db=25.0):
    """MMSE taps for a uniform power-delay profile over [start, end) samples."""
    def corr(delta):
        return np.exp(-2j * np.pi * delta * (start + end) / 2 / N) * np.sinc(delta * (end - start) / N)
    t = np.arange(TAPS)
    r = corr(3 * (t[:, None] - t[None, :])) + 10 ** (-snr_db / 10) * np.eye(TAPS)
    out = np.zeros((POSITIONS, TAPS), dtype=complex)
    for j in range(POSITIONS):
        out[j] = np.linalg.solve(r.T, corr(j - 2 - 3 * t))
    return out


def quantize_q14(coef):
    return (np.round(coef.real * 2 ** 14) + 1j * np.round(coef.imag * 2 ** 14)) / 2 ** 14


def default_sets():
    return [quantize_q14(wiener_rule(16, 80)), quantize_q14(wiener_rule(0, 512))]


def window(a):
    """First comb entry and position index of the Wiener window of active index a."""
    lo, hi = (0, 533) if a < HALF else (534, 1066)
    w = min(max(a // 3 - 3, lo), hi - 7)
    return w, a - 3 * w + 2


def preamble_product(y, root):
    """Hp = Y conj(X_0) / 2 by bin, zero off the even active bins."""
    x0 = preamble_x(root)
    hp = y * np.conj(x0) / 2
    hp[x0 == 0] = 0
    return hp


class Model:
    def __init__(self, sets=None):
        self.comb = np.zeros(COMB, dtype=complex)
        self.valid = False
        self.sets = default_sets() if sets is None else sets

    def reset(self):
        self.valid = False

    def preamble(self, y, root, backoff):
        """y: DFT values by bin. Returns Hp by bin (zero off the even active bins)."""
        hp = preamble_product(y, root)
        # One bin step of the backoff ramp is taken out of each neighbour
        step = np.exp(2j * np.pi * backoff / N)
        for c in range(COMB):
            k = int(active_to_k(3 * c))
            if k % 2 == 0:
                self.comb[c] = hp[k_to_bin(k)]
            elif k == -1:
                self.comb[c] = hp[k_to_bin(-2)] / step
            else:
                self.comb[c] = (hp[k_to_bin(k - 1)] / step + hp[k_to_bin(k + 1)] * step) / 2
        self.valid = True
        return hp

    def data(self, y, symbol, wiener_set, backoff):
        """Returns a dict of the symbol's results, values in DFT units."""
        pilots = pilot_set(symbol)
        ya = y[active_to_bin(pilots)]
        xa = PILOT_VALUE[pilots]
        ca = self.comb[pilots // 3]
        r = np.sum(ya * np.conj(xa * ca))
        phi = np.angle(r)
        nvar = np.sum(np.abs(ya - xa * ca * np.exp(1j * phi)) ** 2) / (2 * len(pilots))
        ppow = np.sum(np.abs(ya) ** 2) / (len(pilots) * 16 / 9)
        ls = ya / xa * np.exp(-1j * phi)
        same = (pilots[1:] < HALF) == (pilots[:-1] < HALF)
        s = np.sum((ls[1:] * np.conj(ls[:-1]))[same])
        tau = -np.angle(s) * N / (2 * np.pi * 12)
        self.comb[pilots // 3] = ls
        coef = self.sets[wiener_set]
        h = np.zeros(3200, dtype=complex)
        for a in range(3200):
            w, j = window(a)
            h[a] = np.sum(coef[j] * self.comb[w:w + TAPS])
        return dict(phi=phi, nvar=nvar, ppow=ppow, timing=tau - backoff, g=h * np.exp(1j * phi),
                    pilots=pilots)


def preamble_timing(hp, backoff):
    """Preamble discriminator: phase slope over even bins two apart on one side of DC, less B."""
    s = 0j
    for first, last in ((4, 1600), (-1598, -2)):
        k = np.arange(first, last + 1, 2)
        s += np.sum(hp[k_to_bin(k)] * np.conj(hp[k_to_bin(k - 2)]))
    tau = -np.angle(s) * N / (2 * np.pi * 2)
    return tau - backoff


def centroid(paths):
    """Power-weighted mean delay of a list of (delay, gain) paths."""
    power = np.array([abs(gain) ** 2 for _, gain in paths])
    delay = np.array([d for d, _ in paths])
    return float(np.sum(power * delay) / np.sum(power))
