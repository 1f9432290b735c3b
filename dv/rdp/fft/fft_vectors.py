import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import rdp_model as model  # noqa: E402

ALL_STEPS = (1 << 10) - 1
FULL_SCALE = 32767
LOW_LEVEL = 20
RMS_LIMIT = 1.5
PEAK_LIMIT = 6.0
SAMPLE_EXTREMES = np.array([model.SAMPLE_MIN, model.SAMPLE_MAX])


def square_random(rng, vectors, size, amplitude=FULL_SCALE):
    shape = (vectors, size)
    return (rng.integers(-amplitude - 1, amplitude + 1, shape),
            rng.integers(-amplitude - 1, amplitude + 1, shape))


def tones(rng, vectors, size, amplitude):
    k = np.arange(size)
    re = np.zeros((vectors, size))
    im = np.zeros((vectors, size))
    for vector in range(vectors):
        count = vector % 3 + 1
        for _ in range(count):
            frequency = rng.uniform(0, size) if vector % 2 else float(rng.integers(0, size))
            tone = amplitude / count * np.exp(2j * np.pi * (frequency * k / size + rng.uniform()))
            re[vector] += tone.real
            im[vector] += tone.imag
    return np.round(re).astype(np.int64), np.round(im).astype(np.int64)


def mixed(rng, vectors, size):
    re = np.zeros((vectors, size), dtype=np.int64)
    im = np.zeros((vectors, size), dtype=np.int64)
    for vector in range(vectors):
        kind = vector % 4
        if kind == 0:
            re[vector], im[vector] = square_random(rng, 1, size)
        elif kind == 1:
            re[vector], im[vector] = square_random(rng, 1, size, int(rng.integers(1, 2000)))
        elif kind == 2:
            re[vector, int(rng.integers(0, size))] = SAMPLE_EXTREMES[int(rng.integers(0, 2))]
            im[vector, int(rng.integers(0, size))] = SAMPLE_EXTREMES[int(rng.integers(0, 2))]
        else:
            re[vector] = SAMPLE_EXTREMES[int(rng.integers(0, 2))]
            im[vector] = rng.choice(SAMPLE_EXTREMES, size)
    return re, im


def plan(rng, max_log):
    """Groups of vectors: (size_log, scale, re, im, options)."""
    groups = []
    quiet = {"in_gap": 0, "out_stall": 0, "long_runs": 0}
    busy = {"in_gap": 20, "out_stall": 20, "long_runs": 0}
    runs = {"in_gap": 10, "out_stall": 10, "long_runs": 1}
    clear_logs = {max_log, int(rng.integers(4, max_log))}
    for log in range(4, max_log + 1):
        size = 1 << log
        random_mask = int(rng.integers(1, ALL_STEPS))
        groups += [
            (log, ALL_STEPS, *model.accuracy_inputs(rng, size, 2, FULL_SCALE),
             dict(quiet, accuracy=1, throughput=1)),
            (log, ALL_STEPS, *model.accuracy_inputs(rng, size, 2, LOW_LEVEL),
             dict(busy, accuracy=1)),
            (log, ALL_STEPS, *tones(rng, 3, size, FULL_SCALE), dict(runs, accuracy=1)),
            (log, 0, *mixed(rng, 4, size), dict(busy)),
            (log, random_mask, *square_random(rng, 2, size, int(rng.integers(100, FULL_SCALE))),
             dict(runs)),
            (log, int(rng.integers(0, 1 << 10)), *square_random(rng, 2, size),
             {"in_gap": int(rng.integers(0, 50)), "out_stall": int(rng.integers(0, 50)),
              "long_runs": int(rng.integers(0, 2))}),
            (log, ALL_STEPS, *square_random(rng, 2, size), dict(quiet)),
            (log, ALL_STEPS, *model.accuracy_inputs(rng, size, 1, FULL_SCALE),
             dict(quiet, hold_after=size // 2 + 5, hold_length=3 * size + 17, hold_side=2)),
            (log, int(rng.integers(0, 1 << 10)), *square_random(rng, 3, size),
             dict(busy, hold_after=size + size // 3, hold_length=2 * size + 11, hold_side=1)),
            (log, int(rng.integers(0, 1 << 10)), *square_random(rng, 3, size),
             dict(runs, hold_after=int(rng.integers(0, 2 * size)), hold_length=4 * size,
                  hold_side=3)),
        ]
        if log in clear_logs:
            re, im = square_random(rng, 3, size)
            groups.append((log, int(rng.integers(0, 1 << 10)), re, im,
                           dict(busy, clear_after=int(rng.integers(size + 1, 2 * size)))))
            groups.append((log, ALL_STEPS, *tones(rng, 2, size, FULL_SCALE),
                           dict(busy, accuracy=1)))
            re, im = square_random(rng, 2, size)
            groups.append((log, ALL_STEPS, re, im, dict(busy, clear_after=2 * size)))
            groups.append((log, 0, *mixed(rng, 2, size), dict(runs)))
    # shuffle in blocks that keep a clear and its clean run together
    blocks = []
    for group in groups:
        if blocks and "clear_after" in blocks[-1][-1][4]:
            blocks[-1].append(group)
        else:
            blocks.append([group])
    order = rng.permutation(len(blocks))
    return [group for index in order for group in blocks[index]]


def generate(args):
    rng = np.random.default_rng(args.seed)
    groups = plan(rng, args.max_fft.bit_length() - 1)
    os.makedirs(args.dir, exist_ok=True)
    inputs = {}
    with open(os.path.join(args.dir, "stimulus.txt"), "w") as out:
        out.write(f"{len(groups)}\n")
        for index, (log, scale, re, im, options) in enumerate(groups):
            f_re, f_im, saturations = model.fft_fixed(re, im, scale)
            out.write(f"{log} {scale} {re.shape[0]} {options['in_gap']} {options['out_stall']} "
                      f"{options['long_runs']} {options.get('clear_after', -1)} {saturations} "
                      f"{options.get('throughput', 0)} {options.get('hold_after', 0)} "
                      f"{options.get('hold_length', 0)} {options.get('hold_side', 0)}\n")
            lines = np.stack([re.ravel(), im.ravel(), f_re.ravel(), f_im.ravel()], axis=-1) & 0xFFFF
            out.write("".join(f"{a:04x} {b:04x} {c:04x} {d:04x}\n" for a, b, c, d in lines))
            if options.get("accuracy"):
                inputs[f"re{index}"] = re
                inputs[f"im{index}"] = im
    np.savez(os.path.join(args.dir, "accuracy.npz"), **inputs)
    vectors = sum(group[2].shape[0] for group in groups)
    print(f"fft {args.max_fft}: {len(groups)} groups, {vectors} vectors")


def check(args):
    results = np.loadtxt(os.path.join(args.dir, "results.txt"), dtype=np.int64, ndmin=2)
    inputs = np.load(os.path.join(args.dir, "accuracy.npz"))
    worst_rms = 0.0
    worst_peak = 0.0
    failures = 0
    groups = 0
    for key in inputs.files:
        if not key.startswith("re"):
            continue
        index = int(key[2:])
        re = inputs[key]
        im = inputs[f"im{index}"]
        seen = results[results[:, 0] == index]
        if seen.shape[0] != re.size:
            print(f"FAIL accuracy group {index}: {seen.shape[0]} of {re.size} outputs")
            failures += 1
            continue
        rms, peak = model.accuracy(re, im, seen[:, 1].reshape(re.shape),
                                   seen[:, 2].reshape(re.shape))
        groups += 1
        worst_rms = max(worst_rms, rms)
        worst_peak = max(worst_peak, peak)
        if rms > RMS_LIMIT or peak > PEAK_LIMIT:
            print(f"FAIL accuracy group {index} size {re.shape[1]}: rms {rms:.3f} LSB "
                  f"peak {peak:.3f} LSB")
            failures += 1
    if groups == 0:
        print("FAIL accuracy: no group checked")
        failures += 1
    print(f"fft {args.max_fft} accuracy: {groups} groups, worst rms {worst_rms:.3f} LSB, "
          f"worst peak {worst_peak:.3f} LSB")
    if failures:
        print(f"TEST FAILED: {failures} accuracy failures")
        return 1
    print("TEST PASSED")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["generate", "check"])
    parser.add_argument("--max-fft", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--dir", required=True)
    args = parser.parse_args()
    if args.action == "generate":
        generate(args)
        return 0
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
