#!/usr/bin/env python3
# =============================================================================
# elab_check.py : judge one yosys elab run from its logs and netlist
# =============================================================================

import json
import re
import sys

CHECK_LINES = [
    re.compile(r"^$"),
    re.compile(r"^[0-9.]+ Executing CHECK pass \(checking for obvious problems\)\.$"),
    re.compile(r"^Checking module \S+\.\.\.$"),
    re.compile(r"^Found and reported 0 problems\.$"),
]


def read_lines(path, faults):
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            return handle.read().splitlines()
    except OSError as error:
        faults.append(f"cannot read {path}: {error.strerror}")
        return None


def main():
    if len(sys.argv) != 6:
        sys.exit("usage: elab_check.py NAME QUIET_OUTPUT LOG CHECK_LOG NETLIST")
    name, quiet_path, log_path, check_path, netlist_path = sys.argv[1:]
    faults = []

    # ---- Quiet output: every line is a warning or an error -----------------
    quiet = read_lines(quiet_path, faults)
    for line in quiet or []:
        faults.append(f"yosys: {line}")

    # ---- Full log ----------------------------------------------------------
    log = read_lines(log_path, faults)
    if log is not None:
        if "Build succeeded: 0 errors, 0 warnings" not in log:
            faults.append("slang frontend did not report a clean build")
        if not any(line.startswith("End of script.") for line in log):
            faults.append("yosys script did not run to the end")
        for line in log:
            if re.search(r"\b(warning|error)\b", line, re.IGNORECASE) and \
                    not line.startswith("Build succeeded: 0 errors, 0 warnings"):
                faults.append(f"log: {line}")

    # ---- Check pass: every line must be understood -------------------------
    check = read_lines(check_path, faults)
    if check is not None:
        if "Found and reported 0 problems." not in check:
            faults.append("check pass did not report 0 problems")
        for line in check:
            if not any(pattern.match(line) for pattern in CHECK_LINES):
                faults.append(f"check: {line}")

    # ---- Netlist: named bits tied to x or z are undriven --------------------
    try:
        with open(netlist_path, encoding="utf-8") as handle:
            netlist = json.load(handle)
        for module_name, module in netlist.get("modules", {}).items():
            for net_name, net in module.get("netnames", {}).items():
                if net.get("hide_name", 0):
                    continue
                bits = net.get("bits", [])
                undriven = [index for index, bit in enumerate(bits) if bit in ("x", "z")]
                if undriven:
                    faults.append(f"undriven: {module_name}.{net_name} bits {undriven}")
    except (OSError, ValueError) as error:
        faults.append(f"cannot read netlist {netlist_path}: {error}")

    if faults:
        for fault in faults:
            print(f"FAIL: elab_{name}: {fault}")
        sys.exit(1)
    print(f"PASS: elab_{name}")


if __name__ == "__main__":
    main()
