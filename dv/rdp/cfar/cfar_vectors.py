import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import rdp_model as model  # noqa: E402

QUIET = {"in_gap": 0, "out_stall": 0, "long_runs": 0}
BUSY = {"in_gap": 20, "out_stall": 20, "long_runs": 0}
RUNS = {"in_gap": 10, "out_stall": 10, "long_runs": 1}
MEASURE_CELLS = 4096


def noise_map(rng, rows, cols, mean, targets=0, gain=30.0):
    power = rng.exponential(mean, (rows, cols))
    for _ in range(targets):
        power[rng.integers(0, rows), rng.integers(0, cols)] += gain * mean * rng.uniform(0.5, 2)
    return np.minimum(np.round(power), model.WORD_MAX).astype(np.int64)


def cfar_fields(rows, cols, **fields):
    desc = {"c": cols, "nc": cols, "r_bins": rows, "n": max(rows, 16), "channels": 1,
            "doppler_pass": 1, "cfar": 1, "min_range": 0, "max_range": rows - 1, "capacity": 0}
    desc.update(fields)
    return desc


def disabled_fields(rng):
    # Fields of tests that are off carry any value
    return {"doppler_mode": int(rng.integers(0, 4)), "doppler_guard": int(rng.integers(0, 8)),
            "doppler_train": int(rng.integers(0, 32)),
            "doppler_alpha": int(rng.integers(0, 1 << 16)),
            "range_mode": int(rng.integers(0, 4)), "range_guard": int(rng.integers(0, 8)),
            "range_train": int(rng.integers(0, 16)), "range_alpha": int(rng.integers(0, 1 << 16))}


def random_tests(rng, rows, cols, doppler_mode=None, range_mode=None):
    fields = disabled_fields(rng)
    if doppler_mode is not None:
        while True:
            guard = int(rng.integers(0, 5))
            train = 1 << int(rng.integers(0, 5))
            if 2 * (guard + train) + 1 <= cols:
                break
        fields.update(doppler_test=1, doppler_mode=doppler_mode, doppler_guard=guard,
                      doppler_train=train, doppler_alpha=int(rng.integers(256, 16 * 256)))
    if range_mode is not None:
        while True:
            guard = int(rng.integers(0, 5))
            train = 1 << int(rng.integers(0, 4))
            if 2 * (guard + train) + 1 <= rows:
                break
        fields.update(range_test=1, range_mode=range_mode, range_guard=guard, range_train=train,
                      range_alpha=int(rng.integers(256, 16 * 256)))
    return fields


def plan(rng, max_rows, max_cols):
    cases = []

    def add(desc, power, options, note):
        cases.append((desc, power, options, note))

    # Every pair of modes, random windows
    for doppler_mode in range(3):
        for range_mode in range(3):
            rows = 8 * int(rng.integers(3, 9))
            cols = min(1 << int(rng.integers(5, 8)), max_cols)
            desc = cfar_fields(rows, cols, peak_test=int(rng.integers(0, 2)),
                               **random_tests(rng, rows, cols, doppler_mode, range_mode))
            add(desc, noise_map(rng, rows, cols, 1000, targets=12),
                [BUSY, RUNS, QUIET][(doppler_mode + range_mode) % 3], "modes")

    # Each test alone in every mode
    for mode in range(3):
        rows, cols = 32, 64
        add(cfar_fields(rows, cols, **random_tests(rng, rows, cols, doppler_mode=mode)),
            noise_map(rng, rows, cols, 500, targets=8), BUSY, "doppler only")
        add(cfar_fields(rows, cols, **random_tests(rng, rows, cols, range_mode=mode)),
            noise_map(rng, rows, cols, 500, targets=8), RUNS, "range only")

    # Guard and training ends
    for guard in (0, 4):
        for doppler_train, range_train in ((1, 1), (16, 8)):
            rows, cols = 32, 64
            for mode in range(3):
                desc = cfar_fields(rows, cols, doppler_test=1, range_test=1, doppler_mode=mode,
                                   range_mode=(mode + 1) % 3, doppler_guard=guard,
                                   doppler_train=doppler_train, range_guard=guard,
                                   range_train=range_train, doppler_alpha=3 * 256,
                                   range_alpha=3 * 256)
                add(desc, noise_map(rng, rows, cols, 2000, targets=10), BUSY, "guard/train ends")

    # Window ends: smallest map with windows that just fit, largest map
    doppler_windows = ((3, 4), (4, 2), (0, 4), (0, 1))
    range_windows = ((1, 2), (2, 1), (0, 2), (0, 1))
    for index in range(16):
        doppler_guard, doppler_train = doppler_windows[index % 4]
        range_guard, range_train = range_windows[index // 4]
        mode = index % 3
        desc = cfar_fields(8, 16, doppler_test=1, range_test=1, peak_test=int(index % 2),
                           doppler_mode=mode, range_mode=2 - mode, doppler_guard=doppler_guard,
                           doppler_train=doppler_train, range_guard=range_guard,
                           range_train=range_train, doppler_alpha=2 * 256, range_alpha=2 * 256)
        add(desc, noise_map(rng, 8, 16, 100, targets=3), [RUNS, BUSY][index % 2], "C=16 R=8")
    desc = cfar_fields(max_rows, max_cols, doppler_test=1, range_test=1, peak_test=1,
                       doppler_mode=0, range_mode=1, doppler_guard=4, doppler_train=16,
                       range_guard=4, range_train=8, doppler_alpha=5 * 256, range_alpha=5 * 256)
    add(desc, noise_map(rng, max_rows, max_cols, 1e6, targets=200), QUIET, "largest map")

    # Limits and peak test
    for low, high in ((0, 0), (7, 7), (3, 20), (23, 23), (0, 23)):
        desc = cfar_fields(24, 32, peak_test=1, min_range=low, max_range=high,
                           **disabled_fields(rng))
        add(desc, noise_map(rng, 24, 32, 100, targets=5), BUSY, "limits, peak")
    peaks = np.zeros((16, 32), dtype=np.int64)
    peaks[0, 0] = peaks[15, 31] = peaks[0, 31] = peaks[15, 0] = 5
    peaks[7, 5] = peaks[7, 6] = 9
    peaks[3, 10] = peaks[4, 10] = 7
    add(cfar_fields(16, 32, peak_test=1), peaks, QUIET, "peak edges and ties")

    # No test enabled, all-equal and all-zero maps
    add(cfar_fields(8, 16, **disabled_fields(rng)), noise_map(rng, 8, 16, 10), BUSY, "no test")
    add(cfar_fields(16, 32, min_range=5, max_range=9, **disabled_fields(rng)),
        noise_map(rng, 16, 32, 10), RUNS, "no test, limits")
    for mode in range(3):
        for alpha in (256, 257):
            for value in (0, 12345, model.WORD_MAX):
                desc = cfar_fields(16, 32, doppler_test=1, range_test=1, peak_test=1,
                                   doppler_mode=mode, range_mode=mode, doppler_guard=1,
                                   doppler_train=4, range_guard=1, range_train=2,
                                   doppler_alpha=alpha, range_alpha=alpha)
                add(desc, np.full((16, 32), value, dtype=np.int64), QUIET, "all equal")

    # Low-level noise, every mode and training length
    for mode in range(3):
        for doppler_train in (1, 2, 4, 8, 16):
            range_train = min(doppler_train, 8)
            desc = cfar_fields(40, 64, doppler_test=1, range_test=1, doppler_mode=mode,
                               range_mode=mode, doppler_guard=int(rng.integers(0, 5)),
                               doppler_train=doppler_train, range_guard=int(rng.integers(0, 5)),
                               range_train=range_train,
                               doppler_alpha=int(rng.choice([256, 257, 300, 384, 511, 640])),
                               range_alpha=int(rng.choice([255, 256, 270, 320, 448, 700])))
            power = rng.integers(0, int(rng.choice([2, 4, 8])), (40, 64))
            add(desc, power, [QUIET, BUSY][doppler_train % 2], "low-level")

    # Large values: sums past 32 bits
    for mode in range(3):
        desc = cfar_fields(32, 64, doppler_test=1, range_test=1, peak_test=0, doppler_mode=mode,
                           range_mode=mode, doppler_guard=2, doppler_train=16, range_guard=2,
                           range_train=8, doppler_alpha=int(rng.integers(200, 300)),
                           range_alpha=int(rng.integers(200, 300)))
        power = model.WORD_MAX - rng.integers(0, 1 << 28, (32, 64))
        add(desc, power, BUSY, "large values")
    desc = cfar_fields(32, 64, doppler_test=1, range_test=1, doppler_guard=0, doppler_train=16,
                       range_guard=0, range_train=8, doppler_alpha=0xFFFF, range_alpha=0xFFFF)
    add(desc, np.full((32, 64), model.WORD_MAX, dtype=np.int64), QUIET, "largest alpha")

    # Random settings and stalls
    for _ in range(40):
        cols = min(1 << int(rng.integers(4, 9)), max_cols)
        rows = 8 * int(rng.integers(1, 13))
        doppler_mode = int(rng.integers(0, 3)) if rng.integers(0, 3) else None
        range_mode = int(rng.integers(0, 3)) if rng.integers(0, 3) else None
        if range_mode is not None and rows < 3:
            range_mode = None
        low = int(rng.integers(0, rows))
        desc = cfar_fields(rows, cols, peak_test=int(rng.integers(0, 2)), min_range=low,
                           max_range=int(rng.integers(low, rows)),
                           **random_tests(rng, rows, cols, doppler_mode, range_mode))
        options = {"in_gap": int(rng.integers(0, 60)), "out_stall": int(rng.integers(0, 60)),
                   "long_runs": int(rng.integers(0, 2))}
        add(desc, noise_map(rng, rows, cols, float(rng.choice([3, 1e3, 1e8])),
                            targets=int(rng.integers(0, 10))), options, "random")

    # Long stalls of the values, the records or both
    for side, after in ((2, 100), (1, 300), (3, 200)):
        for fields in ({}, {"range_test": 1, "range_train": 4, "range_alpha": 301},
                       {"range_test": 1, "range_train": 8, "range_guard": 4, "range_alpha": 301},
                       {"doppler_test": 1, "doppler_train": 4, "doppler_alpha": 301,
                        "peak_test": 1}):
            add(cfar_fields(32, 64, **fields), noise_map(rng, 32, 64, 500, targets=8),
                dict(QUIET, hold_after=after, hold_length=600, hold_side=side), "long stall")

    # Clear in the middle of a map, then the same map again
    rows, cols = 24, 64
    desc = cfar_fields(rows, cols, peak_test=1, **random_tests(rng, rows, cols, 1, 2))
    power = noise_map(rng, rows, cols, 300, targets=6)
    add(desc, power, dict(BUSY, clear_after=int(rng.integers(cols, rows * cols // 2))), "clear")
    add(desc, power, BUSY, "after clear")

    # Cycles per cell with every test on
    shapes = ((64, max_cols), (256, min(128, max_cols)), (max_rows, 16), (8, 16), (64, 64))
    for rows, cols in shapes:
        desc = cfar_fields(rows, cols, doppler_test=1, range_test=1, peak_test=1,
                           doppler_mode=1, range_mode=0, doppler_guard=2, doppler_train=4,
                           range_guard=1, range_train=2, doppler_alpha=4 * 256,
                           range_alpha=4 * 256, min_range=1, max_range=rows - 2)
        add(desc, noise_map(rng, rows, cols, 1e4, targets=rows * cols // 256),
            dict(QUIET, measure=1), "cycles per cell")
    return cases


def measure(power, options):
    # 1 reports the cycles per cell, 2 also holds them to the target
    if not options.get("measure"):
        return 0
    return 2 if power.size >= MEASURE_CELLS else 1


def generate(args):
    rng = np.random.default_rng(args.seed)
    cases = plan(rng, args.max_r, args.max_c)
    os.makedirs(args.dir, exist_ok=True)
    total_records = 0
    near_cells = 0
    with open(os.path.join(args.dir, "stimulus.txt"), "w") as out:
        out.write(f"{len(cases)}\n")
        for desc, power, options, note in cases:
            records, count = model.cfar(power, desc, all_records=True)
            total_records += count
            detect = model.cfar_map(power, desc)[0]
            float_detect, near = model.cfar_float(power, desc)
            near_cells += int(np.count_nonzero(near & (detect != float_detect)))
            if ((detect != float_detect) & ~near).any():
                raise SystemExit(f"model: fixed and float CFAR differ away from a threshold "
                                 f"({note})")
            data = model.encode_desc(desc)
            words = [int.from_bytes(data[8 * w:8 * w + 8], "little") for w in range(8)]
            out.write(" ".join(f"{w:016x}" for w in words))
            out.write(f" {options['in_gap']} {options['out_stall']} {options['long_runs']} "
                      f"{options.get('clear_after', -1)} {measure(power, options)} {count} "
                      f"{options.get('hold_after', 0)} {options.get('hold_length', 0)} "
                      f"{options.get('hold_side', 0)} {note.replace(' ', '_')}\n")
            out.write("".join(f"{v:08x}\n" for v in power.ravel()))
            for record in records:
                data = model.encode_record(record)
                out.write(f"{int.from_bytes(data[8:], 'little'):016x} "
                          f"{int.from_bytes(data[:8], 'little'):016x}\n")
    cells = sum(case[1].size for case in cases)
    print(f"cfar {args.max_r}/{args.max_c}: {len(cases)} maps, {cells} cells, "
          f"{total_records} records, "
          f"{near_cells} cells within 0.1% of a threshold decided apart from float64")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--max-r", type=int, default=512, help="MaxRangeFft of the build")
    parser.add_argument("--max-c", type=int, default=256, help="MaxDopplerFft of the build")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--dir", required=True)
    generate(parser.parse_args())
    return 0


if __name__ == "__main__":
    sys.exit(main())
