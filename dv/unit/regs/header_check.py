#!/usr/bin/env python3
"""Compiles the software register header and compares its values with the RTL definitions."""
import os
import re
import subprocess
import sys
import tempfile

root = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "../../.."))
here = os.path.dirname(os.path.abspath(__file__))

# RTL DEFINITIONS
defs = {}
with open(os.path.join(root, "rtl/rgl_defs.vh")) as f:
    for line in f:
        m = re.match(r"\s*`define\s+(RGL_\w+)\s+(?:(\d+)'([bdh]))?([0-9a-fA-F_]+)\s*(//.*)?$", line)
        if m:
            base = {"b": 2, "d": 10, "h": 16, None: 10}[m.group(3)]
            defs[m.group(1)] = int(m.group(4).replace("_", ""), base)

# HEADER VALUES
with tempfile.TemporaryDirectory() as work:
    program = os.path.join(work, "header_values")
    subprocess.run(["cc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-I", os.path.join(root, "sw"),
                    os.path.join(here, "header_values.c"), "-o", program], check=True)
    shown = subprocess.run([program], check=True, capture_output=True, text=True).stdout.splitlines()

values = {}
for line in shown:
    name, value = line.rsplit(" ", 1)
    values[name] = int(value)

problems = []
for name, value in values.items():
    if name == "last counter address":
        want = defs["RGL_REG_CNT_BASE"] + 4 * (defs["RGL_COUNTERS"] - 1)
    elif name not in defs:
        problems.append(f"{name}: not in the RTL definitions")
        continue
    else:
        want = defs[name]
    if value != want:
        problems.append(f"{name}: header {value:#x}, RTL {want:#x}")

# Every register, counter, interrupt bit and reset value of the RTL is in the header.
families = re.compile(r"RGL_(REG|CNT|INT|DEF)_\w+$|RGL_(ID_VALUE|COUNTERS|INTS)$")
for name in sorted(defs):
    if families.match(name) and name not in values:
        problems.append(f"{name}: missing from the header")

for problem in problems:
    print("FAIL", problem)
print(f"{len(values)} values compared, {len(problems)} mismatches")
sys.exit(1 if problems or not values else 0)
