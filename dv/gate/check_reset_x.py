#!/usr/bin/env python3
"""Fails unless a reset log of tb_reset_x or tb_core_reset_x shows every control output known in every cycle."""
import re
import sys

CONTROLS = [
    "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
    "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
    "ent_ready_o", "irq_o",
]
# Another testbench's outputs are named after the log's path
if len(sys.argv) > 2:
    CONTROLS = sys.argv[2:]

control_line = re.compile(r"control (\w+) value (\S+) unknown_cycles (\d+)$")
cycles_line = re.compile(r"cycles after reset (\d+)$")
finish_line = re.compile(r".*: \$finish called at \d+")

seen = {}
cycles = 0
errors = []
for line in open(sys.argv[1]):
    line = line.rstrip("\n")
    if not line.strip() or finish_line.match(line):
        continue
    match = control_line.match(line)
    if match and match.group(1) in CONTROLS and match.group(1) not in seen:
        name, value, unknown = match.group(1), match.group(2), int(match.group(3))
        seen[name] = value
        if value not in ("0", "1") or unknown:
            errors.append(f"{name} is {value} after reset and unknown in {unknown} cycles")
        continue
    match = cycles_line.match(line)
    if match and not cycles:
        cycles = int(match.group(1))
        continue
    errors.append(f"unparsed line: {line}")

errors += [f"{name} missing" for name in CONTROLS if name not in seen]
if not cycles:
    errors.append("cycle count missing")
for error in errors:
    print("FAIL", error)
print(f"{len(seen)} control outputs over {cycles} cycles after reset, {len(errors)} failed")
sys.exit(1 if errors else 0)
