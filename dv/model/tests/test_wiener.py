import pathlib
import sys
import unittest

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from cupref import wiener  # noqa: E402
from cupref import waveform as wf  # noqa: E402

# Interpolation error that costs at most 0.5 dB of EVM at 25 dB SNR
ERROR_DB = -35.0


def error_db(delay, taps, first):
    h = np.exp(-2j * np.pi * wf.ACTIVE_K * delay / wf.FFT_N)
    estimate = wiener.interpolate(h[wf.COMB_A], taps, first)
    return 10 * np.log10(np.mean(np.abs(estimate - h) ** 2))


class DefaultSets(unittest.TestCase):
    def test_path_at_default_backoff(self):
        # a single path lies B samples after the window start, where the loop holds the first path
        for set_number, (t1, t2) in wiener.PROFILES.items():
            taps, first = wiener.design(t1, t2)
            for delay in (wf.BACKOFF_DEFAULT, wf.BACKOFF_DEFAULT + 30):
                with self.subTest(set=set_number, delay=delay):
                    self.assertLess(error_db(delay, taps, first), ERROR_DB)


if __name__ == "__main__":
    unittest.main()
