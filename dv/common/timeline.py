"""Print how many tests ran at once over a run, from the result folders of make test and make coverage."""
import argparse
import pathlib


def spans(result_dirs):
    """Start and end of every finished test, from its wall time and the time of its marker."""
    rows = []
    for result_dir in result_dirs:
        for marker in list(result_dir.glob("*.ok")) + list(result_dir.glob("*.fail")):
            time_file = marker.with_suffix(".time")
            fields = time_file.read_text().split() if time_file.exists() else []
            if len(fields) != 3:
                continue
            end = marker.stat().st_mtime
            rows.append((end - float(fields[0]), end))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dirs", nargs="+", type=pathlib.Path)
    parser.add_argument("--jobs", type=int, required=True)
    parser.add_argument("--step", type=float, default=60.0, help="seconds a bucket")
    args = parser.parse_args()
    rows = spans([path for path in args.dirs if path.is_dir()])
    if not rows:
        print("no test times to show")
        return
    first = min(start for start, _ in rows)
    last = max(end for _, end in rows)

    # Mean tests running in each bucket
    means = []
    widths = []
    bucket = first
    while bucket < last:
        top = min(bucket + args.step, last)
        busy = sum(max(0.0, min(end, top) - max(start, bucket)) for start, end in rows)
        means.append(busy / (top - bucket))
        widths.append(top - bucket)
        bucket = top
    print(f"tests running at once, mean of each {args.step:.0f} s from the first start: "
          + " ".join(f"{mean:.1f}" for mean in means))

    # Idle slots in the second half only. The mutants, proofs, lint and elab
    # are not counted, and a coverage test waiting for its model counts as
    # running, so the first half can read too low or above the job count.
    half = len(means) // 2
    idle = sum(max(0.0, args.jobs - mean) * width for mean, width in zip(means[half:], widths[half:]))
    print(f"span {last - first:.0f} s, idle slot seconds in its second half: {idle:.0f} "
          f"of {args.jobs} slots")


if __name__ == "__main__":
    main()
