"""Directed FFT stimulus for the inverse-block discards, on the FFT test's generator."""
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "fft"))
import gen  # noqa: E402

LAST_COLUMN = 11  # inverse last flag in a stimulus row


def broken_inverse(stim, rng, length, early_last):
    """Inverse block cut after length samples, by a new block or by an early last flag."""
    start = len(stim.rows)
    stim.inverse(gen.ofdm(rng))
    stim.blocks.pop()
    stim.rows = stim.rows[:start + length]
    if early_last:
        stim.rows[-1][LAST_COLUMN] = 1
    stim.lose()


def inverse_abort(rng):
    stim = gen.Stimulus(rng)
    stim.symbol(gen.ofdm(rng), frame=2, symbol=1)

    # new block in mid-block: the first is dropped, the second kept
    broken_inverse(stim, rng, 1500, early_last=False)
    stim.inverse(gen.ofdm(rng))
    stim.idle(9000)

    # last flag before the block is full
    broken_inverse(stim, rng, 2000, early_last=True)
    stim.idle(9000)
    stim.symbol(gen.ofdm(rng), frame=2, symbol=5)
    stim.inverse(gen.ofdm(rng))
    return stim


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True, choices=["inverse_abort"])
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    inverse_abort(rng).write(pathlib.Path(args.out), drain=14000)


if __name__ == "__main__":
    main()
