"""Check the ephemeris predictor's log against exact evaluation of the segments."""
import pathlib
import sys
from fractions import Fraction

MIN_LEAD_Q = 65536 << 16
VALID_Q = 1 << 48            # 2^32 samples in Q48.16
BLOCK = 256
SETTLE_SLOTS = 3 * BLOCK + 16  # a boundary may find the evaluator busy
FCW_TOL = 16                 # FCW LSBs
DELAY_TOL = 1 << 26          # 2^-40 samples
MASK = (1 << 64) - 1
# A step of T between slots from 0.5 up to 1.5 samples continues the stream
STEP_MIN = 1 << 15
STEP_MAX = 3 << 15


def signed(value, bits=64):
    return value - (1 << bits) if value >> (bits - 1) else value


def load_segments(path):
    segments = []
    for line in path.read_text().split("\n"):
        if line.strip():
            words = [signed(int(w, 16)) for w in line.split()]
            segments.append((words[:4], words[4:]))
    return segments


def poly(coefs, tau):
    return sum(Fraction(c) * tau**i for i, c in enumerate(coefs))


def main():
    folder = pathlib.Path(sys.argv[1])
    segments = load_segments(folder / "segments.txt")
    rows = []
    for line in (folder / "out.txt").read_text().split("\n"):
        if line:
            rows.append(line.split())

    active = None          # (index, start)
    pending = None
    settle_until = None    # end of the time a marked output may last
    mark_due = False       # the first slot of a break must be marked
    marked_slots = 0
    late_loads = 0
    small_steps = 0
    expired_value = None
    failures = 0
    checked = 0
    worst_hz = 0.0
    worst_samples = 0.0
    activations = 0
    rejections = 0
    # Commands act from the slot whose T they carry, and outputs come a few
    # cycles later in the log, so commands are applied by T
    commands = []
    wanted = (2, 1)
    for row in rows:
        if row[0] == "X":
            wanted = (int(row[1]), int(row[2]))
        if row[0] in "JL":
            commands.append((int(row[1], 16), row))
        elif row[0] in "AW":
            commands.append((int(row[2], 16), row))
        elif row[0] in "CE":
            commands.append((int(row[1], 16), row))
    commands.sort(key=lambda item: item[0])
    previous = (0, 0)
    for row in rows:
        if row[0] != "S":
            continue
        t_row = int(row[1], 16)
        while commands and commands[0][0] <= t_row:
            command = commands.pop(0)[1]
            kind = command[0]
            if kind in "JL":
                # A step that the stream continues across is never marked, and
                # the ramps run on within a slope of the loaded line. A break
                # without a result ready is marked from its first slot until
                # it is followed, while a segment is active and not expired.
                t_load, t_before = int(command[1], 16), int(command[2], 16)
                late_loads += kind == "L"
                if STEP_MIN <= signed((t_load - t_before) & MASK) < STEP_MAX:
                    small_steps += 1
                    settle_until = None
                    mark_due = False
                else:
                    settle_until = t_load + SETTLE_SLOTS * 65536
                    mark_due = active is not None and expired_value is None
            elif kind == "E":
                # an epoch load in time is followed from its first slot
                settle_until = None
                mark_due = False
            elif kind == "A":
                t_now, start = int(command[2], 16), int(command[3], 16)
                if signed((start - t_now) & MASK) >= MIN_LEAD_Q:
                    pending = (int(command[1]), start)
                else:
                    rejections += 1
            elif kind == "C":
                pending = None
            else:
                active = (int(command[1]), int(command[3], 16))
                pending = None
                expired_value = None
        t, fcw, delay = int(row[1], 16), signed(int(row[2], 16), 48), signed(int(row[3], 16))
        stale = row[4] == "1"
        if mark_due and not stale:
            failures += 1
            print(f"slot at T {t:x} not marked after a break of T")
        mark_due = False
        if stale:
            if settle_until is None or signed((t - settle_until) & MASK) >= 0:
                failures += 1
                print(f"slot at T {t:x} marked outside the time after a break without a result")
            marked_slots += 1
            continue
        # the mark ends once, when the ramps follow the new line
        settle_until = None
        if pending is not None and signed((t - pending[1]) & MASK) >= 0:
            active = pending
            pending = None
            activations += 1
            expired_value = None
        if active is None:
            if fcw != 0 or delay != 0:
                failures += 1
                print(f"output {fcw} {delay} before any segment at T {t:x}")
            checked += 1
            continue
        age = (t - active[1]) & MASK
        if age >= VALID_Q and age < (1 << 63):
            if expired_value is None:
                expired_value = (fcw, delay)
                # slots without data are not logged, so allow two slopes
                if abs(fcw - previous[0]) > 2 * FCW_TOL or abs(delay - previous[1]) > 2 * DELAY_TOL:
                    failures += 1
                    print(f"expiry at T {t:x} did not hold the last value")
            elif (fcw, delay) != expired_value:
                failures += 1
                print(f"value moved after expiry at T {t:x}")
            checked += 1
            previous = (fcw, delay)
            continue
        tau = Fraction(signed(age), 1 << 40)
        dop, dly = segments[active[0]]
        exact_fcw = poly(dop, tau) / 65536
        exact_delay = poly(dly, tau)
        error_fcw = float(fcw - exact_fcw)
        error_delay = float(delay - exact_delay)
        worst_hz = max(worst_hz, abs(error_fcw) * 400e6 / 2**48)
        worst_samples = max(worst_samples, abs(error_delay) / 2**40)
        if abs(error_fcw) > FCW_TOL or abs(error_delay) > DELAY_TOL:
            failures += 1
            if failures < 20:
                print(f"T {t:x} fcw {fcw} exact {float(exact_fcw):.1f} "
                      f"delay {delay} exact {float(exact_delay):.1f}")
        checked += 1
        previous = (fcw, delay)

    print(f"checked {checked} slots, {activations} activations, {rejections} rejections, "
          f"{late_loads} late loads, {small_steps} steps inside the stream's limits, "
          f"{marked_slots} marked slots, "
          f"worst Doppler error {worst_hz:.3e} Hz, worst delay error {worst_samples:.3e} samples")
    if checked < 10000 or (activations, rejections) != wanted:
        print("the run did not reach every case")
        failures += 1
    if failures:
        print(f"FAILED with {failures} mismatches")
        sys.exit(1)
    print("PASSED")


if __name__ == "__main__":
    main()
