#!/usr/bin/env python3
"""Run the simulation tests listed in dv/tests.txt and report a summary."""
import os
import re
import shlex
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor, as_completed
from decimal import Decimal

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
KNOWN_FAILURES = os.path.join(ROOT, "dv", "known_failures.txt")
PASS_COUNT = re.compile(r"\b([1-9]\d*) passed, 0 failed\b")
FAIL_WORD = re.compile(r"\bFAIL(ED)?\b|\b[1-9]\d* failed\b")
FIGURE_LINE = re.compile(r"^FIGURE\b.*$", re.M)
# Simulators pad the formatted fields differently, so any run of spaces separates them
FIGURE = re.compile(r"^FIGURE\s+(\w+)\s+(\d+(?:\.\d+)?)\s+(<=|>=)\s+(\d+(?:\.\d+)?)\s+"
                    r"(MET|MISSED)(?:\s+.*)?$")


def env_words(name):
    value = os.environ.get(name)
    if not value:
        # A run that cannot start decides nothing, so it must never look like a failing test
        print(f"run_tests: {name} is not set; run through make")
        sys.exit(2)
    return shlex.split(value)


def read_list(path):
    tests = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            test = {"name": words[0], "top": words[1], "list": words[2],
                    "seed": words[3], "params": [], "dut": None}
            for word in words[4:]:
                if word.startswith("DUT="):
                    test["dut"] = word[4:].split(",")
                else:
                    test["params"].append(word)
            if test["dut"] is None:
                test["dut"] = design_under_test(test["top"], test["list"])
            tests.append(test)
    return tests


# Designs under test whose names do not follow from the testbench name
DUT_BY_TOP = {
    "tb_isl_ram": ["isl_ram_sp", "isl_ram_2p"],
    "tb_isl_secded": ["isl_secded_enc", "isl_secded_dec"],
    "tb_isl_misc": ["isl_rr_arb", "isl_prio_enc", "isl_slice_hash"],
}


def design_under_test(top, file_list):
    """Modules that start from random state: DUT= on the list line, else named by the top."""
    if top == "isl_llc_tb":
        return ["isl_tb_selftest_home"] if "selftest" in file_list else ["isl_llc"]
    if top in DUT_BY_TOP:
        return DUT_BY_TOP[top]
    if top.startswith("tb_isl_"):
        return [top[len("tb_"):]]
    return []


def random_start(test):
    """Options for a random two-state start of the design under test, seeded by the test."""
    start = os.environ.get("SIM_RAND_START", "")
    if not start or not test["dut"]:
        return []
    words = [w.replace("{seed}", test["seed"]) for w in shlex.split(start)]
    for module in test["dut"]:
        words += env_words("SIM_RAND_MODULE") + [module]
    return words


def read_known(path=KNOWN_FAILURES):
    """Excused figures by run name, from lines RUN:FIGURE REASON."""
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                name, _, reason = line.partition(" ")
                run, _, figure = name.partition(":")
                if not run or not figure:
                    # A line without a figure would excuse every failure of its run
                    print(f"run_tests: {path}:{number}: {name} names no figure (RUN:FIGURE)")
                    sys.exit(2)
                known.setdefault(run, {})[figure] = reason.strip()
    return known


def read_figures(text):
    """Target figures of a log as name: (met, value and target), and the FIGURE lines that do
    not hold together."""
    figures, bad = {}, []
    for line in FIGURE_LINE.findall(text):
        match = FIGURE.match(line)
        if not match:
            bad.append(line)
            continue
        name, value, relation, target, verdict = match.groups()
        met = (Decimal(value) >= Decimal(target) if relation == ">="
               else Decimal(value) <= Decimal(target))
        if name in figures or met != (verdict == "MET"):
            bad.append(line)
            continue
        figures[name] = (met, f"{value}, target {relation} {target}")
    return figures, bad


def judge(code, text, excused):
    """PASS, KNOWN or FAIL for one run, with the reason, given the figures listed for it.

    A run is KNOWN only when it ended by itself with every check passed and its only missed
    figures are listed ones."""
    if code == "timeout":
        return "FAIL", "timed out"
    figures, bad = read_figures(text)
    if bad:
        return "FAIL", f"figure line not understood: {bad[0]}"
    checks_passed = (code == 0 and not FAIL_WORD.search(text)
                     and (PASS_COUNT.search(text) or re.search(r"^\s*TEST PASSED", text, re.M)))
    if not checks_passed:
        return "FAIL", f"exit {code}" if code else "exit 0 without a passing summary"
    unreported = sorted(set(excused) - set(figures))
    if unreported:
        return "FAIL", f"listed figure not reported: {' '.join(unreported)}"
    missed = sorted(name for name, (met, _) in figures.items() if not met)
    unlisted = [name for name in missed if name not in excused]
    if unlisted:
        return "FAIL", "; ".join(f"{name} missed, {figures[name][1]}" for name in unlisted)
    now_met = [f"listed figure now met: {name}" for name in sorted(excused) if figures[name][0]]
    if missed:
        return "KNOWN", "; ".join([f"{name} missed, {figures[name][1]} ({excused[name]})"
                                   for name in missed] + now_met)
    return "PASS", "; ".join(now_met)


def print_verdict(name, verdict, detail, log_path):
    """Print one run's verdict, as the test runner and the coverage run both report it."""
    if verdict == "PASS":
        print(f"PASS  {name}" + (f" ({detail})" if detail else ""))
    elif verdict == "KNOWN":
        print(f"KNOWN {name}: {detail} ({log_path})")
    else:
        print(f"FAIL  {name}: {detail} ({log_path})")


def run_logged(command, log_path, timeout):
    """Run one simulation into its log; return exit code (or "timeout") and log text."""
    try:
        with open(log_path, "w") as log:
            code = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    with open(log_path, errors="replace") as log:
        text = log.read()
    return code, text


def run_one(test, build, timeout, known):
    folder = os.path.join(build, test["name"])
    os.makedirs(folder, exist_ok=True)
    command = env_words("SIM_RUN") + ["-f", os.path.join(ROOT, test["list"])]
    command += env_words("SIM_INCDIR") + [os.path.join(ROOT, "rtl", "include")]
    command += env_words("SIM_TOP") + [test["top"]]
    command += env_words("SIM_SEED") + [test["seed"]]
    command += random_start(test)
    for word in test["params"]:
        flag = "SIM_DEFINE" if word.startswith("+") else "SIM_PARAM"
        command += env_words(flag) + [word.lstrip("+")]
    log_path = os.path.join(folder, "run.log")
    code, text = run_logged(command, log_path, timeout)
    verdict, detail = judge(code, text, known.get(test["name"], {}))
    return test["name"], verdict, detail, code, log_path


def on_seeds(tests, seeds):
    """Each test once per seed, named NAME@sSEED, all tests of a seed together.

    Seeds are given as a count (20 runs seeds 1 to 20) or a range (8-20)."""
    first, _, last = seeds.rpartition("-")
    runs = []
    for seed in range(int(first or 1), int(last) + 1):
        for test in tests:
            runs.append(dict(test, name=f"{test['name']}@s{seed}", seed=str(seed)))
    return runs


def main():
    # Print each progress line as it comes, also into a pipe
    sys.stdout.reconfigure(line_buffering=True)
    args = sys.argv[1:]
    seeds = ""
    uncovered = False
    if args[:1] == ["--seeds"]:
        seeds = args[1]
        args = args[2:]
    if args[:1] == ["--uncovered"]:
        uncovered = True
        args = args[1:]
    list_path = args[0] if args else "dv/tests.txt"
    only = args[1:]
    build = os.path.join(ROOT, os.environ.get("BUILD", "build"), "test")
    timeout = int(os.environ.get("TEST_TIMEOUT", "900"))
    jobs = int(os.environ.get("JOBS", str(len(os.sched_getaffinity(0)))))
    tests = []
    for path in list_path.split(","):
        tests += read_list(os.path.join(ROOT, path))
    if only:
        missing = sorted(set(only) - {t["name"] for t in tests})
        if missing:
            print(f"run_tests: no such test: {' '.join(missing)}")
            print(f"0 passed, {len(missing)} failed")
            return 2
        tests = [t for t in tests if t["name"] in only]
    if uncovered:
        # Leave out the tests that the coverage run simulates and judges
        import coverage as coverage_run
        covered = coverage_run.covered_names()
        print(f"run_tests: {len(covered)} tests run in the coverage build, left out here")
        tests = [t for t in tests if t["name"] not in covered]
    if seeds:
        tests = on_seeds(tests, seeds)
    known = read_known()
    if not tests:
        print("run_tests: no test selected")
        print("0 passed, 1 failed")
        return 1
    print(f"running {len(tests)} tests on {jobs} jobs")
    if os.environ.get("SIM_RAND_START"):
        print("design under test starts from random state, seeded by each test")
    else:
        print("SIM_RAND_START is not set: design under test starts from the simulator's default")
    passed = failed = known_failed = timed_out = 0
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_one, t, build, timeout, known) for t in tests]
        # Report each test as it ends, not in list order
        for future in as_completed(futures):
            name, verdict, detail, code, log_path = future.result()
            print_verdict(name, verdict, detail, log_path)
            if verdict == "PASS":
                passed += 1
            elif verdict == "KNOWN":
                known_failed += 1
            else:
                failed += 1
                timed_out += code == "timeout"
    print(f"known failures, not counted: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    # Exit 2 marks a run that could not decide, which a planted-fault run must not count as a kill
    if timed_out:
        return 2
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
