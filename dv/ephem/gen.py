"""Write the segments and the run plan of an ephemeris predictor test case."""
import argparse
import pathlib

RATE_HZ = 400e6
FCW_UNIT = 2.0**64 / RATE_HZ      # coefficient units per Hz
DELAY_UNIT = 2.0**40             # coefficient units per sample
TAU_SAMPLES = 2**24


def doppler(hz, rate_hz_s, accel_hz_s2, jerk_hz_s3):
    """Cubic in tau (2^24 samples) from a Taylor series in seconds."""
    tau_s = TAU_SAMPLES / RATE_HZ
    terms = [hz, rate_hz_s * tau_s, accel_hz_s2 * tau_s**2 / 2, jerk_hz_s3 * tau_s**3 / 6]
    return [int(round(v * FCW_UNIT)) for v in terms]


def delay(samples, rate, accel_per_s2, jerk_per_s3):
    tau_s = TAU_SAMPLES / RATE_HZ
    terms = [samples, rate * TAU_SAMPLES, accel_per_s2 * RATE_HZ * tau_s**2 / 2,
             jerk_per_s3 * RATE_HZ * tau_s**3 / 6]
    return [int(round(v * DELAY_UNIT)) for v in terms]


def hex64(value):
    return f"{value & (2**64 - 1):016x}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # worst coefficients: +-600 kHz, 6 kHz/s, 23 ppm, large higher terms
    segments = [
        (doppler(600e3, -6e3, 40.0, -3.0), delay(1.0e6, 23e-6, 2e-6, -1e-7)),
        (doppler(-600e3, 6e3, -40.0, 3.0), delay(3.0e6, -23e-6, -2e-6, 1e-7)),
        (doppler(-5e3, -6e3, 0.0, 0.0), delay(2.0e5, 10e-6, 0.0, 0.0)),
    ]
    lines = []
    for dop, dly in segments:
        lines.append(" ".join(hex64(v) for v in dop + dly))
    (out / "segments.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
