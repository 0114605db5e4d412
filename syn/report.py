#!/usr/bin/env python3
"""Synthesis report (cells per unit, worst paths), reset release report and layout report (routing, DRC, slack per corner)."""
import re
import sys

# Cell budgets a core, from the architecture's area estimate
BUDGETS = {"u_rf": 100000, "u_alu": 80000, "u_mul": 60000, "core": 270000}

# Buffers and inverters that ABC adds for fanout. Placement removes the buffers
# before it buffers again, so they are counted apart.
BUFFER = re.compile(r"^sg13g2_buf_\d+$")
FLOP = re.compile(r"^sg13g2_s?df")


class ReportError(Exception):
    pass


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError as error:
        raise ReportError(f"missing {path}: {error}")


def parse_stat(text):
    """Local cell counts and submodule instances of every module."""
    modules = {}
    current = None
    section = None
    for line in text.splitlines():
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            name = header.group(1)
            current = None if name == "design hierarchy" else name
            if current:
                modules[current] = {"cells": 0, "buffers": 0, "flops": 0, "subs": {}}
            section = None
            continue
        if current is None:
            continue
        fields = line.split()
        # "N cells" or "N AREA cells", and "N submodules" or "N - submodules"
        if len(fields) >= 2 and fields[0].isdigit() and fields[-1] in ("cells", "submodules"):
            section = fields[-1]
            if section == "cells":
                modules[current]["cells"] = int(fields[0])
            continue
        if not fields:
            section = None
            continue
        if section == "submodules" and fields[0].isdigit() and len(fields) >= 2:
            modules[current]["subs"][fields[-1]] = int(fields[0])
        elif section == "cells" and fields[0].isdigit() and BUFFER.match(fields[-1]):
            modules[current]["buffers"] += int(fields[0])
        elif section == "cells" and fields[0].isdigit() and FLOP.match(fields[-1]):
            modules[current]["flops"] += int(fields[0])
        elif not fields[0].isdigit():
            section = None
    if not modules:
        raise ReportError("no module statistics found")
    return modules


def total(modules, name, memo, key="cells"):
    if (name, key) not in memo:
        module = modules.get(name)
        if module is None:
            memo[name, key] = 0
        else:
            memo[name, key] = module[key] + sum(
                count * total(modules, sub, memo, key) for sub, count in module["subs"].items())
    return memo[name, key]


def instance_names(netlist, module):
    """Instance name of every submodule instantiated in one module of the netlist."""
    body = re.search(r"^module \\?" + re.escape(module) + r"\b.*?^endmodule", netlist,
                     re.S | re.M)
    if not body:
        raise ReportError(f"module {module} not in the netlist")
    names = {}
    for cell, inst in re.findall(r"^\s+\\?(\S+)\s+\\?(\S+)\s+\(", body.group(0), re.M):
        names.setdefault(cell, []).append(inst)
    return names


def cells_section(work, top):
    stat = read(f"{work}/{top}/reports/ihp-sg13g2/{top}/base/synth_stat.txt")
    netlist = read(f"{work}/{top}/results/ihp-sg13g2/{top}/base/1_2_yosys.v")
    modules = parse_stat(stat)
    if top not in modules:
        raise ReportError(f"{top} missing from the statistics")
    memo = {}
    if total(modules, top, memo) == 0:
        raise ReportError(f"{top}: no cells counted in the statistics")
    lines = [f"{top}: {total(modules, top, memo):,} cells, "
             f"{total(modules, top, memo, 'buffers'):,} of them buffers, "
             f"{total(modules, top, memo, 'flops'):,} flip-flops"]

    def row(depth, name, module, budget=None):
        note = f"  (budget {budget:,})" if budget else ""
        counts = [module[key] if isinstance(module, dict) else total(modules, module, memo, key)
                  for key in ("cells", "buffers", "flops")]
        return f"{'  ' * depth}{name:<36}" + "".join(f" {count:>9,}" for count in counts) + note

    lines.append(f"  {'instance':<36} {'cells':>9} {'buffers':>9} {'flops':>9}")

    # Units one by one, their parts grouped by module
    names = instance_names(netlist, top)
    for sub in sorted(modules[top]["subs"], key=lambda s: -total(modules, s, memo)):
        for inst in names.get(sub, [sub]):
            budget = BUDGETS.get(inst) if top == "ipk_core" else None
            lines.append(row(1, inst, sub, budget))
            if modules.get(sub, {}).get("subs"):
                lines.append(row(2, "own logic", modules[sub]))
            groups = {}
            for part, count in modules.get(sub, {}).get("subs", {}).items():
                base = part.split("$", 1)[0].lstrip("\\")
                entry = groups.setdefault(base, {"count": 0, "cells": 0, "buffers": 0, "flops": 0})
                entry["count"] += count
                for key in ("cells", "buffers", "flops"):
                    entry[key] += count * total(modules, part, memo, key)
            for base, entry in sorted(groups.items(), key=lambda g: -g[1]["cells"]):
                label = base if entry["count"] == 1 else f"{base} x{entry['count']}"
                lines.append(row(2, label, entry))
    if top == "ipk_core":
        lines.append(f"  core total {total(modules, top, memo):,} (budget {BUDGETS['core']:,})")
    return lines


def timing_section(work, top):
    text = read(f"{work}/{top}.sta")
    for section in ("== Setup summary", "== Worst slack per instance", "== Worst paths",
                    "== Hold summary"):
        if section not in text:
            raise ReportError(f"{top}: timing report lacks '{section}'")
    wns = re.search(r"^wns (?:max )?(-?[\d.]+)", text, re.M)
    tns = re.search(r"^tns (?:max )?(-?[\d.]+)", text, re.M)
    failing = re.search(r"^failing endpoints (\d+)", text, re.M)
    setup = re.search(r"^worst slack max (-?[\d.]+)", text, re.M)
    hold = re.search(r"^worst slack min (-?[\d.]+)", text, re.M)
    if not (wns and tns and failing and setup and hold):
        raise ReportError(f"{top}: timing summary not parsed")
    lines = [f"{top}: setup worst slack {setup.group(1)} ns, WNS {wns.group(1)} ns, "
             f"TNS {tns.group(1)} ns, {failing.group(1)} failing endpoints, "
             f"hold worst slack {hold.group(1)} ns"]
    instances = re.findall(r"^instance (\S+)\s+(-?[\d.]+)$", text, re.M)
    if instances:
        lines.append("  worst slack of the instances with endpoints below 4 ns:")
        for name, slack in sorted(instances, key=lambda entry: float(entry[1])):
            lines.append(f"    {name:<40} {float(slack):8.3f}")
    else:
        lines.append("  no endpoint below 4 ns of slack")
    paths = text.split("== Worst paths", 1)[1].split("== Hold summary", 1)[0]
    found = 0
    for block in re.split(r"\n(?=Startpoint: )", paths):
        start = re.search(r"^Startpoint: (\S+)", block, re.M)
        end = re.search(r"^Endpoint: (\S+)", block, re.M)
        slack = re.search(r"^\s+(-?[\d.]+)\s+slack", block, re.M)
        arrival = re.search(r"^\s+(-?[\d.]+)\s+data arrival time", block, re.M)
        if start and end and slack and arrival:
            found += 1
            lines.append(f"  slack {float(slack.group(1)):8.3f}  arrival {float(arrival.group(1)):7.3f}"
                         f"  {start.group(1)} -> {end.group(1)}")
    if found == 0:
        raise ReportError(f"{top}: no path parsed from the timing report")
    return lines


SIGNOFF_LINES = {
    "cells": re.compile(r"^cells (\d+)$"),
    "area": re.compile(r"^area (\d+\.\d)$"),
    "nets": re.compile(r"^nets routed (\d+) unrouted (\d+)$"),
    "slack": re.compile(r"^(setup|hold) (slow|fast) (-?\d+\.\d{3})$"),
}
CORNERS = ("slow", "fast")
PERIOD = 12.5


def layout_row(work, block):
    """Figures of one laid-out block, and the reasons it fails sign-off."""
    base = f"{work}/{block}"
    reports = f"{base}/reports/ihp-sg13g2/{block}/base"
    figures = {"slack": {}}
    for line in read(f"{reports}/6_signoff.rpt").splitlines():
        for key, pattern in SIGNOFF_LINES.items():
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"{block}: unparsed line in 6_signoff.rpt: {line!r}")
        if key == "slack":
            figures["slack"][match.group(1), match.group(2)] = float(match.group(3))
        elif key == "nets":
            figures["routed"], figures["unrouted"] = int(match.group(1)), int(match.group(2))
        else:
            figures[key] = float(match.group(1)) if key == "area" else int(match.group(1))
    for key in ("cells", "area", "routed"):
        if key not in figures:
            raise ReportError(f"{block}: 6_signoff.rpt lacks its {key} line")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            slack = figures["slack"].get((check, corner))
            if slack is None:
                raise ReportError(f"{block}: 6_signoff.rpt lacks {check} slack at {corner}")
            # No constrained path gives an infinite slack, which is no result
            if abs(slack) > PERIOD:
                raise ReportError(f"{block}: {check} slack at {corner} is {slack}, nothing timed")

    # The router's count after its last iteration, checked against its DRC report
    route_log = read(f"{base}/logs/ihp-sg13g2/{block}/base/5_2_route.log")
    counts = re.findall(r"Number of violations = (\d+)\.?$", route_log, re.M)
    if not counts:
        raise ReportError(f"{block}: no violation count in 5_2_route.log")
    figures["drc"] = int(counts[-1])
    listed = len(re.findall(r"^\s*violation type:", read(f"{reports}/5_route_drc.rpt"), re.M))
    if listed != figures["drc"]:
        raise ReportError(f"{block}: router log counts {figures['drc']} violations, "
                          f"5_route_drc.rpt lists {listed}")

    faults = []
    if figures["unrouted"]:
        faults.append(f"{figures['unrouted']} unrouted nets")
    if figures["drc"]:
        faults.append(f"{figures['drc']} DRC violations")
    for (check, corner), slack in sorted(figures["slack"].items()):
        if slack < 0:
            faults.append(f"{check} slack {slack:.3f} ns at {corner}")
    return figures, faults


def layout(work, blocks):
    out = ["Layout, IHP SG13G2, 12.5 ns, slack in ns at the slow and fast corners", "",
           f"{'block':<10} {'cells':>7} {'area um2':>10} {'routed':>7} {'unrouted':>8} {'DRC':>5}"
           f" {'setup slow':>10} {'hold slow':>9} {'setup fast':>10} {'hold fast':>9}  result"]
    status = 0
    for block in blocks:
        try:
            figures, faults = layout_row(work, block)
        except ReportError as error:
            out.append(f"{block:<10} ERROR {error}")
            status = 1
            continue
        slack = figures["slack"]
        out.append(f"{block:<10} {figures['cells']:>7,} {figures['area']:>10,.0f} {figures['routed']:>7,}"
                   f" {figures['unrouted']:>8} {figures['drc']:>5}"
                   f" {slack['setup', 'slow']:>10.3f} {slack['hold', 'slow']:>9.3f}"
                   f" {slack['setup', 'fast']:>10.3f} {slack['hold', 'fast']:>9.3f}"
                   f"  {'pass' if not faults else 'FAIL ' + ', '.join(faults)}")
        if faults:
            status = 1
    print("\n".join(out))
    return status


RESET_LINES = {
    "die": re.compile(r"^die (\d+) um square, (\d+) cores, (\d+) buffers and inverters$"),
    "pins": re.compile(r"^clear pins (\d+) off the tree (\d+)$"),
    "check": re.compile(r"^(recovery|removal) (slow|fast) timed (\d+) top (-?\d+\.\d+) cores (-?\d+\.\d+)"
                        r" arrival (-?\d+\.\d+)$"),
}


def reset_release(log, core):
    """Recovery and removal of the reset release, and the reasons the release fails."""
    text = read(log)
    if "== Reset release" not in text or "== Worst release paths" not in text:
        raise ReportError(f"{log} lacks its reset release section")
    section = text.split("== Reset release\n", 1)[1].split("== Worst release paths", 1)[0]
    figures = {"check": {}}
    for line in section.strip().splitlines():
        for key, pattern in RESET_LINES.items():
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"unparsed line in the reset release section: {line!r}")
        if key == "check":
            figures["check"][match.group(1), match.group(2)] = match.groups()[2:]
        else:
            figures[key] = [int(group) for group in match.groups()]
    for key in ("die", "pins"):
        if key not in figures:
            raise ReportError(f"the reset release section lacks its {key} line")
    die, cores, buffers = figures["die"]
    pins, off_tree = figures["pins"]
    out = [f"Reset release on an estimated reset tree, IHP SG13G2, 12.5 ns, cores from make synth-{core}", "",
           f"{cores} cores, {pins:,} clear and set pins, {buffers:,} buffers and inverters on the tree, "
           f"die {die} um square", "",
           f"{'check':<10} {'corner':<6} {'timed':>7} {'top slack':>9} {'core slack':>10} {'arrival':>8}"]
    faults = []
    if cores == 0:
        faults.append("no core box filled")
    if off_tree:
        faults.append(f"{off_tree} clear or set pins off the reset tree")
    for check in ("recovery", "removal"):
        for corner in CORNERS:
            if (check, corner) not in figures["check"]:
                raise ReportError(f"the reset release section lacks {check} at {corner}")
            timed, top, cores_slack, arrival = figures["check"][check, corner]
            out.append(f"{check:<10} {corner:<6} {int(timed):>7,} {float(top):>9.3f} {float(cores_slack):>10.3f}"
                       f" {float(arrival):>8.3f}")
            if int(timed) != pins:
                faults.append(f"{check} at {corner} times {timed} of {pins} pins")
            for slack in (top, cores_slack):
                if float(slack) < 0:
                    faults.append(f"{check} slack {float(slack):.3f} ns at {corner}")
    out.append("")
    out.append("pass" if not faults else "FAIL " + ", ".join(dict.fromkeys(faults)))
    return out, faults


def main():
    if sys.argv[1] == "--layout":
        return layout(sys.argv[2], sys.argv[3:])
    if sys.argv[1] == "--reset":
        try:
            out, faults = reset_release(sys.argv[2], sys.argv[3])
        except ReportError as error:
            print(f"ERROR {error}")
            return 1
        print("\n".join(out))
        return 1 if faults else 0
    work, tops = sys.argv[1], sys.argv[2:]
    out = ["Synthesis and pre-placement timing, IHP SG13G2, slow corner, 12.5 ns", ""]
    status = 0
    for title, section in (("Cells per unit", cells_section), ("Worst paths", timing_section)):
        out.append(title)
        for top in tops:
            try:
                out.extend(section(work, top))
            except ReportError as error:
                out.append(f"ERROR {error}")
                status = 1
        out.append("")
    print("\n".join(out))
    return status


if __name__ == "__main__":
    sys.exit(main())
