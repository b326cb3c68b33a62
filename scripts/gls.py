#!/usr/bin/env python3
"""Run a testbench on a synthesized netlist, from unknown state."""
import os
import re
import shlex
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
MACRO_LIST = "rtl/common/macro_models/macro_models.f"

# Per netlist: top module, its RTL file, testbench, testbench files and parameters
MODES = {
    "slice": {
        "top": "isl_slice", "rtl": "rtl/slice/isl_slice.v", "tb": "tb_isl_slice",
        "files": ["dv/tb/isl_tb_known.sv", "dv/slice/isl_mem_model.sv",
                  "dv/slice/tb_isl_slice.sv"],
        "tb_params": [],
    },
    "top": {
        "top": "isl_llc", "rtl": "rtl/top/isl_llc.v", "tb": "isl_llc_tb",
        # The RAM wrappers are listed, not used, so that the probe binds find their targets
        "files": ["rtl/common/isl_ram_sp.v", "rtl/common/isl_ram_2p.v", "dv/tb/isl_tb_pkg.sv",
                  "dv/sva/isl_llc_ports_sva.sv", "dv/sva/isl_llc_ports_bind.sv",
                  "dv/tb/isl_tb_l2.sv", "dv/tb/isl_tb_mem.sv", "dv/tb/isl_tb_stash.sv",
                  "dv/tb/isl_tb_inject.sv", "dv/tb/isl_tb_known.sv", "dv/tb/isl_llc_tests.sv",
                  "dv/tb/isl_llc_tb.sv"],
        "tb_params": ['TEST="req_types"'],
    },
}
PORT = re.compile(r"^\s*(input|output|inout)\s+(\[[^\]]+\]\s*)?([^;]+);")
PARAM = re.compile(r"^\s*parameter\s+(\w+)\s*=\s*([^;]+);")


def read_ports(text, top):
    """Direction, range and name of each port of the netlist's top module."""
    start = text.index(f"module {top}(")
    body = text[start:text.index("endmodule", start)]
    ports = []
    for line in body.splitlines():
        match = PORT.match(line)
        if match:
            for name in match.group(3).split(","):
                ports.append((match.group(1), (match.group(2) or "").strip(), name.strip()))
    if not ports:
        sys.exit(f"gls: no ports found in module {top}")
    return ports


def read_params(rtl):
    """Parameters of the RTL top with their defaults."""
    params = []
    with open(os.path.join(ROOT, rtl)) as handle:
        for line in handle:
            match = PARAM.match(line)
            if match:
                params.append((match.group(1), match.group(2).strip()))
    return params


def write_wrapper(path, top, ports, params, fixed):
    """A module named like the RTL top that takes its parameters and checks them."""
    values = dict(params)
    values.update(fixed)
    lines = ["// Netlist under the RTL name and parameters (written by scripts/gls.py)",
             "", f"module {top} #("]
    lines += [f"    parameter {name} = {values[name]}{',' if i + 1 < len(params) else ''}"
              for i, (name, _) in enumerate(params)]
    lines += [") ("]
    lines += [f"    {d} wire {r + ' ' if r else ''}{n}{',' if i + 1 < len(ports) else ''}"
              for i, (d, r, n) in enumerate(ports)]
    lines += [");", "", "  // Refuse a build at another size than the netlist's", "  initial begin"]
    for name, _ in params:
        lines.append(f"    if ({name} != {values[name]}) $fatal(1, \"{name} differs from the netlist\");")
    lines += ["  end", "", f"  {top}_netlist u_netlist ("]
    lines += [f"      .{n}({n}){',' if i + 1 < len(ports) else ''}" for i, (_, _, n) in enumerate(ports)]
    lines += ["  );", "", "endmodule", ""]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def main():
    # Print each progress line as it comes, also into a pipe
    sys.stdout.reconfigure(line_buffering=True)
    if len(sys.argv) != 5 or sys.argv[1] not in MODES:
        sys.exit("usage: gls.py slice|top NETLIST CELL_MODEL_DIR BUILD_FOLDER")
    mode, netlist, cell_dir, folder = sys.argv[1:]
    top, testbench = MODES[mode]["top"], MODES[mode]["tb"]
    fixed = dict(word.split("=", 1) for word in os.environ.get("GLS_PARAMS", "").split())
    os.makedirs(folder, exist_ok=True)
    if not os.path.exists(netlist):
        print(f"gls: no netlist at {netlist}")
        print("0 passed, 1 failed")
        return 1

    # Rename the netlist's top so that a wrapper can take the RTL name
    print(f"gls: reading {netlist}", flush=True)
    with open(netlist) as handle:
        text = handle.read()
    ports = read_ports(text, top)
    renamed = os.path.join(folder, f"{top}_netlist.v")
    with open(renamed, "w") as handle:
        handle.write(text.replace(f"module {top}(", f"module {top}_netlist(", 1))
    del text
    wrapper = os.path.join(folder, f"{top}_wrap.v")
    write_wrapper(wrapper, top, ports, read_params(MODES[mode]["rtl"]), fixed)
    print(f"gls: {len(ports)} ports, wrapper in {wrapper}", flush=True)

    # List cell models, memory models, netlist and testbench
    cells = sorted(os.path.join(cell_dir, f) for f in os.listdir(cell_dir)
                   if f.endswith(".v") and "_RVT_" in f)
    if not cells:
        print(f"gls: no cell models in {cell_dir}")
        print("0 passed, 1 failed")
        return 1
    with open(os.path.join(ROOT, MACRO_LIST)) as handle:
        macros = [os.path.join(ROOT, line.strip()) for line in handle if line.strip()]
    file_list = os.path.join(folder, "gls.f")
    with open(file_list, "w") as handle:
        tb_files = [os.path.join(ROOT, f) for f in MODES[mode]["files"]]
        for path in cells + macros + [renamed, wrapper] + tb_files:
            handle.write(path + "\n")

    # Run from unknown state: no random start here
    command = run_tests.env_words("SIM_RUN") + shlex.split(os.environ.get("SIM_GATE_OPTS", ""))
    command += ["-f", file_list]
    command += run_tests.env_words("SIM_INCDIR") + [os.path.join(ROOT, "rtl", "include")]
    command += run_tests.env_words("SIM_TOP") + [testbench]
    command += run_tests.env_words("SIM_SEED") + ["1"]
    command += run_tests.env_words("SIM_DEFINE") + ["ISL_GATE_LEVEL"]
    for word in MODES[mode]["tb_params"]:
        command += run_tests.env_words("SIM_PARAM") + [word]
    log_path = os.path.join(folder, "run.log")
    print(f"gls: running {testbench} on the netlist, log in {log_path}", flush=True)
    timeout = int(os.environ.get("TEST_TIMEOUT", "7200"))
    code, text = run_tests.run_logged(command, log_path, timeout)
    verdict, detail = run_tests.judge(code, text, {})
    passed = verdict == "PASS"
    shown = [line for line in text.splitlines() if line.startswith(testbench + ":")]
    for line in shown or text.splitlines()[-12:]:
        print("  " + line)
    print(f"gls: {testbench} on the netlist {verdict} (exit {code}{', ' + detail if detail else ''})")
    print(f"{1 if passed else 0} passed, {0 if passed else 1} failed")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
