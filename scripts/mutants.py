#!/usr/bin/env python3
"""Draw and run planted one-line RTL faults (deliberate test bugs, never shipped)."""
import os
import re
import shlex
import shutil
import time
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVED = os.path.join(ROOT, "dv", "mutants", "waived.txt")
KNOWN = os.path.join(ROOT, "dv", "known_failures.txt")
EQUIVALENT = os.path.join(ROOT, "dv", "mutants", "equivalent.txt")
TEST_LISTS = "dv/tests.txt,dv/tb/isl_llc_tests.txt"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# Fault operators, tried in this order from a start that depends on the row
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"),
    (">=", ">"), (" < ", " <= "), (" > ", " >= "),
    ("1'b1", "1'b0"), ("1'b0", "1'b1"), (" + 1", " - 1"), (" - 1", " + 1"),
    (" & ", " | "), (" | ", " & "), ("~", ""), ("!(", "("),
]
CONTROL = re.compile(r"\b(if|case|valid|ready|state|busy|full|empty|free|hit|"
                     r"req|gnt|grant|en|sel|count|ptr)\b|_valid|_ready|_en\b")
SKIP = re.compile(r"^\s*(//|`|localparam|parameter|input|output|module|endmodule|for\s*\(|"
                  r"if\s*\(\s*P_|assert|cover|"
                  r"wire\s*\[|reg\s*\[|wire\s+\w+;|reg\s+\w+;|genvar|integer|end\b|begin\b|"
                  r"else\s*begin|\);|\.)")


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                parts = line.rstrip("\n").split("\t")
                rows.append(dict(zip(FIELDS, parts)))
    return rows


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: each row is a one-line fault planted in a copy of\n")
        handle.write("# the RTL to check that its test fails. None of them is in the product.\n")
        handle.write("#" + "\t".join(FIELDS) + "\n")
        for row in rows:
            handle.write("\t".join(row[f] for f in FIELDS) + "\n")


def changed_lines(path, since):
    """Line numbers of a file that differ from revision since (every line of a new file)."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, flags=re.M):
        first, count = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(first, first + count))
    return numbers


def candidate_lines(files, since=None):
    lines = []
    for path in files:
        keep = changed_lines(path, since) if since else None
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                body = text.split("//", 1)[0]
                if not body.strip() or SKIP.match(body):
                    continue
                if keep is not None and number not in keep:
                    continue
                if any(old in body for old, _ in OPERATORS):
                    lines.append((path, number, body.rstrip("\n")))
    return lines


def shuffled(items, seed):
    """Order items with shuf, seeded, so a draw is repeatable."""
    text = "\n".join(f"{i}" for i in range(len(items)))
    source = os.path.join(ROOT, "scripts", "mutants.py")
    out = subprocess.run(["shuf", f"--random-source={source}"], input=text + "\n",
                         capture_output=True, text=True, check=True).stdout
    order = [int(x) for x in out.split()]
    rotate = seed % max(1, len(order))
    return [items[i] for i in order[rotate:] + order[:rotate]]


def mutate(body, start):
    for step in range(len(OPERATORS)):
        old, new = OPERATORS[(start + step) % len(OPERATORS)]
        if old in body:
            return body.replace(old, new, 1)
    return None


def logic_lines(path):
    """Non-blank lines of a file outside comments."""
    with open(os.path.join(ROOT, path)) as handle:
        text = re.sub(r"/\*.*?\*/", lambda m: "\n" * m.group(0).count("\n"), handle.read(),
                      flags=re.S)
    return sum(1 for line in text.split("\n") if line.split("//", 1)[0].strip())


def count_lines(files):
    total = 0
    for path in files:
        lines = logic_lines(path)
        total += lines
        print(f"{lines:6d} {path}")
    print(f"{total:6d} lines of logic, {total / 150:.1f} rows at one per 150")


def draw(unit, test, share, files, since=None):
    rows = read_table()
    # A later round of a unit is named UNIT.N, and draws no line that an earlier round holds
    base, _, round_text = unit.partition(".")
    if round_text and (not round_text.isdigit() or int(round_text) < 2):
        sys.exit(f"mutants: round of {unit} must be a number from 2 on")
    if any(r["unit"] == unit for r in rows):
        sys.exit(f"mutants: unit {unit} already drawn; a later round takes the next number")
    taken = {(r["file"], r["old"]) for r in rows}
    pool = [c for c in candidate_lines(files, since) if (c[0], c[2].strip()) not in taken]
    if since:
        print(f"drawing only lines changed since {since}: {len(pool)} candidates")
    if round_text:
        print(f"round {round_text} of {base}: {len(pool)} candidate lines not drawn before")
    control = [c for c in pool if CONTROL.search(c[2])]
    data = [c for c in pool if not CONTROL.search(c[2])]
    seed = sum(ord(ch) for ch in unit)
    picked = shuffled(control, seed)[: (share + 1) // 2]
    picked += shuffled(data, seed)[: share - len(picked)]
    if len(picked) < share:
        picked += [c for c in shuffled(control, seed + 1) if c not in picked][: share - len(picked)]
    next_id = 1 + max([int(r["id"][1:]) for r in rows] or [0])
    for index, (path, number, body) in enumerate(picked):
        new = mutate(body, seed + index)
        kind = "control" if CONTROL.search(body) else "data"
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": path, "line": str(number),
                     "kind": kind, "old": body.strip(), "new": new.strip(), "test": test})
        print(f"drew M{next_id:02d} {unit} {path}:{number} ({kind})")
        next_id += 1
    write_table(rows)


def apply(row, tree):
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"]) - 1
    if number >= len(lines) or row["old"] not in lines[number]:
        # Follow a line that moved, as long as its text is still unique in the file
        places = [i for i, text in enumerate(lines) if row["old"] in text]
        if len(places) != 1:
            return False
        number = places[0]
    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def read_notes(path):
    notes = {}
    if os.path.exists(path):
        for line in open(path):
            if line.strip() and not line.startswith("#"):
                name, _, rest = line.strip().partition(" ")
                notes[name] = rest
    return notes


def prove(row, tree, proof, build):
    # Read the mutant beside the original under its own module name, and keep the whole
    # mutated RTL in gate/ for a miter at a higher level of the hierarchy
    name = os.path.basename(row["file"])
    module = os.path.splitext(name)[0]
    mutated = os.path.join(tree, row["file"])
    with open(mutated) as handle:
        text = handle.read()
    os.makedirs(os.path.join(tree, "mutant"), exist_ok=True)
    with open(os.path.join(tree, "mutant", name), "w") as handle:
        handle.write(re.sub(rf"\bmodule\s+{module}\b", f"module {module}_mutant", text, count=1))
    shutil.copytree(os.path.join(tree, "rtl"), os.path.join(tree, "gate"))
    shutil.copyfile(os.path.join(ROOT, row["file"]), mutated)

    # Run the proof
    work = os.path.join(build, row["id"] + "-proof")
    print(f"proving {row['id']} with {proof}", flush=True)
    try:
        result = subprocess.run(["sby", "-f", "-d", work, proof], cwd=tree,
                                capture_output=True, text=True)
    except OSError as error:
        return "failed", f"{proof} could not start ({error})"
    if result.returncode != 0:
        return "failed", f"{proof} did not pass (see {work}/logfile.txt)"
    # A bounded run shows no difference up to its depth, which is no proof
    mode = re.search(r"^mode\s+(\w+)", open(os.path.join(tree, proof)).read(), re.M)
    if mode and mode.group(1) == "bmc":
        return "bounded", proof
    return "equivalent", proof


def test_lines():
    """Test list lines by name, from the unit and top-level lists."""
    tests = {}
    for path in TEST_LISTS.split(","):
        with open(os.path.join(ROOT, path)) as handle:
            for line in handle:
                words = line.split("#", 1)[0].split()
                if words:
                    tests[words[0]] = words
    return tests


def build_check(tree, words):
    """Compile and elaborate one test on the mutated copy without running it."""
    command = shlex.split(os.environ["SIM_RUN"]) + shlex.split(os.environ["SIM_BUILD_ONLY"])
    command += ["-f", words[2]] + shlex.split(os.environ["SIM_INCDIR"]) + ["rtl/include"]
    command += shlex.split(os.environ["SIM_TOP"]) + [words[1]]
    for word in words[4:]:
        if word.startswith("DUT="):
            continue
        flag = "SIM_DEFINE" if word.startswith("+") else "SIM_PARAM"
        command += shlex.split(os.environ[flag]) + [word.lstrip("+")]
    return subprocess.run(command, cwd=tree, capture_output=True).returncode == 0


def run_row(row, build, tests, proof=None):
    tree = os.path.join(build, row["id"])
    shutil.rmtree(tree, ignore_errors=True)
    for part in ("rtl", "dv", "scripts"):
        shutil.copytree(os.path.join(ROOT, part), os.path.join(tree, part))
    if not apply(row, tree):
        return "broken", f"line {row['file']}:{row['line']} no longer holds its text"
    if proof:
        return prove(row, tree, proof, build)

    # Build each catching test first, so that a build error is never taken for a kill
    names = row["test"].split("+")
    missing = [name for name in names if name not in tests]
    if missing:
        return "broken", f"no such test: {' '.join(missing)}"
    for name in names:
        if not build_check(tree, tests[name]):
            return "broken", f"the mutated design does not build in {name}; remove the row"

    # Run the catching tests
    env = dict(os.environ, BUILD=os.path.join(build, row["id"] + "-out"), JOBS="1")
    result = subprocess.run([sys.executable, os.path.join(tree, "scripts", "run_tests.py"),
                             TEST_LISTS] + names, cwd=tree, env=env,
                            capture_output=True, text=True)
    if result.returncode == 2:
        return "broken", f"{row['test']} timed out or does not exist, which is no kill"
    return ("killed" if result.returncode != 0 else "survived"), row["test"]


def run(ids):
    rows = read_table()
    if ids:
        rows = [r for r in rows if r["id"] in ids]
    waived = read_notes(WAIVED)
    # Survivors still open are listed as known failures, reported but not counted
    known = {name[len("mutant:"):]: reason for name, reason in read_notes(KNOWN).items()
             if name.startswith("mutant:")}
    proofs = {name: rest.split(" ", 1)[0] for name, rest in read_notes(EQUIVALENT).items()}
    build = os.path.join(ROOT, os.environ.get("BUILD", "build"), "mutants")
    jobs = int(os.environ.get("JOBS", str(len(os.sched_getaffinity(0)))))
    unset = [name for name in ("SIM_RUN", "SIM_BUILD_ONLY", "SIM_TOP", "SIM_INCDIR",
                               "SIM_PARAM", "SIM_DEFINE") if not os.environ.get(name)]
    if unset:
        print(f"mutants: {' '.join(unset)} not set; run through make")
        print(f"0 passed, {len(rows)} failed")
        return 1
    tests = test_lines()
    print(f"running {len(rows)} planted faults on {jobs} jobs")
    killed = survived = broken = waived_count = known_count = 0
    start = time.monotonic()

    def timed(row):
        began = time.monotonic()
        outcome, detail = run_row(row, build, tests, proofs.get(row["id"]))
        return outcome, detail, time.monotonic() - began

    # Start the proofs first, because they take minutes where a test takes seconds, and report
    # every row in table order
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        started = {row["id"]: pool.submit(timed, row)
                   for row in sorted(rows, key=lambda r: r["id"] not in proofs)}
        futures = [(row, started[row["id"]]) for row in rows]
        for row, future in futures:
            outcome, detail, seconds = future.result()
            print(f"{row['id']} took {seconds:.1f} s", flush=True)
            if outcome in ("killed", "equivalent") and row["id"] in known:
                print(f"{row['id']} is listed as a known survivor but is now caught")
            if outcome == "killed":
                killed += 1
                print(f"KILLED {row['id']} by {detail}")
            elif outcome == "equivalent":
                killed += 1
                print(f"EQUIVALENT {row['id']} (proof)")
            elif outcome == "bounded" and row["id"] not in waived:
                survived += 1
                print(f"BOUNDED {row['id']}: {detail} is a bounded check, not a proof")
            elif outcome == "failed":
                broken += 1
                print(f"FAILED {row['id']}: {detail}")
            elif outcome == "broken":
                broken += 1
                print(f"BROKEN {row['id']}: {detail}")
            elif row["id"] in waived:
                waived_count += 1
                print(f"WAIVED {row['id']}: {waived[row['id']]}")
            elif row["id"] in known and outcome in ("survived", "bounded"):
                known_count += 1
                print(f"KNOWN {row['id']} survives: {known[row['id']]}")
            else:
                survived += 1
                print(f"SURVIVED {row['id']} ({row['file']}:{row['line']}) against {detail}")
    print(f"wall time {time.monotonic() - start:.0f} s")
    print(f"survivors waived with a reason, not counted: {waived_count}")
    print(f"known survivors, not counted: {known_count}")
    print(f"{killed} passed, {survived + broken} failed")
    return 1 if survived + broken else 0


def main():
    sys.stdout.reconfigure(line_buffering=True)
    if len(sys.argv) < 2 or sys.argv[1] not in ("count", "draw", "run"):
        sys.exit("usage: mutants.py count FILE.. | mutants.py draw UNIT[.ROUND] TEST[+TEST..] "
                 "COUNT [--since REV] FILE.. | mutants.py run [ID..]")
    if sys.argv[1] == "count":
        count_lines(sys.argv[2:])
        return 0
    if sys.argv[1] == "draw":
        unit, test, count, files = sys.argv[2], sys.argv[3], int(sys.argv[4]), sys.argv[5:]
        since = None
        if files[:1] == ["--since"]:
            since, files = files[1], files[2:]
        draw(unit, test, count, files, since)
        return 0
    return run(sys.argv[2:])


if __name__ == "__main__":
    sys.exit(main())
