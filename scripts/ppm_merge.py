"""Judge the clock-offset target over the frames.txt files of several runs of disjoint trials."""
import argparse
import math
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trials", type=int, required=True)
    parser.add_argument("--target", type=float, default=0.1)
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    rows = {}
    for name in args.files:
        try:
            handle = open(name)
        except OSError:
            print(f"{name}: missing")
            return 1
        with handle:
            for number, line in enumerate(handle, 1):
                words = line.split()
                if len(words) != 5:
                    print(f"{name}:{number}: unparsed line: {line.rstrip()}")
                    return 1
                trial = int(words[0])
                if trial in rows:
                    print(f"{name}:{number}: trial {trial} appears twice")
                    return 1
                rows[trial] = (float(words[1]), float(words[2]), words[3], int(words[4]))

    missing = sorted(set(range(args.trials)) - set(rows))
    errors = [estimate - ppm for ppm, estimate, _, _ in rows.values() if not math.isnan(estimate)]
    failed = [(trial, row[2]) for trial, row in sorted(rows.items()) if math.isnan(row[1])]
    rms = math.sqrt(sum(e * e for e in errors) / len(errors)) if errors else float("nan")
    largest = max((abs(e) for e in errors), default=float("nan"))
    full = sum(row[3] for row in rows.values())
    print(f"clock offset error {rms:.4f} ppm rms over {len(errors)} of {args.trials} frames, largest "
          f"{largest:.4f} ppm, {full} with a full fit")
    print(f"frames without an estimate: {failed if failed else 'none'}")
    if missing:
        print(f"trials not run: {len(missing)} (first {missing[0]})")
    return 0 if not missing and not failed and rms < args.target else 1


if __name__ == "__main__":
    sys.exit(main())
