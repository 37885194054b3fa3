#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

CAPS_LINE = re.compile(r"^CAPS mix=(\S+) commits=(\d+) t0=(\d+) t1=(\d+) t2=(\d+) t3=(\d+) from=(\d+) to=(\d+) "
                       r".*level_errors=(\d+)")
BLOCKS_LINE = re.compile(r"^BLOCKS t(\d+) cycles=(\d+) from=(\d+) blocks=(\d+):(.*)")
COUNTS = re.compile(r" (stall_cap|miss_hold|hold_unsure)=([-0-9,]+)")

KNOWN_FAILING = "dv/harness/known_failing.txt"
REGS_HEADER = "sw/include/gw_regs.h"
ISOLATION_WINDOW = 32000


def known_checks():
    # every-cycle checks listed as known failing report a count instead of failing the run
    if not os.path.exists(KNOWN_FAILING):
        return []
    with open(KNOWN_FAILING) as text:
        return ["--known-check=" + line.split()[1] for line in text if line.startswith("check ")]


def parse(log, status, seconds):
    result = {"status": status, "log": log, "commits": None, "threads": None, "level_errors": None, "levels": [],
              "counts": {}, "seconds": seconds, "window": None, "blocks": {}, "block_cycles": None,
              "block_from": None, "problem": None}
    with open(log) as text:
        for line in text:
            found = CAPS_LINE.match(line)
            blocks = BLOCKS_LINE.match(line)
            if found:
                result["commits"] = int(found.group(2))
                result["threads"] = [int(found.group(k)) for k in range(3, 7)]
                result["window"] = (int(found.group(7)), int(found.group(8)))
                result["level_errors"] = int(found.group(9))
                for name, values in COUNTS.findall(line):
                    result["counts"][name] = [int(value) for value in values.split(",")]
            elif blocks:
                counts = [int(word) for word in blocks.group(5).split()]
                if len(counts) != int(blocks.group(4)):
                    result["problem"] = "BLOCKS line of t%s holds %d counts, not %s" % (
                        blocks.group(1), len(counts), blocks.group(4))
                result["blocks"][int(blocks.group(1))] = counts
                result["block_cycles"] = int(blocks.group(2))
                result["block_from"] = int(blocks.group(3))
            elif line.startswith("LEVELS epoch"):
                result["levels"].append(line.split(":", 1)[1].split())
    if result["problem"]:
        result["commits"] = None
    return result


def failure(result):
    # the first error line of a failed run, else its last line
    if result["problem"]:
        return result["problem"]
    last = "empty log"
    with open(result["log"]) as text:
        for line in text:
            if re.match(r"(ERROR|%Error|FAIL)", line):
                return line.strip()
            if line.strip():
                last = line.strip()
    if result["status"] == 0 and result["commits"] is None:
        return "no CAPS line (%s)" % last
    return last


def rate(result):
    start, end = result["window"]
    return result["commits"] / (end - start) if end > start else 0.0


def passing(log, window=None, block_cycles=None):
    if not os.path.exists(log):
        return None
    with open(log) as text:
        if not any(line.startswith("PASS test=") for line in text):
            return None
    result = parse(log, 0, 0.0)
    if not usable(result) or window is not None and result["window"] != window:
        return None
    if block_cycles and (result["block_cycles"] != block_cycles or len(result["blocks"]) != 4):
        return None
    return result


def run(binary, log, arguments, nice, reuse=False, window=None, block_cycles=None):
    # a passing log of the same run and window is taken as it is, so that a cut sweep can go on
    if reuse:
        result = passing(log, window, block_cycles)
        if result:
            result["reused"] = True
            return result
    coverage = "+verilator+coverage+file+" + os.path.splitext(log)[0] + ".dat"
    command = (["nice", "-n", str(nice)] if nice else []) + [binary] + arguments + known_checks() + [coverage]
    start = time.time()
    with open(log, "w") as out:
        status = subprocess.call(command, stdout=out, stderr=subprocess.STDOUT)
    return parse(log, status, time.time() - start)


def mix_names(path):
    names = []
    with open(path) as text:
        for line in text:
            words = line.split("#", 1)[0].split()
            if len(words) == 2 and words[0] == "mix":
                names.append(words[1])
    return names


def usable(result):
    return result["status"] == 0 and result["commits"] is not None


def known_missed(path):
    if not path or not os.path.exists(path):
        return set()
    return {line.strip() for line in open(path) if line.strip()}


def judge(options, levels, labels, results, name, seed):
    mine = {label: results[(name, seed, label)] for label in labels}
    outcome = {"name": name, "seed": seed,
               "broken": [(label, failure(result)) for label, result in mine.items() if not usable(result)]}
    fixed = [(level, mine["fixed%d" % level]) for level in levels if usable(mine["fixed%d" % level])]
    long = sorted((int(label[4:]), result) for label, result in mine.items() if label.startswith("long") and
                  usable(result))
    outcome["curve"] = [(level, result["commits"]) for level, result in fixed]
    outcome["long_curve"] = [(level, result["commits"]) for level, result in long]
    if outcome["broken"] or not fixed:
        return outcome

    # commits per cycle, which is the total over equal windows
    best_level, best_result = max(fixed, key=lambda point: rate(point[1]))
    best = rate(best_result)
    at = {level: rate(result) for level, result in fixed}
    outcome.update(best_level=best_level, best=best_result["commits"], best_rate=best)
    outcome["fixed_window"] = best_result["window"]
    # the best level counts as discriminating only where it beats both LEVEL_INIT and HIGH by more than 3%
    if options.init in at and options.high in at:
        outcome["spread"] = best / max(at[options.init], at[options.high]) - 1

    # adaptive runs are judged against the best long run, whose window is their own
    bar = best
    if long:
        long_level, long_result = max(long, key=lambda point: point[1]["commits"])
        bar = rate(long_result)
        outcome.update(long_level=long_level, long_best=long_result["commits"], long_rate=bar,
                       long_window=long_result["window"])
    for label in ("global", "thread"):
        if label not in mine:
            continue
        if long and mine[label]["window"] != long_result["window"]:
            outcome["broken"].append((label, "window %d to %d, long fixed window %d to %d" % (
                mine[label]["window"] + long_result["window"])))
            continue
        outcome[label] = mine[label]["commits"]
        outcome[label + "_ratio"] = rate(mine[label]) / bar if bar else 0.0
        outcome[label + "_short_ratio"] = rate(mine[label]) / best if best else 0.0
        outcome[label + "_errors"] = mine[label]["level_errors"]
        outcome["adaptive_window"] = mine[label]["window"]
    if "thread" in outcome:
        outcome["within"] = outcome["thread_ratio"] >= 0.97
        outcome["levels"] = mine["thread"]["levels"]
    return outcome


def describe(outcome):
    lines = ["mix %s seed %d" % (outcome["name"], outcome["seed"]),
             "  sweep " + " ".join("%d:%d" % point for point in outcome["curve"])]
    if outcome["long_curve"]:
        lines.append("  long " + " ".join("%d:%d" % point for point in outcome["long_curve"]))
    for label, reason in outcome["broken"]:
        lines.append("  FAIL %s: %s" % (label, reason))
    if "best" not in outcome:
        return lines
    text = "  short best %d (%.4f per cycle) at level %d" % (outcome["best"], outcome["best_rate"],
                                                            outcome["best_level"])
    if "spread" in outcome:
        text += ", %+.1f%% over the better of LEVEL_INIT and HIGH" % (100 * outcome["spread"])
    lines.append(text)
    if "long_level" in outcome:
        lines.append("  long best %d (%.4f per cycle) at level %d, %+.2f%% against the short best rate" % (
            outcome["long_best"], outcome["long_rate"], outcome["long_level"],
            100 * (outcome["long_rate"] / outcome["best_rate"] - 1)))
    text = ""
    if "global" in outcome:
        text += ", global %d (%.3f, short %.3f)" % (outcome["global"], outcome["global_ratio"],
                                                    outcome["global_short_ratio"])
    if "thread" in outcome:
        text += ", per-thread %d (%.3f, short %.3f), %s" % (
            outcome["thread"], outcome["thread_ratio"], outcome["thread_short_ratio"],
            "within 3%" if outcome["within"] else "not within 3%")
    errors = outcome.get("global_errors", 0) + outcome.get("thread_errors", 0)
    if errors:
        text += ", %d level reads differ from the reference" % errors
    if text:
        lines.append("  " + text[2:])
    return lines


def register_writes(options, fixed=False):
    # fixed mode reads neither THRESHOLD, GUARD nor TRIAL, so a long fixed run writes only SETTLE
    writes = []
    if options.threshold is not None and not fixed:
        writes.append("--reg-write=%#x=%d" % (register_address("GW_THRESHOLD"), options.threshold))
    if options.settle is not None:
        writes.append("--reg-write=%#x=%d" % (register_address("GW_SETTLE"), options.settle))
    if options.guard is not None and not fixed:
        writes.append("--reg-write=%#x=%d" % (register_address("GW_GUARD"), options.guard))
    if options.trial is not None and not fixed:
        writes.append("--reg-write=%#x=%d" % (register_address("GW_TRIAL"), options.trial))
    return writes


def register_address(name):
    with open(REGS_HEADER) as text:
        for line in text:
            words = line.split()
            if len(words) >= 3 and words[0] == "#define" and words[1] == name:
                return int(words[2].rstrip("uU"), 0)
    sys.exit("%s has no %s, so the RTL that has that register has not landed" % (REGS_HEADER, name))


def long_levels(options, best):
    return [level for level in (best - options.step, best, best + options.step) if options.low <= level <= options.high]


def sweep(options):
    names = options.mix or mix_names(options.mixes)
    levels = options.levels or list(range(options.low, options.high, options.step)) + [options.high]
    fixed_labels = ["fixed%d" % level for level in levels]
    long_stage = options.long or bool(options.adaptive)
    fixed_epoch = options.fixed_epoch or options.epoch
    fixed_epochs = options.fixed_epochs or options.epochs
    bounds = ["--low=%d" % options.low, "--high=%d" % options.high, "--step=%d" % options.step,
              "--init=%d" % options.init]
    if options.block_cycles:
        bounds.append("--block-cycles=%d" % options.block_cycles)
    common = ["--test=caps-mix", "--mix-file=" + options.mixes] + bounds
    adaptive = ["--epoch=%d" % options.epoch, "--epochs=%d" % options.epochs] + register_writes(options)
    long = ["--epoch=%d" % options.epoch, "--epochs=%d" % options.epochs, "--cap-mode=fixed"] + \
        register_writes(options, fixed=True)
    fixed = ["--epoch=%d" % fixed_epoch, "--epochs=%d" % fixed_epochs, "--cap-mode=fixed"]
    extra = {"global": adaptive + ["--cap-mode=global"], "thread": adaptive + ["--cap-mode=thread", "--print-levels=1"]}
    # the window starts at the end of epoch 0 and ends with the run
    fixed_window = (fixed_epoch, fixed_epoch * fixed_epochs)
    adaptive_window = (options.epoch, options.epoch * options.epochs)
    print("sweep of %d mixes on seeds %s: levels %s, %s, %d runs%s" % (
        len(names), " ".join(map(str, options.seeds)), " ".join(map(str, levels)),
        " ".join(options.adaptive) or "no adaptive mode",
        len(names) * (len(levels) + len(options.adaptive)) * len(options.seeds),
        " and up to 3 long fixed runs per mix and seed" if long_stage else ""), flush=True)
    print("fixed runs: EPOCH %d, %d epochs, window %d to %d" % ((fixed_epoch, fixed_epochs) + fixed_window))
    if long_stage:
        print("long fixed runs at the short best level and one STEP either side: EPOCH %d, %d epochs, window %d to "
              "%d, %s" % ((options.epoch, options.epochs) + adaptive_window +
                          (" ".join(register_writes(options, fixed=True)) or "reset SETTLE",)))
    if options.adaptive:
        print("adaptive runs: EPOCH %d, %d epochs, window %d to %d, %s" % (
            (options.epoch, options.epochs) + adaptive_window +
            (" ".join(register_writes(options)) or "THRESHOLD scaled from EPOCH",)))

    # seed by seed, so that a cut run still has whole seeds
    labels = {(name, seed): fixed_labels + options.adaptive for seed in options.seeds for name in names}
    results = {}
    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        pending = {}

        def submit(name, seed, label):
            log = os.path.join(options.logs, "caps-%s-%d-%s.log" % (name, seed, label))
            arguments = common + ["--seed=%d" % seed, "--mix=" + name]
            if label.startswith("fixed"):
                arguments += fixed + ["--level=%s" % label[5:]]
            elif label.startswith("long"):
                arguments += long + ["--level=%s" % label[4:]]
            else:
                arguments += extra[label]
            window = adaptive_window if label in extra or label.startswith("long") else fixed_window
            reuse = options.reuse or (options.reuse_fixed and label.startswith(("fixed", "long")))
            future = pool.submit(run, options.binary, log, arguments, options.nice, reuse, window,
                                 options.block_cycles)
            pending[future] = (name, seed, label)

        for seed in options.seeds:
            for name in names:
                for label in labels[(name, seed)]:
                    submit(name, seed, label)
        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                name, seed, label = pending.pop(future)
                result = future.result()
                results[(name, seed, label)] = result
                print("run %s seed %d %s: %s, %.0f s" % (name, seed, label, result["commits"] if usable(result) else
                                                          "FAIL, see %s: %s" % (result["log"], failure(result)),
                                                          result["seconds"]), flush=True)

                # the long runs start once every short level of the mix and seed has passed
                short = [results.get((name, seed, other)) for other in fixed_labels]
                if long_stage and label.startswith("fixed") and all(short) and all(map(usable, short)):
                    best = max(zip(levels, short), key=lambda point: rate(point[1]))[0]
                    for level in long_levels(options, best):
                        labels[(name, seed)].append("long%d" % level)
                        submit(name, seed, "long%d" % level)
                if all((name, seed, other) in results for other in labels[(name, seed)]):
                    outcomes[(name, seed)] = judge(options, levels, labels[(name, seed)], results, name, seed)
                    print("\n".join(describe(outcomes[(name, seed)])), flush=True)

    failed = False
    met = {}
    print("summary")
    reused = sorted(key[2] for key, result in results.items() if result.get("reused"))
    if reused:
        print("%d runs taken from the passing logs of an earlier sweep in %s" % (len(reused), options.logs))
    for seed in options.seeds:
        for name in names:
            outcome = outcomes[(name, seed)]
            print("\n".join(describe(outcome)))
            failed = failed or bool(outcome["broken"])
        judged = [outcomes[(name, seed)] for name in names if "within" in outcomes[(name, seed)]]
        spread = [outcome for outcome in judged if outcome.get("spread", 0) > 0.03]
        met[seed] = sum(outcome["within"] for outcome in judged)
        print("seed %d: %d of %d mixes within 3%%, %d mixes with the best level more than 3%% over LEVEL_INIT "
              "and HIGH (best level %s)" % (seed, met[seed], len(names), len(spread),
                                            " ".join(str(outcome["best_level"]) for outcome in spread)))
    status = 1 if failed else 0
    if "thread" in options.adaptive:
        worst = min(options.seeds, key=lambda seed: met[seed])
        print("%d of %d mixes, worst of seeds %s (seed %d)" % (met[worst], len(names),
                                                               " ".join(map(str, options.seeds)), worst))
        if met[worst] < 8 and len(names) == 10:
            if "adaptive_caps" in known_missed(options.known):
                print("known issue: adaptive_caps missed its target")
            else:
                status = 1
    if options.report:
        write_report(options, names, outcomes, long_stage)
    return status


def write_report(options, names, outcomes, long_stage):
    with open(options.report, "w") as out:
        out.write("short fixed runs: EPOCH %d, %d epochs, LOW %d, HIGH %d, STEP %d, LEVEL_INIT %d\n" % (
            options.fixed_epoch or options.epoch, options.fixed_epochs or options.epochs, options.low, options.high,
            options.step, options.init))
        if long_stage:
            out.write("long fixed runs: EPOCH %d, %d epochs, %s, at the short best level and one STEP either side\n" % (
                options.epoch, options.epochs, " ".join(register_writes(options, fixed=True)) or "reset SETTLE"))
        if options.adaptive:
            out.write("adaptive runs: EPOCH %d, %d epochs, %s, as a ratio to the best long run and to the short best\n"
                      % (options.epoch, options.epochs,
                         " ".join(register_writes(options)) or "THRESHOLD scaled from EPOCH"))
        for seed in options.seeds:
            for name in names:
                outcome = outcomes[(name, seed)]
                out.write("\n".join(describe(outcome)) + "\n")
                if outcome.get("levels"):
                    out.write("  per-thread LEVEL reads, one epoch per group: %s\n" % " ".join(
                        "/".join(group) for group in outcome["levels"]))


def epoch_counts(blocks, size, skip):
    counts = blocks[skip:]
    return [sum(counts[k:k + size]) for k in range(0, len(counts) - size + 1, size)]


def pooled(series):
    # standard deviation of the epoch counts about each run's own mean, and of the difference of adjacent epochs
    square = 0.0
    freedom = 0
    differences = []
    total = 0
    count = 0
    for counts in series:
        if len(counts) < 2:
            continue
        mean = sum(counts) / len(counts)
        square += sum((value - mean) ** 2 for value in counts)
        freedom += len(counts) - 1
        differences += [later - earlier for earlier, later in zip(counts, counts[1:])]
        total += sum(counts)
        count += len(counts)
    if not freedom:
        return None
    mean = total / count
    sigma = (square / freedom) ** 0.5
    sigma_difference = (sum(value * value for value in differences) / len(differences)) ** 0.5
    return {"mean": mean, "sigma": sigma, "sigma_difference": sigma_difference, "pairs": len(differences)}


def spread(options):
    names = options.mix or mix_names(options.mixes)
    levels = options.levels or list(range(options.low, options.high, options.step)) + [options.high]
    if options.long:
        return long_spread(options, names, levels)
    broken = []
    tables = []
    for name in names:
        runs = {}
        for seed in options.seeds:
            for level in levels:
                log = os.path.join(options.logs, "caps-%s-%d-fixed%d.log" % (name, seed, level))
                result = parse(log, 0, 0.0) if os.path.exists(log) else None
                passed = result is not None and any(line.startswith("PASS test=") for line in open(log))
                if not passed or not usable(result) or len(result["blocks"]) != 4:
                    broken.append(log)
                    continue
                runs[(seed, level)] = result
        # a seed without every level has no best level, so none of its runs is used
        for seed in options.seeds:
            if any((seed, level) not in runs for level in levels):
                runs = {key: result for key, result in runs.items() if key[0] != seed}
        if not runs:
            continue
        block = next(iter(runs.values()))["block_cycles"]
        skip = options.skip // block

        # per seed: best level by commits per block over the analysed blocks, and the one-STEP change near it
        near = []
        steps = []
        best_levels = []
        for seed in options.seeds:
            curve = {}
            for level in levels:
                if (seed, level) in runs:
                    blocks = runs[(seed, level)]["blocks"]
                    totals = [sum(blocks[t][k] for t in range(4)) for k in range(skip, len(blocks[0]))]
                    curve[level] = sum(totals) / len(totals) if totals else 0.0
            if not curve:
                continue
            best = max(curve, key=curve.get)
            best_levels.append(best)
            around = [level for level in curve if abs(level - best) <= options.near * options.step]
            near += [(seed, level) for level in around]
            pairs = [(low, high) for low, high in zip(around, around[1:]) if high - low == options.step]
            steps += [abs(curve[high] - curve[low]) / curve[best] for low, high in pairs]
            neighbors = [curve[level] for level in (best - options.step, best + options.step) if level in curve]
            if neighbors:
                steps_at_best = (curve[best] - max(neighbors)) / curve[best]
                blocks = runs[(seed, best)]["blocks"]
                threads = [sum(blocks[t][skip:]) / (block * (len(blocks[t]) - skip)) for t in range(4)]
                tables.append(("best", name, seed, best, curve[best] * 1.0 / block, steps_at_best, threads))
        step_change = sum(steps) / len(steps) if steps else None
        tables.append(("step", name, best_levels, step_change))

        # epoch 0 runs at LEVEL_INIT, so the first blocks of the window show the move by one STEP to the fixed level
        for level in (options.init - options.step, options.init + options.step):
            profile = []
            for seed in options.seeds:
                if (seed, level) not in runs:
                    continue
                blocks = runs[(seed, level)]["blocks"]
                totals = [sum(blocks[t][k] for t in range(4)) for k in range(len(blocks[0]))]
                steady = totals[skip:]
                mean = sum(steady) / len(steady)
                sigma = (sum((value - mean) ** 2 for value in steady) / (len(steady) - 1)) ** 0.5
                profile.append(([value / mean - 1 for value in totals[:options.transient]], sigma / mean))
            if profile:
                average = [sum(item[0][k] for item in profile) / len(profile) for k in range(options.transient)]
                noise = (sum(item[1] ** 2 for item in profile) / len(profile)) ** 0.5 / len(profile) ** 0.5
                tables.append(("transient", name, level, average, noise))

        # spread at each epoch length over the runs near the best level
        for length in options.lengths:
            if length % block:
                sys.exit("epoch length %d is not a whole number of %d-cycle blocks" % (length, block))
            size = length // block
            totals = []
            threads = [[] for _ in range(4)]
            for key in near:
                blocks = runs[key]["blocks"]
                whole = [sum(blocks[t][k] for t in range(4)) for k in range(len(blocks[0]))]
                totals.append(epoch_counts(whole, size, skip))
                for t in range(4):
                    threads[t].append(epoch_counts(blocks[t], size, skip))
            tables.append(("spread", name, length, pooled(totals), [pooled(series) for series in threads]))

    lines = ["spread of the fixed runs: %d-cycle blocks, first %d cycles of each window left out, levels within %d "
             "STEP of the best of each seed pooled" % (block, options.skip, options.near)]
    lines.append("best level per seed (commits per cycle, best less its better neighbor, per cycle of each thread)")
    for row in tables:
        if row[0] == "best":
            lines.append("  %-14s seed %d level %3d  %.3f per cycle  %+.2f%%  %s" % (
                row[1], row[2], row[3], row[4], 100 * row[5], "/".join("%.3f" % value for value in row[6])))
    lines.append("one-STEP change between adjacent levels near the best, mean relative to the best")
    for row in tables:
        if row[0] == "step":
            lines.append("  %-14s best %s  %s" % (row[1], "/".join(map(str, row[2])),
                                                  "none" if row[3] is None else "%.2f%%" % (100 * row[3])))
    lines.append("per-epoch spread: L, mean total, sigma total (rel), sigma of adjacent difference (uops, rel), "
                 "pairs, per thread sigma of adjacent difference relative to the thread mean t0/t1/t2/t3")
    for row in tables:
        if row[0] != "spread":
            continue
        name, length, total, threads = row[1:]
        if total is None:
            lines.append("  %-14s L %5d  too few epochs" % (name, length))
            continue
        per_thread = "/".join("-" if item is None or not item["mean"] else "%.1f" % (
            100 * item["sigma_difference"] / item["mean"]) for item in threads)
        lines.append("  %-14s L %5d  mean %8.0f  sigma %6.1f (%.2f%%)  diff %6.1f (%.2f%%)  pairs %3d  threads %s%%" % (
            name, length, total["mean"], total["sigma"], 100 * total["sigma"] / total["mean"],
            total["sigma_difference"], 100 * total["sigma_difference"] / total["mean"], total["pairs"], per_thread))
    lines.append("first blocks after the move from LEVEL_INIT %d to the fixed level, total relative to the rest of the "
                 "window, mean of the seeds, and the standard error of that mean for one block" % options.init)
    for row in tables:
        if row[0] == "transient":
            lines.append("  %-14s level %3d  %s  (block noise %.1f%%)" % (
                row[1], row[2], " ".join("%+.1f" % (100 * value) for value in row[3]), 100 * row[4]))
    for log in broken:
        lines.append("FAIL no passing run with blocks: %s" % log)
    print("\n".join(lines))
    if options.report:
        with open(options.report, "w") as out:
            out.write("\n".join(lines) + "\n")
    return 1 if broken else 0


def trial_sums(result, options, pairs):
    # counted sums of each epoch from SETTLE on, then per group of 2P epochs the sums at the reference (even)
    # and trial (odd) positions, per thread
    block = result["block_cycles"]
    if options.epoch % block or options.settle % block or result["block_from"] != options.epoch:
        return None
    size = options.epoch // block
    skip = options.settle // block
    blocks = result["blocks"]
    counts = [[sum(blocks[t][k + skip:k + size]) for k in range(0, len(blocks[t]) - size + 1, size)]
              for t in range(4)]
    groups = []
    for first in range(0, len(counts[0]) - 2 * pairs + 1, 2 * pairs):
        reference = [sum(counts[t][first + 2 * k] for k in range(pairs)) for t in range(4)]
        trial = [sum(counts[t][first + 2 * k + 1] for k in range(pairs)) for t in range(4)]
        groups.append((reference, trial))
    return groups


def rms(values):
    return (sum(value * value for value in values) / len(values)) ** 0.5 if values else None


def long_spread(options, names, levels):
    if options.settle is None or not options.block_cycles:
        sys.exit("the spread of the long runs needs --settle and --block-cycles")
    window = (options.epoch, options.epoch * options.epochs)
    broken = []
    rows = []
    for name in names:
        best_levels = []
        changes = []
        chosen = []
        for seed in options.seeds:
            short = {}
            for level in levels:
                log = os.path.join(options.logs, "caps-%s-%d-fixed%d.log" % (name, seed, level))
                result = passing(log)
                if result is None:
                    broken.append("no passing short run: " + log)
                else:
                    short[level] = result
            if len(short) < len(levels):
                continue
            best = max(levels, key=lambda level: rate(short[level]))
            runs = {}
            for level in long_levels(options, best):
                log = os.path.join(options.logs, "caps-%s-%d-long%d.log" % (name, seed, level))
                result = passing(log, window, options.block_cycles)
                if result is None:
                    broken.append("no passing long run with %d-cycle blocks over %d to %d: %s" % (
                        (options.block_cycles,) + window + (log,)))
                else:
                    runs[level] = result
            if len(runs) < len(long_levels(options, best)):
                continue

            # equal windows, so commits compare directly
            top = max(runs, key=lambda level: runs[level]["commits"])
            best_levels.append("%d/%d" % (best, top))
            ordered = sorted(runs)
            changes += [abs(runs[high]["commits"] - runs[low]["commits"]) / runs[top]["commits"]
                        for low, high in zip(ordered, ordered[1:]) if high - low == options.step]
            chosen.append(runs[top])
        if len(chosen) < len(options.seeds):
            continue

        groups = {pairs: [] for pairs in (1, 2, 3, 4)}
        for result in chosen:
            for pairs in groups:
                sums = trial_sums(result, options, pairs)
                if sums is None:
                    broken.append("blocks of %s do not start at EPOCH or do not divide EPOCH and SETTLE" %
                                  result["log"])
                    break
                groups[pairs] += sums
        if not all(groups.values()):
            continue

        total = []
        threads = []
        for pairs, sums in sorted(groups.items()):
            differences = [sum(trial) / sum(reference) - 1 for reference, trial in sums if sum(reference)]
            total.append((rms(differences), sum(sum(reference) for reference, _ in sums) / len(sums), len(sums)))
            per_thread = []
            for t in range(4):
                relative = rms([trial[t] / reference[t] - 1 for reference, trial in sums if reference[t]])
                absolute = rms([trial[t] - reference[t] for reference, trial in sums])
                per_thread.append((relative, absolute, sum(reference[t] for reference, _ in sums) / len(sums)))
            threads.append(per_thread)
        rows.append((name, best_levels, sum(changes) / len(changes) if changes else None, total, threads))

    lines = ["trial noise at equal levels: long fixed runs at the best long level of every seed, epochs of %d cycles "
             "counted from cycle %d, alternate epochs summed P at a time as reference and trial, RMS over the run "
             "of the trial sum less the reference sum as a percent of the reference sum" % (options.epoch,
                                                                                          options.settle),
             "mix               short/long best per seed   one-STEP    P=1      P=2      P=3      P=4      "
             "reference sum at P=1, groups"]
    for name, best_levels, change, total, _ in rows:
        lines.append("%-16s  %-25s  %7s  %s  %8.0f  %3d" % (
            name, " ".join(best_levels), "-" if change is None else "%.2f%%" % (100 * change),
            " ".join("%7.2f%%" % (100 * item[0]) for item in total), total[0][1], total[0][2]))
    lines += ["", "guard: the same per thread, percent of the thread's reference sum and RMS in micro-ops, with the "
              "mean reference sum at P=1",
              "mix               thread  P=1               P=2               P=3               P=4               "
              "reference"]
    for name, _, _, _, threads in rows:
        for t in range(4):
            cells = []
            for per_thread in threads:
                relative, absolute, _ = per_thread[t]
                cells.append("%6s (%6.1f)" % ("-" if relative is None else "%.2f%%" % (100 * relative), absolute))
            lines.append("%-16s  t%d      %s  %8.0f" % (name, t, "  ".join(cells), threads[0][t][2]))
    lines.append("")
    lines.append("one-STEP: mean over seeds of the change of the window total between adjacent long levels, relative "
                 "to the best long run of the seed")
    for message in broken:
        lines.append("FAIL " + message)
    print("\n".join(lines))
    if options.report:
        with open(options.report, "w") as out:
            out.write("\n".join(lines) + "\n")
    return 1 if broken else 0


def level_range(levels, thread):
    seen = [int(group[thread]) for group in levels if int(group[thread]) >= 0]
    return "%d-%d" % (min(seen), max(seen)) if seen else "none"


def isolation(options):
    known = known_missed(options.known)
    arguments = []
    if options.cap_mode:
        arguments.append("--cap-mode=" + options.cap_mode)
    if options.isolation_epoch:
        arguments += ["--epoch=%d" % options.isolation_epoch, "--print-levels=1"] + register_writes(options)
        # at least 20 epoch ends in the window, wherever it falls against the epochs
        if 21 * options.isolation_epoch > ISOLATION_WINDOW:
            arguments.append("--window-cycles=%d" % (21 * options.isolation_epoch))
    suffix = "-" + options.cap_mode if options.cap_mode else ""
    runs = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for kind in options.kinds:
            for seed in options.seeds:
                for baseline in (0, 1):
                    log = os.path.join(options.logs, "isolation-%s-%d-%s%s.log" % (
                        kind, seed, "idle" if baseline else "chain", suffix))
                    command = ["--test=isolation-" + kind, "--seed=%d" % seed, "--baseline=%d" % baseline]
                    runs[(kind, seed, baseline)] = pool.submit(run, options.binary, log, command + arguments,
                                                               options.nice, options.reuse)

    status = 0
    for kind in options.kinds:
        neighbors = [1, 2] if kind == "two" else [1, 2, 3]
        lowest = {t: None for t in neighbors}
        misses = []
        broken = False
        for seed in options.seeds:
            idle = runs[(kind, seed, 1)].result()
            chain = runs[(kind, seed, 0)].result()
            for result in (idle, chain):
                if not usable(result):
                    print("FAIL isolation-%s seed %d, see %s" % (kind, seed, result["log"]))
                    broken = True
            if broken:
                continue
            misses.append(chain["threads"][0])
            ratios = {}
            for t in neighbors:
                ratios[t] = chain["threads"][t] / idle["threads"][t] if idle["threads"][t] else 0.0
                lowest[t] = ratios[t] if lowest[t] is None else min(lowest[t], ratios[t])
            # per neighbor: ratio, STALL_CAP and miss hold cycles with the chain, STALL_CAP alone, LEVEL range
            line = "isolation-%s seed %d" % (kind, seed)
            for t in neighbors:
                line += " t%d=%.3f stall_cap=%s/%s miss_hold=%s/%s" % (
                    t, ratios[t], chain["counts"].get("stall_cap", ["?"] * 4)[t],
                    idle["counts"].get("stall_cap", ["?"] * 4)[t], chain["counts"].get("miss_hold", ["?"] * 4)[t],
                    chain["counts"].get("hold_unsure", ["?"] * 4)[t])
                if chain["levels"]:
                    line += " levels=%s" % level_range(chain["levels"], t)
            if chain["levels"]:
                line += " t0 levels=%s epochs=%d" % (level_range(chain["levels"], 0), len(chain["levels"]))
            line += " t0 stall_cap=%s miss_hold=%s" % (chain["counts"].get("stall_cap", ["?"])[0],
                                                      chain["counts"].get("miss_hold", ["?"])[0])
            errors = chain["level_errors"] + idle["level_errors"]
            if errors:
                line += " level_errors=%d" % errors
            print(line, flush=True)
        if broken:
            status = 1
            continue
        name = "isolation_" + kind + ("_" + options.cap_mode if options.cap_mode else "")
        worst = min(lowest.values())
        # every micro-op of thread 0 is a load on the chain, so its commits in the window are its misses
        enough = min(misses) >= 100
        result = "met" if worst >= 0.85 and enough else "missed"
        print("MEASURE name=%s value=%.3f target=0.85 unit=ratio %s misses=%s seeds=%s result=%s" % (
            name, worst, " ".join("t%d=%.3f" % (t, lowest[t]) for t in neighbors),
            ",".join(str(count) for count in misses), ",".join(str(seed) for seed in options.seeds), result))
        if result == "missed":
            if name in known:
                print("known issue: %s missed its target" % name)
            else:
                status = 1
    return status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("what", choices=["sweep", "isolation", "spread"])
    parser.add_argument("--binary", default="build/top/obj/Vgw_tb_top")
    parser.add_argument("--logs", default="build/caps/logs")
    parser.add_argument("--jobs", type=int, default=6)
    parser.add_argument("--nice", type=int, default=10)
    parser.add_argument("--mixes", default="dv/tests/cases/caps_mixes.txt")
    parser.add_argument("--mix", nargs="+", help="only these mixes")
    parser.add_argument("--levels", nargs="+", type=int, help="only these fixed levels")
    parser.add_argument("--adaptive", nargs="*", default=["global", "thread"], choices=["global", "thread"])
    parser.add_argument("--epoch", type=int, default=512)
    parser.add_argument("--epochs", type=int, default=101)
    parser.add_argument("--low", type=int, default=8)
    parser.add_argument("--high", type=int, default=128)
    parser.add_argument("--step", type=int, default=8)
    parser.add_argument("--init", type=int, default=40)
    parser.add_argument("--seeds", nargs="+", type=int, default=[1, 2, 3])
    parser.add_argument("--fixed-epoch", type=int, help="EPOCH of the fixed runs, which sets their window")
    parser.add_argument("--fixed-epochs", type=int, help="length of the fixed runs in epochs")
    parser.add_argument("--threshold", type=int, help="THRESHOLD of the adaptive runs, else scaled from EPOCH")
    parser.add_argument("--settle", type=int, help="SETTLE of the adaptive runs")
    parser.add_argument("--guard", type=lambda text: int(text, 0), help="GUARD of the adaptive runs (SHIFT and SLACK fields)")
    parser.add_argument("--trial", type=lambda text: int(text, 0), help="TRIAL of the adaptive runs (PAIRS and "
                        "BAR_SHIFT fields)")
    parser.add_argument("--block-cycles", type=int, help="print commits per block of this many cycles")
    parser.add_argument("--lengths", nargs="+", type=int, default=[512, 1024, 2048, 3072, 4096, 8192])
    parser.add_argument("--skip", type=int, default=1024, help="cycles of the fixed window left out of the spread")
    parser.add_argument("--transient", type=int, default=12, help="blocks shown after the move from LEVEL_INIT")
    parser.add_argument("--near", type=int, default=2, help="levels pooled for the spread, in STEPs from the best")
    parser.add_argument("--report")
    parser.add_argument("--reuse", action="store_true", help="keep the passing logs of an earlier sweep")
    parser.add_argument("--long", action="store_true", help="fixed runs over the adaptive window near the short best")
    parser.add_argument("--reuse-fixed", action="store_true", help="keep passing fixed-level logs of the same window")
    parser.add_argument("--kinds", nargs="+", default=["alu", "l2", "fp", "two"])
    parser.add_argument("--cap-mode", choices=["thread", "global"])
    parser.add_argument("--isolation-epoch", type=int)
    parser.add_argument("--known", default="dv/harness/known_missed.txt")
    options = parser.parse_args()
    os.makedirs(options.logs, exist_ok=True)
    actions = {"sweep": sweep, "isolation": isolation, "spread": spread}
    sys.exit(actions[options.what](options))


if __name__ == "__main__":
    main()
