import argparse
import sys

# case name, share of frames that must lie within the bound, bound in cm
TARGETS = {
    "clear_0ppm": (0.95, 10),
    "weak_0ppm": (0.90, 30),
    "clear_40ppm": (0.95, 10),
    "weak_40ppm": (0.90, 30),
}


def main():
    parser = argparse.ArgumentParser(description="judge the first-path target runs of top_fp together")
    parser.add_argument("--frames", type=int, required=True, help="frames of every case")
    parser.add_argument("files", nargs="+", help="frames.txt of every part")
    args = parser.parse_args()

    seen = {name: {} for name in TARGETS}
    for path in args.files:
        try:
            with open(path) as handle:
                lines = handle.read().splitlines()
        except OSError as error:
            print(f"{path}: {error}")
            return 1
        for line in lines:
            fields = line.split()
            if len(fields) != 7 or fields[0] not in TARGETS:
                print(f"{path}: line not understood: {line!r}")
                return 1
            seen[fields[0]][int(fields[1])] = fields

    status = 0
    print(f"{'case':<12} {'frames':>6} {'within':>7} {'share':>7} {'target':>7} {'no stamp':>8} {'joint':>6}  result")
    for name, (share, bound_cm) in TARGETS.items():
        frames = seen[name]
        missing = sorted(set(range(args.frames)) - set(frames))
        within = sum(int(fields[3]) for fields in frames.values())
        unstamped = sum(fields[2] == "-" for fields in frames.values())
        joint = sum(fields[6] == "1" for fields in frames.values())
        passed = not missing and within >= share * args.frames
        status |= not passed
        print(f"{name:<12} {len(frames):>6} {within:>7} {100 * within / args.frames:>6.1f}% "
              f"{100 * share:>4.0f}% {bound_cm:>2}cm {unstamped:>8} {joint:>6}  {'pass' if passed else 'FAIL'}")
        if missing:
            print(f"  {len(missing)} frames have no result, first {missing[:8]}")
    return status


if __name__ == "__main__":
    sys.exit(main())
