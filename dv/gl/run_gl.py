import argparse
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "tests"))
import run_e2e as e2e  # noqa: E402
import scenarios as sc  # noqa: E402
import scenarios_ends as se  # noqa: E402


def main(argv):
    ap = argparse.ArgumentParser(description="Run one scenario of the smallest build on a "
                                             "simulator command and check it against the model.")
    ap.add_argument("--out", required=True)
    ap.add_argument("--scene", default="gl_min_short")
    ap.add_argument("--max-cycles", type=int, default=400_000)
    ap.add_argument("--timeout", type=int, default=4 * 3600, help="seconds")
    ap.add_argument("sim", nargs="+", help="simulator command, before its plusargs")
    args = ap.parse_args(argv)

    out = Path(args.out)
    name, cmd, scene = sc.build([args.scene], out, se.SCENARIOS)[0]
    if scene.variant != "min":
        print(f"FAIL {name} is a scene of the {scene.variant} build")
        return 1

    # The checker must pass the float32 shadow first
    shadow = out / f"{name}.shadow.log"
    scene.shadow_log(shadow)
    problems = e2e.check(out / f"{name}.json", shadow)[0]
    if problems:
        print(f"FAIL self-test {name}: {problems[0]}")
        return 1

    log = out / f"{name}.log"
    log.unlink(missing_ok=True)
    start = time.time()
    command = args.sim + [f"+CMD={cmd}", f"+LOG={log}", f"+MAX_CYCLES={args.max_cycles}"]
    try:
        with open(out / f"{name}.out", "w") as fh:
            rc = subprocess.run(command, stdout=fh, stderr=subprocess.STDOUT,
                                timeout=args.timeout).returncode
    except subprocess.TimeoutExpired:
        print(f"FAIL {name}: no result within {args.timeout} s")
        return 1
    seconds = time.time() - start

    if not log.exists():
        print(f"FAIL {name}: no log {log} (see {out / f'{name}.out'})")
        return 1
    problems, notes, stats = e2e.check(out / f"{name}.json", log)
    if rc != 0:
        problems.insert(0, f"simulator exit code {rc}")
    for text in notes:
        print(f"  note {name}: {text}")
    cycles = [line for line in (out / f"{name}.out").read_text().splitlines()
              if line.startswith(("PASS", "FAIL"))]
    print(f"{'FAIL' if problems else 'PASS'} {name}: {stats['frames']} frames, "
          f"{stats['records']} records, max position error {stats['pos_err'] * 1000:.3f} mm, "
          f"{seconds:.0f} s{', ' + cycles[-1] if cycles else ''}")
    for text in problems[:e2e.MAX_PROBLEMS]:
        print(f"  {text}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
