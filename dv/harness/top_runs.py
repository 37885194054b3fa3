#!/usr/bin/env python3

import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

SUMMARY = re.compile(r"^summary .*\bcycles=(\d+)\b.*\berrors=(\d+)")
ERROR = re.compile(r"^(ERROR|%Error|MISSED)")


def parse(spec):
    parts = spec.split(":")
    if len(parts) not in (2, 3):
        raise SystemExit(f"bad run {spec}, expected NAME:SEED or NAME:SEED:CYCLES")
    name, seed = parts[0], int(parts[1])
    cycles = int(parts[2]) if len(parts) == 3 else 0
    return name, seed, cycles


def run_one(args, spec):
    name, seed, cycles = parse(spec)
    test = name.split("@")[0]
    command = [args.bin, f"--test={test}", f"--seed={seed}"]
    if cycles:
        command.append(f"--run-cycles={cycles}")
    if name.endswith("@rand"):
        command += ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    command += [f"--known-check={check}" for check in args.known_checks]
    command += [f"--skip-check={check}" for check in args.skip_check]
    suffix = f"-{cycles}" if cycles and args.cycles_in_name else ""
    log = os.path.join(args.logs, f"{name}-{seed}{suffix}.log")
    # a coverage build writes its counts next to the log, any other build ignores the option
    command.append("+verilator+coverage+file+" + log[:-len(".log")] + ".dat")
    start = time.time()
    with open(log, "w") as out:
        status = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT).returncode
    seconds = time.time() - start

    ran = None
    errors = None
    measures = []
    first_error = ""
    with open(log, errors="replace") as text:
        for line in text:
            match = SUMMARY.match(line)
            if match:
                ran, errors = int(match.group(1)), int(match.group(2))
            if line.startswith("MEASURE "):
                measures.append(line[len("MEASURE "):].strip())
            if not first_error and ERROR.match(line):
                first_error = line.strip()
    # a run without its summary line did not finish, whatever its status
    passed = status == 0 and ran is not None and errors == 0
    return {
        "spec": spec, "name": name, "seed": seed, "cycles": cycles, "ran": ran or 0, "passed": passed,
        "status": status, "log": log, "seconds": seconds, "measures": measures, "error": first_error,
    }


def read_list(path):
    if not path:
        return set()
    with open(path) as text:
        return {line.split("#")[0].strip() for line in text if line.split("#")[0].strip()}


def commit_id():
    try:
        head = subprocess.run(["git", "rev-parse", "--short", "HEAD"], capture_output=True, text=True).stdout.strip()
        dirty = subprocess.run(["git", "status", "--porcelain", "--untracked-files=no"], capture_output=True,
                               text=True).stdout.strip()
        return head + ("-dirty" if dirty else "") if head else "unknown"
    except OSError:
        return "unknown"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bin", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--min-cycles", type=int, default=0, help="cycles that the runs must total")
    parser.add_argument("--min-seeds", type=int, default=0, help="distinct seeds the runs must use")
    parser.add_argument("--kinds", default="", help="comma-separated stream kinds that must all appear")
    parser.add_argument("--known-failing", default="dv/harness/known_failing.txt",
                        help="file of runs and checks that are known to fail")
    parser.add_argument("--summary", default="", help="file that takes the totals")
    parser.add_argument("--worst", action="store_true", help="print the worst value of each measurement")
    parser.add_argument("--cycles-in-name", action="store_true")
    parser.add_argument("--skip-check", action="append", default=[],
                        help="every-cycle check that the model cannot support, off in every run")
    parser.add_argument("runs", nargs="*")
    args = parser.parse_args()

    os.makedirs(args.logs, exist_ok=True)
    listed = read_list(args.known_failing)
    args.known_checks = sorted(entry.split()[1] for entry in listed if entry.startswith("check "))
    known = {entry for entry in listed if not entry.startswith("check ")}
    for spec in args.runs:
        parse(spec)

    results = []
    started = time.time()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for result in pool.map(lambda spec: run_one(args, spec), args.runs):
            results.append(result)
            word = "PASS" if result["passed"] else ("MISSED" if result["status"] == 3 else "FAIL")
            line = f"{word} {result['name']} seed {result['seed']} {result['ran']} cycles {result['seconds']:.0f}s"
            for measure in result["measures"]:
                line += " " + measure
            if not result["passed"]:
                line += f" {result['log']}: {result['error'] or 'no summary line'}"
                if result["spec"] in known:
                    line += " (known failing)"
            print(line, flush=True)

    failed = [r for r in results if not r["passed"] and r["spec"] not in known]
    known_failed = [r for r in results if not r["passed"] and r["spec"] in known]
    for r in results:
        if r["passed"] and r["spec"] in known:
            print(f"note: {r['spec']} is listed as known failing but passed")
    total = sum(r["ran"] for r in results)
    seeds = {r["seed"] for r in results}
    kinds = {r["name"].split("@")[0] for r in results} | {"rand" for r in results if r["name"].endswith("@rand")}

    problems = []
    if total < args.min_cycles:
        problems.append(f"the runs total {total} cycles, fewer than {args.min_cycles}")
    if len(seeds) < args.min_seeds:
        problems.append(f"the runs use {len(seeds)} seeds, fewer than {args.min_seeds}")
    for kind in filter(None, args.kinds.split(",")):
        if kind not in kinds:
            problems.append(f"no run of kind {kind}")

    if args.worst:
        worst = {}
        for r in results:
            for measure in r["measures"]:
                fields = dict(item.split("=", 1) for item in measure.split() if "=" in item)
                name, value = fields.get("name"), fields.get("value")
                if name is None or value is None:
                    continue
                # latencies and lost slots are worst when highest, rates and ratios when lowest
                higher_is_worse = fields.get("unit") in ("cycles", "slots")
                key = float(value)
                best = worst.get(name)
                if best is None or (key > best[0] if higher_is_worse else key < best[0]):
                    worst[name] = (key, value, r["seed"])
        for name, (_, value, seed) in sorted(worst.items()):
            count = sum(1 for r in results for m in r["measures"] if f"name={name} " in m + " ")
            print(f"worst {name} {value} (seed {seed}) over {count} runs")

    print(f"{len(results) - len(failed) - len(known_failed)} passed, {len(failed)} failed, "
          f"{len(known_failed)} known failing, {total} cycles over {len(seeds)} seeds")
    run_seconds = sum(r["seconds"] for r in results)
    if run_seconds > 0:
        print(f"{total / run_seconds:.0f} cycles per second of run time, {run_seconds:.0f} s of run time, "
              f"{time.time() - started:.0f} s of wall time")
    for problem in problems:
        print(problem)

    if args.summary:
        with open(args.summary, "w") as out:
            out.write(f"commit {commit_id()}\n")
            out.write(f"runs {len(results)}\n")
            out.write(f"cycles {total}\n")
            out.write(f"failures {len(failed) + len(known_failed)}\n")
            out.write(f"seconds {time.time() - started:.0f}\n")
            for r in results:
                if not r["passed"]:
                    out.write(f"failed {r['spec']} {r['log']}: {r['error'] or 'no summary line'}\n")
            for problem in problems:
                out.write(f"problem {problem}\n")
        print(f"summary written to {args.summary}")

    return 1 if failed or problems else 0


if __name__ == "__main__":
    sys.exit(main())
