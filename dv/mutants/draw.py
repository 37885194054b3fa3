#!/usr/bin/env python3
import re
import subprocess
import sys
from pathlib import Path

SEED = "glowworm-smt-mutants"
PER_CLASS = 15

# unit files and the test that runs against each
UNIT_TEST = {
    "gw_tsel": "test-top-small",
    "gw_acct": "test-top-small",
    "gw_rat": "test-rename",
    "gw_freelist": "test-rename",
    "gw_rob": "test-top-small",
    "gw_flush": "test-top-small",
    "gw_busy": "test-sched",
    "gw_sched": "test-sched",
    "gw_replay": "test-sched",
    "gw_capctl": "test-capctl",
    "gw_csr": "test-csr",
}

# fixed operator list, tried in order from a start given by the line number
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"<=(?=\s*[^ ]*;)", "<"),
    (r">=", ">"),
    (r"(?<![-=>])>(?![>=])", ">="),
    (r"\+ 1'b1", "- 1'b1"),
    (r"- 1'b1", "+ 1'b1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?=[a-z_(])", ""),
    (r"~(?=[a-z_(])", ""),
    (r"\+(?!=)", "-"),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|\?|&&|\|\||==|!=|valid|ready|state|pend|flush|kill|release")


def candidate_lines(path):
    lines = path.read_text().splitlines()
    in_assert = False
    result = []
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_assert = True
        if in_assert:
            if stripped.startswith("`endif"):
                in_assert = False
            continue
        if not stripped or stripped.startswith("//") or stripped.startswith("/*"):
            continue
        if re.match(r"(input|output|logic|localparam|parameter|typedef|import|module|"
                    r"endmodule|function|endfunction|return|for \(|genvar|\.|assert|end|begin)",
                    stripped):
            continue
        if pick_operator(number, text) is None:
            continue
        kind = "control" if CONTROL.search(stripped) else "data"
        result.append((path.name, number, kind, text))
    return result


# the left side and the operator of a non-blocking assignment are never mutated
ASSIGNMENT = re.compile(r"^\s*[\w\[\]\.:+'\- ]+?(<=|=)(?!=)")


def pick_operator(line_number, text):
    head = ASSIGNMENT.match(text)
    start = head.end() if head else 0
    for step in range(len(OPERATORS)):
        pattern, replacement = OPERATORS[(line_number + step) % len(OPERATORS)]
        match = re.compile(pattern).search(text, start)
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


def shuffle(items, count):
    source = subprocess.run(["bash", "-c", f"yes {SEED} | head -c 1048576"],
                            capture_output=True, check=True).stdout
    seed_file = Path("build/mutants/seed")
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(source)
    keys = "\n".join(f"{name}:{number}" for name, number, _, _ in items) + "\n"
    drawn = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                           input=keys.encode(), capture_output=True, check=True).stdout
    return drawn.decode().split()


def main():
    table = Path(sys.argv[1])
    units = [Path("rtl") / f for f in sorted(p.name for p in Path("rtl").glob("gw_*.sv"))
             if f.split(".")[0].rsplit("_", 1)[0] in UNIT_TEST or f.split(".")[0] in UNIT_TEST]
    pool = [line for path in units for line in candidate_lines(path)]
    index = {f"{name}:{number}": (name, number, kind, text) for name, number, kind, text in pool}
    rows = []
    for kind in ("control", "data"):
        for key in shuffle([p for p in pool if p[2] == kind], PER_CLASS):
            name, number, kind, text = index[key]
            mutated = pick_operator(number, text)
            unit = name[:-3]
            while unit not in UNIT_TEST:
                unit = unit.rsplit("_", 1)[0]
            rows.append((name, number, kind, text.strip(), mutated.strip(), UNIT_TEST[unit]))
    with table.open("w") as out:
        out.write("id\tfile\tline\tkind\told\tnew\ttest\n")
        for number, row in enumerate(rows, start=1):
            out.write(f"M{number:02d}\t" + "\t".join(str(field) for field in row) + "\n")


if __name__ == "__main__":
    main()
