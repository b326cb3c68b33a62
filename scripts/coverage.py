#!/usr/bin/env python3
"""Line and branch coverage of the RTL, measured with Verilator."""
import fnmatch
import hashlib
import os
import queue
import re
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
TARGET = 90.0
TEST_LISTS = ["dv/tests.txt", "dv/tb/isl_llc_tests.txt"]
TOP_TB = "isl_llc_tb"
TOP_SIZE = ["P_SETS=256"]
PLUSARGS = {"TEST": "test", "CYCLES": "cycles"}
RULE = re.compile(r'^(\S+)\s+("([^"]*)"|\S+)\s+(.+)$')
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
# Optimize the model of the top-level testbench, whose runs take most of the step, and
# leave the unit testbenches, which take longer to build than to run, at -O0
TOP_OPT_FAST = os.environ.get("COV_OPT_FAST", "-O1")
# Run the checks of the plain test run: assertions and bound checkers, random start state.
# The fatal handler of dv/coverage keeps the data of a run that ends in $fatal or $error.
VERILATOR = ["verilator", "--binary", "--timing", "--coverage-line", "--coverage-user",
             "--assert", "--x-initial", "unique", "-CFLAGS", "-DVL_USER_FATAL",
             "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-UNOPTFLAT"]
LONG_FIRST = os.path.join(ROOT, "dv", "coverage", "long_first.txt")


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            match = RULE.match(line.strip())
            if not match:
                sys.exit(f"coverage: {path}:{number}: a rule needs a file, a text and a reason")
            text = match.group(3) if match.group(3) is not None else match.group(2)
            rules.append({"file": match.group(1), "text": text, "reason": match.group(4),
                          "used": 0})
    return rules


def split_params(test):
    """Build parameters, and the run-time choices passed as plusargs."""
    params = []
    plusargs = ["+seed=" + test["seed"], "+verilator+seed+" + test["seed"],
                "+verilator+rand+reset+2"]
    for word in test["params"]:
        name, _, value = word.partition("=")
        if test["top"] == TOP_TB and name in PLUSARGS:
            plusargs.append(f"+{PLUSARGS[name]}={value.strip(chr(34))}")
        else:
            params.append(word)
    if test["top"] == TOP_TB:
        names = {p.partition("=")[0] for p in params}
        params += [p for p in TOP_SIZE if p.partition("=")[0] not in names]
    return tuple(sorted(params)), plusargs


def build(group, folder, jobs):
    top, file_list, params = group
    print(f"coverage: building {top} {' '.join(params)}", flush=True)
    command = VERILATOR + ["-j", str(jobs), "-Mdir", folder, "-o", "sim",
                           "-I" + os.path.join(ROOT, "rtl", "include"),
                           "-I" + os.path.join(ROOT, "dv", "tb"),
                           os.path.join(ROOT, "dv", "coverage", "isl_cov.vlt"),
                           os.path.join(ROOT, "dv", "coverage", "isl_cov_fatal.cpp"),
                           "-f", os.path.join(ROOT, file_list), "--top-module", top]
    for word in params:
        command.append("-D" + word[1:] if word.startswith("+") else "-G" + word)

    # Compile the top level file by file, so that dv/coverage/isl_cov.mk can keep its test
    # program at -O0
    opt_fast = "-O0"
    if top == TOP_TB:
        opt_fast = TOP_OPT_FAST
        command += ["--output-groups", "0"]
    command += ["-MAKEFLAGS", f"-f {os.path.join(ROOT, 'dv', 'coverage', 'isl_cov.mk')} "
                f"OPT_FAST={opt_fast} OPT_SLOW=-O0 OPT_GLOBAL=-O1"]

    # Verilator and make skip a build that is up to date with its sources and options, so a
    # build made earlier by --build-top is taken as it is
    with open(folder + ".log", "a") as log:
        result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    return result.returncode == 0


def build_folder(build_root, group):
    tag = hashlib.sha1(" ".join(group[1:2] + group[2]).encode()).hexdigest()[:8]
    return os.path.join(build_root, f"{group[0]}_{tag}")


def run(test, folder, plusargs, timeout, excused):
    """Run one test on its build and judge it as the test runner does."""
    data = os.path.join(folder, test["name"] + ".dat")
    log_path = os.path.join(folder, test["name"] + ".log")
    if os.path.exists(data):
        os.remove(data)
    command = [os.path.join(folder, "sim"), "+verilator+coverage+file+" + data] + plusargs
    start = time.monotonic()
    code, text = run_tests.run_logged(command, log_path, timeout)
    verdict, detail = run_tests.judge(code, text, excused)
    if verdict != "FAIL" and not os.path.exists(data):
        verdict, detail = "FAIL", "wrote no coverage data"
    return {"name": test["name"], "verdict": verdict, "detail": detail, "code": code,
            "data": data, "log": log_path, "seconds": time.monotonic() - start}


def plan(tests):
    """Tests grouped by build, and the tests that need a build of their own."""
    groups, skipped, first = {}, [], {}
    for test in tests:
        params, plusargs = split_params(test)
        group = first.setdefault((test["top"], test["list"]), (test["top"], test["list"], params))
        if group == (test["top"], test["list"], params):
            groups.setdefault(group, []).append((test, plusargs))
        else:
            skipped.append(test["name"])
    return groups, skipped


def read_tests():
    tests = []
    for path in TEST_LISTS:
        tests += run_tests.read_list(os.path.join(ROOT, path))
    return tests


def covered_names():
    """Names of the tests that the coverage run simulates."""
    groups, _ = plan(read_tests())
    return {test["name"] for runs in groups.values() for test, _ in runs}


def run_order(test):
    """Longest first: the listed long tests, then the top level by cycles, then the units."""
    if not hasattr(run_order, "long"):
        run_order.long = []
        if os.path.exists(LONG_FIRST):
            with open(LONG_FIRST) as handle:
                run_order.long = [line.split()[0] for line in handle
                                  if line.strip() and not line.startswith("#")]
    if test["name"] in run_order.long:
        return (0, run_order.long.index(test["name"]))
    cycles = [int(w.partition("=")[2]) for w in test["params"] if w.startswith("CYCLES=")]
    return (1 if test["top"] == TOP_TB else 2, -(cycles[0] if cycles else 0))


def work(tasks, jobs):
    """Run builds and tests from one queue on every job, builds first, then longest first."""
    pending = queue.PriorityQueue()
    count = [0]
    lock = threading.Lock()

    def put(rank, action):
        with lock:
            count[0] += 1
            pending.put((rank, count[0], action))

    def worker():
        while True:
            _, _, action = pending.get()
            if action is None:
                pending.task_done()
                return
            try:
                action(put)
            finally:
                pending.task_done()

    for rank, action in tasks:
        put(rank, action)
    threads = [threading.Thread(target=worker, daemon=True) for _ in range(jobs)]
    for thread in threads:
        thread.start()
    pending.join()
    for _ in threads:
        put((9,), None)
    for thread in threads:
        thread.join()


def read_points(path):
    """Coverage points keyed by source position, summed over instances."""
    points = {}
    with open(path) as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line.rpartition("' ")
            fields = dict(f.split("\x02", 1) for f in key[3:].split("\x01") if "\x02" in f)
            ident = (fields.get("f"), fields.get("l"), fields.get("n"), fields.get("o"),
                     fields.get("t"), fields.get("S", fields.get("l")))
            points[ident] = points.get(ident, 0) + int(count)
    return points


def span_lines(span):
    lines = set()
    for part in span.split(","):
        first, _, last = part.partition("-")
        if first.isdigit():
            lines.update(range(int(first), int(last or first) + 1))
    return lines


def excluded_lines(rules, path):
    """Lines of one file that the rules exclude. A text "function NAME" takes the whole body."""
    with open(os.path.join(ROOT, path), errors="replace") as handle:
        text = handle.read().splitlines()
    lines = set()
    for rule in rules:
        if not fnmatch.fnmatch(path, rule["file"]):
            continue
        found = set()
        for number, line in enumerate(text, 1):
            if rule["text"] == "*" or rule["text"] in line:
                found.add(number)
                if rule["text"].startswith("function "):
                    end = number
                    while end < len(text) and "endfunction" not in text[end - 1]:
                        end += 1
                    found.update(range(number, end + 1))
        rule["used"] += len(found)
        lines |= found
    return lines


def tally(points, rules):
    files, cover, skip = {}, [], {}
    for (path, line, _, kind, sort, span), count in points.items():
        if sort == "user":
            cover.append((f"{path}:{line}", count))
            continue
        path = os.path.relpath(os.path.join(ROOT, path), ROOT) if path else ""
        if not path.startswith("rtl/"):
            continue
        if path not in skip:
            skip[path] = excluded_lines(rules, path)
        entry = files.setdefault(path, {"lines": {}, "branches": [0, 0]})
        for number in span_lines(span) - skip[path]:
            entry["lines"][number] = entry["lines"].get(number, 0) + count
        if (sort == "branch" or kind in BRANCH_KINDS) and int(line) not in skip[path]:
            entry["branches"][0] += 1
            entry["branches"][1] += count > 0
    return files, cover


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    # Print each progress line as it comes, also into a pipe
    sys.stdout.reconfigure(line_buffering=True)
    build_root = os.path.join(ROOT, os.environ.get("BUILD", "build"), "coverage")
    jobs = int(os.environ.get("JOBS", str(len(os.sched_getaffinity(0)))))
    timeout = int(os.environ.get("TEST_TIMEOUT", "900"))
    only = sys.argv[1:]
    if only[:1] == ["--covered"]:
        print(" ".join(sorted(covered_names())))
        return 0
    os.makedirs(build_root, exist_ok=True)

    # Build the top-level testbench alone, for a later run to take
    if only[:1] == ["--build-top"]:
        groups, _ = plan(read_tests())
        group = next(group for group in groups if group[0] == TOP_TB)
        start = time.monotonic()
        if not build(group, build_folder(build_root, group), jobs):
            print(f"coverage: build failed ({build_folder(build_root, group)}.log)")
            return 1
        print(f"coverage: built {TOP_TB} {' '.join(group[2])} in {time.monotonic() - start:.0f} s")
        return 0

    # Group the tests by build
    tests = read_tests()
    if only:
        tests = [t for t in tests if t["name"] in only]
    groups, skipped = plan(tests)
    print(f"coverage: {len(tests) - len(skipped)} tests in {len(groups)} builds on {jobs} jobs")
    if skipped:
        print(f"coverage: left to make test-uncovered, other parameters than their testbench's "
              f"build: {' '.join(skipped)}")
    known = run_tests.read_known()

    # Build each testbench once, the top level first with every job, and start each build's
    # tests as soon as it is built
    folders = {group: build_folder(build_root, group) for group in groups}
    results, broken = [], []
    lock = threading.Lock()

    def run_task(test, folder, plusargs):
        def action(put):
            result = run(test, folder, plusargs, timeout, known.get(test["name"], {}))
            with lock:
                results.append(result)
                run_tests.print_verdict(result["name"], result["verdict"], result["detail"],
                                        result["log"])
        return action

    def build_task(group):
        def action(put):
            start = time.monotonic()
            if build(group, folders[group], jobs if group[0] == TOP_TB else 1):
                print(f"coverage: built {group[0]} {' '.join(group[2])} "
                      f"in {time.monotonic() - start:.0f} s")
                for test, plusargs in groups[group]:
                    put((1,) + run_order(test), run_task(test, folders[group], plusargs))
            else:
                with lock:
                    broken.extend(test["name"] for test, _ in groups[group])
                print(f"coverage: build failed ({folders[group]}.log)")
        return action

    order = sorted(groups, key=lambda group: (group[0] != TOP_TB, group))
    started = time.monotonic()
    work([((0, index), build_task(group)) for index, group in enumerate(order)], jobs)
    print(f"coverage: builds and runs took {time.monotonic() - started:.0f} s")

    # Count the passing runs and the known failures, which passed every check
    counted = [r["data"] for r in results if r["verdict"] != "FAIL"]
    failed_runs = [r["name"] for r in results if r["verdict"] == "FAIL"] + broken
    slowest = sorted(results, key=lambda r: -r["seconds"])[:12]
    print("coverage: longest runs: " + ", ".join(f"{r['name']} {r['seconds']:.0f} s"
                                                for r in slowest))

    # Merge the data of the passing runs
    merged = os.path.join(build_root, "merged.dat")
    if counted:
        subprocess.run(["verilator_coverage", "--write", merged] + counted, cwd=ROOT,
                       stdout=subprocess.DEVNULL, check=True)
        subprocess.run(["verilator_coverage", "--annotate", os.path.join(build_root, "annotated"),
                        merged], cwd=ROOT, stdout=subprocess.DEVNULL)
    points = read_points(merged) if counted else {}
    rules = read_exclusions(os.path.join(ROOT, "dv", "coverage", "exclusions.txt"))
    files, cover = tally(points, rules)

    # Report per file and in total
    line_hit = line_total = branch_hit = branch_total = 0
    print(f"{'file':44} {'lines':>16} {'branches':>16}")
    for path in sorted(files):
        lines = files[path]["lines"]
        hit = sum(1 for count in lines.values() if count)
        total, taken = files[path]["branches"]
        if not lines and not total:
            continue
        line_hit, line_total = line_hit + hit, line_total + len(lines)
        branch_hit, branch_total = branch_hit + taken, branch_total + total
        print(f"{path:44} {hit:5}/{len(lines):5} {percent(hit, len(lines)):5.1f}%"
              f" {taken:5}/{total:5} {percent(taken, total) if total else 100.0:5.1f}%")
    for rule in rules:
        if not rule["used"]:
            print(f"coverage: exclusion matches nothing: {rule['file']} {rule['text']!r}")
    missed = sorted(name for name, count in cover if not count)
    for name in missed:
        print(f"coverage: cover point not hit: {name}")
    if failed_runs:
        print(f"coverage: not counted, failed under Verilator: {' '.join(failed_runs)}")
    print(f"coverage: {len(counted)} of {len(tests) - len(skipped)} runs counted")

    # Compare with the target. A figure listed as coverage:FIGURE is reported as known.
    checks = [("lines", percent(line_hit, line_total), f"{line_hit}/{line_total} lines"),
              ("branches", percent(branch_hit, branch_total),
               f"{branch_hit}/{branch_total} branches"),
              ("cover_points", percent(len(cover) - len(missed), len(cover)),
               f"{len(cover) - len(missed)}/{len(cover)} cover points")]
    excused = known.get("coverage", {})
    passed = sum(1 for r in results if r["verdict"] == "PASS")
    known_failed = sum(1 for r in results if r["verdict"] == "KNOWN")
    failed = len(failed_runs)
    for figure, value, detail in checks:
        name = "coverage_" + figure
        goal = TARGET if figure != "cover_points" else 100.0
        if value >= goal:
            passed += 1
            note = " (listed as a known failure, now met)" if figure in excused else ""
            print(f"PASS  {name}: {value:.1f}% ({detail}){note}")
        elif figure in excused:
            known_failed += 1
            print(f"KNOWN {name}: {value:.1f}% ({detail}), {excused[figure]}")
        else:
            failed += 1
            print(f"FAIL  {name}: {value:.1f}% ({detail}), target {goal:.0f}%")
    for name in broken:
        print(f"FAIL  {name}: testbench did not build")
    print(f"known failures, not counted: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
