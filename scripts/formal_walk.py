#!/usr/bin/env python3
"""Walk of the formal preload through the window transitions."""
import argparse
import os
import re
import subprocess
import sys

BOOT_CYCLES = 14
WALK_CYCLES = 720
REG_COMMIT = 0x004
STATES = {0: "CLOSED", 1: "OPENING", 2: "OPEN", 3: "CLOSING"}
PHASES = {0: "idle", 1: "settle", 2: "drain", 3: "ready", 4: "send", 5: "wait", 6: "sweep"}
SNOOPS = {2: "SnpRangeRecall", 3: "SnpRangeInv"}
GRANTS = {0: "none", 1: "S", 2: "E", 3: "RO"}
SLICE = "u_llc.g_slice[0].u_slice"
WATCH = ["clk", "env_warm_count", "win_state", "psel", "penable", "pready", "env_apb_addr",
         "snp_valid", "snp_op", "srsp_valid", "srsp_op", "rdat_valid", "rdat_op", "rdat_grant",
         "rdat_last", "env_tx_busy[1]", "env_tx_mark[1]", "l2_ro[0]", "l2_has[1]", "env_rd_pend",
         SLICE + ".u_win_ctl.g_win[0].phase", SLICE + ".u_win_ctl.g_win[1].phase",
         SLICE + ".mt_open_go", SLICE + ".mt_sweep_done", SLICE + ".wc_win_recalled"]
K_R0 = 0b01001
K_A1 = 0b10000


def log(text):
    print("formal-walk: " + text, flush=True)


def simulate(build, sources):
    script = os.path.join(build, "walk.ys")
    vcd = os.path.join(build, "walk.vcd")
    # Select by pattern, because brackets in a selection are character classes
    watch = " ".join("w:" + re.sub(r"\[\d\]", "*", name) for name in WATCH)
    with open(script, "w") as handle:
        handle.write(
            f"read_slang -D SIM_CYCLES=2047 {sources} dv/formal/isl_llc_formal.sv "
            "--top isl_llc_formal\n"
            "prep -top isl_llc_formal\nflatten\nmemory_map\nopt -fast\nasync2sync\n"
            "chformal -remove\n"
            f"select -set watch {watch}\n"
            "rename -hide w:* @watch %d\n"
            f"sim -clock clk -n {WALK_CYCLES} -zinit -vcd {vcd}\n")
    log(f"building the model and simulating {WALK_CYCLES} cycles of preload")
    result = subprocess.run(["yosys", "-q", "-l", os.path.join(build, "walk.log"), script],
                            stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    if result.returncode != 0:
        sys.exit("formal-walk: FAIL (yosys, see walk.log)")
    return vcd


def read_cycles(path):
    names = {}
    value = {}
    cycles = {}
    with open(path) as handle:
        lines = iter(handle)
        for line in lines:
            match = re.match(r"\$var \w+ \d+ (\S+) (\S+)", line.strip())
            if match:
                names[match.group(1)] = match.group(2)
            if line.startswith("$enddefinitions"):
                break
        rising = False
        for line in lines:
            line = line.strip()
            if line.startswith("#"):
                # Sample every register just after each rising edge
                count = value.get("env_warm_count", "x")
                if rising and "x" not in count:
                    cycles[int(count, 2) + BOOT_CYCLES] = dict(value)
                rising = False
                continue
            if not line or line.startswith("$"):
                continue
            if line[0] == "b":
                bits, code = line[1:].split()
            else:
                bits, code = line[0], line[1:]
            value[names[code]] = bits
            if names[code] == "clk" and bits == "1":
                rising = True
        count = value.get("env_warm_count", "x")
        if rising and "x" not in count:
            cycles[int(count, 2) + BOOT_CYCLES] = dict(value)
    missing = [name for name in WATCH if name not in names.values()]
    if missing:
        sys.exit("formal-walk: FAIL (not in the trace: " + ", ".join(missing) + ")")
    return cycles


def field(bits, index, width):
    if "x" in bits or "z" in bits:
        return None
    return (int(bits, 2) >> (index * width)) & ((1 << width) - 1)


def bit(bits, index):
    return field(bits, index, 1)


def describe(sample):
    text = []
    for window in range(2):
        state = STATES[field(sample["win_state"], window, 2)]
        phase = PHASES.get(field(sample[SLICE + f".u_win_ctl.g_win[{window}].phase"], 0, 3), "?")
        text.append(f"window {window} {state} ({phase})")
    return ", ".join(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--sources", required=True)
    parser.add_argument("starts", nargs="*", help="run=cycle")
    args = parser.parse_args()
    vcd = simulate(args.build, args.sources)
    cycles = read_cycles(vcd)
    order = sorted(cycles)
    log(f"trace read, cycles {order[0]} to {order[-1]}")

    # Find the COMMIT that the script issues after the staged point
    commits = [cycle for cycle in order if cycles[cycle]["psel"] == "1" and
               cycles[cycle]["penable"] == "1" and cycles[cycle]["pready"] == "1" and
               field(cycles[cycle]["env_apb_addr"], 0, 12) == REG_COMMIT]
    if len(commits) < 2:
        sys.exit("formal-walk: FAIL (no second COMMIT in the trace)")
    commit = commits[-1]
    log(f"COMMIT accepted at cycle {commit}")

    # Report each step of both transitions
    events = []
    previous = None
    for cycle in order:
        sample = cycles[cycle]
        if cycle < commit - 40:
            previous = sample
            continue
        now = describe(sample)
        if previous is not None and now != describe(previous):
            events.append((cycle, now))
        for core in range(2):
            if bit(sample["snp_valid"], core):
                name = SNOOPS.get(field(sample["snp_op"], core, 2))
                if name:
                    events.append((cycle, f"{name} at core {core}"))
            if bit(sample["srsp_valid"], core) and field(sample["srsp_op"], core, 2) == 3:
                events.append((cycle, f"range acknowledgment from core {core}"))
            if bit(sample["rdat_valid"], core) and bit(sample["rdat_last"], core):
                grant = GRANTS[field(sample["rdat_grant"], core, 2)]
                events.append((cycle, f"last response beat to core {core}, grant {grant}"))
        if previous is not None:
            if bit(sample["env_tx_mark[1]"], 0) and not bit(previous["env_tx_mark[1]"], 0):
                events.append((cycle, "core 1 read marked by SnpRangeInv"))
            if bit(sample["l2_ro[0]"], K_R0) == 0 and bit(previous["l2_ro[0]"], K_R0):
                events.append((cycle, "core 0 RO copy dropped"))
            if bit(sample["l2_has[1]"], K_A1) == 0 and bit(previous["l2_has[1]"], K_A1):
                events.append((cycle, "core 1 copy in window 1 dropped"))
        for window in range(2):
            if bit(sample[SLICE + ".mt_open_go"], window):
                events.append((cycle, f"barrier go for window {window}"))
            if bit(sample[SLICE + ".mt_sweep_done"], window):
                events.append((cycle, f"sweep done for window {window}"))
        previous = sample
    for cycle, text in events:
        log(f"cycle {cycle:4d}  COMMIT{cycle - commit:+4d}  {text}")

    # Find the ends of both transitions
    closed = next((cycle for cycle in order if cycle > commit and
                   field(cycles[cycle]["win_state"], 0, 2) == 0), None)
    opened = next((cycle for cycle in order if cycle > commit and
                   field(cycles[cycle]["win_state"], 1, 2) == 2), None)
    failed = False
    if closed is None:
        log("FAIL: window 0 never reaches CLOSED")
        failed = True
    else:
        log(f"window 0 CLOSED {closed - commit} cycles after COMMIT")
    if opened is None:
        log("FAIL: window 1 never reaches OPEN")
        failed = True
    else:
        log(f"window 1 OPEN {opened - commit} cycles after COMMIT")

    # Report the state each run starts from, and how far the walk is from each end
    for start in args.starts:
        run, cycle = start.split("=")
        cycle = int(cycle)
        if cycle not in cycles:
            log(f"FAIL: {run} starts at cycle {cycle}, outside the trace")
            failed = True
            continue
        sample = cycles[cycle]
        ahead = []
        if closed is not None and closed > cycle:
            ahead.append(f"CLOSED {closed - cycle} cycles later")
        if opened is not None and opened > cycle:
            ahead.append(f"OPEN {opened - cycle} cycles later")
        recalled = bit(sample[SLICE + ".wc_win_recalled"], 1)
        log(f"{run} starts at cycle {cycle} (COMMIT{cycle - commit:+d}): {describe(sample)}, "
            f"window 1 recalled {recalled}, core 0 RO copy {bit(sample['l2_ro[0]'], K_R0)}, "
            f"core 1 read open {bit(sample['env_tx_busy[1]'], 0)}"
            + ("; in the walk " + ", ".join(ahead) if ahead else ""))
    log("FAIL" if failed else "PASS")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
