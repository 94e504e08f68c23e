#!/usr/bin/env python3
"""Flow results table."""

import glob
import json
import os
import re
import sys

PLATFORM = "asap7"
TOP = "chj_bpu_top"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
PATH_KINDS = ("reg-to-reg", "in-to-reg", "reg-to-out", "in-to-out")
TIGHT_SLACK_PS = 250.0

FLOP_CELL = re.compile(r"^(DFF|ASYNC_DFF|SDF)")
LATCH_CELL = re.compile(r"^(DHL|DLL)")
MACRO_CELL = re.compile(r"^fake")
SUMMARY_ROW = re.compile(r"^(\S+) \((.+?)\)\s+(\S+) \((.+?)\)\s+(-?\d+(?:\.\d+)?)$")
TOP_PATH_LINE = re.compile(r"^chj-top-path: (-?\d+(?:\.\d+)?) (\S+) (\S+) (\S+)$")
TOP_UNIT_LINE = re.compile(r"^chj-top-unit: (u_[a-z0-9_]+) (\d+)$")
TOP_THROUGH_LINE = re.compile(
    r"^chj-top-(through|named): (?:(\S+) )?(u_[a-z0-9_]+) (\S+) (\S+) "
    r"(?:(-?\d+(?:\.\d+)?) (\S+) (\S+) (\S+)|(untimed|unconnected))$"
)
NAMED_PATHS = ("repair", "redirect", "snoop")
STA_TOP_SECTIONS = (
    "redirect:u_ftq",
    "redirect:u_iso_ctrl",
    "redirect:u_pred_pipe",
    "redirect:u_train",
    "redirect:u_dep_pred",
    "redirect:u_pce",
    "redirect:u_corr",
    "repair:u_hist",
    "repair:u_ras",
    "snoop:u_dep_pred",
    "through",
    "s1:u_btb",
    "s1:u_tage",
    "s1:u_ittage",
    "worst",
    "tight",
)
SLACK_LINE = re.compile(
    r"^chj-slack: (WC|BC) (setup|hold) worst (-?\d+(?:\.\d+)?|inf|-inf) total (-?\d+(?:\.\d+)?)$"
)
FAR_HOLD_LINE = re.compile(r"^chj-far-hold: (WC|BC) worst (-?\d+(?:\.\d+)?|inf|-inf) total (-?\d+(?:\.\d+)?)$")


class ReportError(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read().splitlines()


def run_dirs(work_home, design):
    base = os.path.join(PLATFORM, design, "base")
    return (
        os.path.join(work_home, "reports", base),
        os.path.join(work_home, "logs", base),
        os.path.join(work_home, "results", base),
    )


def parse_stat(path):
    """Return the cell figures of each module section of a Yosys stat report."""
    modules = {}
    current = None
    in_cells = False
    for line in read(path):
        text = line.strip()
        header = re.match(r"^=== (.+) ===$", text)
        if header:
            current = {"cells": None, "types": {}, "area": None}
            modules[header.group(1)] = current
            in_cells = False
            continue
        if current is None:
            continue
        cells = re.match(r"^(\d+)\s+(\S+)\s+cells$", text)
        if cells:
            current["cells"] = int(cells.group(1))
            in_cells = True
            continue
        area = re.match(r"^Chip area for (?:module|top module) '\\?(.+)': (\d+(?:\.\d+)?)$", text)
        if area:
            current["area"] = float(area.group(2))
            in_cells = False
            continue
        if in_cells:
            row = re.match(r"^(\d+)\s+(\S+)\s+(\S+)$", text)
            if row:
                current["types"][row.group(3)] = int(row.group(1))
            elif text:
                in_cells = False
    if not modules:
        raise ReportError(f"{path}: no module section")
    for name, module in modules.items():
        if name == "design hierarchy":
            continue
        if module["cells"] is None or module["area"] is None:
            raise ReportError(f"{path}: module {name} has no cell count or area line")
        if sum(module["types"].values()) != module["cells"]:
            raise ReportError(f"{path}: cell rows of {name} do not add up to its cell count")
    return modules


def cell_figures(module):
    types = module["types"]
    macros = sum(count for name, count in types.items() if MACRO_CELL.match(name))
    return {
        "cells": module["cells"] - macros,
        "flops": sum(count for name, count in types.items() if FLOP_CELL.match(name)),
        "latches": sum(count for name, count in types.items() if LATCH_CELL.match(name)),
        "macros": macros,
        "area": module["area"],
    }


def summary_rows(lines, start, stop, path):
    """Parse the rows of the summary reports between two marker lines."""
    rows = []
    for line in lines[start:stop]:
        text = line.strip()
        if not text or text.startswith("Startpoint") or set(text) == {"-"}:
            continue
        if text == "No paths found.":
            continue
        row = SUMMARY_ROW.match(text)
        if not row:
            raise ReportError(f"{path}: cannot parse line '{text}'")
        rows.append(
            {"start": row.group(1), "end": row.group(3), "slack": float(row.group(5))}
        )
    return rows


def index_of(lines, marker, path, start=0):
    for number in range(start, len(lines)):
        if lines[number].startswith(marker):
            return number
    raise ReportError(f"{path}: no section '{marker}'")


def parse_timing(path, with_paths):
    lines = read(path)
    slack = {}
    for line in lines:
        match = SLACK_LINE.match(line.strip())
        if match:
            slack[(match.group(1), match.group(2))] = (float(match.group(3)), float(match.group(4)))
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise ReportError(f"{path}: no {check} slack line for corner {corner}")
    timing = {"slack": slack}
    if not with_paths:
        return timing

    # Take the first row of each path kind, which is its summary
    timing["paths"] = {}
    for kind in PATH_KINDS:
        start = index_of(lines, f"chj-path: {kind}", path)
        if lines[start + 1].startswith(f"chj-path-none: {kind}"):
            timing["paths"][kind] = None
            continue
        stop = start + 1
        while stop < len(lines) and not lines[stop].startswith(("Startpoint:", "chj-")):
            stop += 1
        rows = summary_rows(lines, start + 1, stop, path)
        if not rows and "No paths found." in (line.strip() for line in lines[start:stop]):
            timing["paths"][kind] = None
        elif len(rows) == 1:
            timing["paths"][kind] = rows[0]
        else:
            raise ReportError(f"{path}: {kind} summary has {len(rows)} rows")

    start = index_of(lines, "chj-tight:", path)
    stop = index_of(lines, "chj-tight-end", path, start)
    timing["tight"] = summary_rows(lines, start + 1, stop, path)
    for row in timing["tight"]:
        if row["slack"] >= TIGHT_SLACK_PS:
            raise ReportError(f"{path}: tight path list holds slack {row['slack']}")

    # Worst path per unit, when the design has units
    timing["units"] = {}
    try:
        start = index_of(lines, "chj-units:", path)
    except ReportError:
        return timing
    headers = [number for number in range(start, len(lines)) if lines[number].startswith("Startpoint")]
    for number in headers:
        stop = number + 2
        while stop < len(lines) and lines[stop].strip():
            stop += 1
        for row in summary_rows(lines, number, stop, path):
            match = re.match(r"^(u_[A-Za-z0-9_]+)[./]", row["end"])
            timing["units"][match.group(1) if match else "rest"] = row
    return timing


def top_units():
    """Return the instance of every unit that the top holds, from CHJ_TOP_UNITS of the flow config."""
    config = os.path.join(os.path.dirname(os.path.abspath(__file__)), "config.mk")
    text = read(config)
    for number, line in enumerate(text):
        if line.startswith("export CHJ_TOP_UNITS ="):
            value = line.split("=", 1)[1]
            while value.rstrip().endswith("\\"):
                number += 1
                value = value.rstrip()[:-1] + " " + text[number]
            return ["u_" + unit[len("chj_"):] for unit in value.split()]
    raise ReportError(f"{config}: no CHJ_TOP_UNITS line")


def through_row(match, path):
    row = {"instance": match.group(3), "input": match.group(4), "output": match.group(5)}
    if match.group(10):
        row.update({"slack": None, "status": match.group(10)})
    else:
        row.update(
            {
                "slack": float(match.group(6)),
                "status": "timed",
                "start": match.group(7),
                "end": match.group(8),
                "units": match.group(9).split(">"),
            }
        )
    return row


def parse_through(lines, path):
    """Check the through-unit section: one count line per unit, followed by that many rows."""
    units = {}
    rows = []
    named = {}
    instance = None
    for text in lines:
        unit = TOP_UNIT_LINE.match(text)
        if unit:
            instance = unit.group(1)
            if instance in units:
                raise ReportError(f"{path}: unit {instance} counted twice")
            units[instance] = int(unit.group(2))
            continue
        match = TOP_THROUGH_LINE.match(text)
        if not match:
            raise ReportError(f"{path}: cannot parse line '{text}'")
        row = through_row(match, path)
        if match.group(1) == "named":
            if match.group(2) not in NAMED_PATHS or match.group(2) in named:
                raise ReportError(f"{path}: unexpected named path '{text}'")
            named[match.group(2)] = row
            continue
        if match.group(2) is not None or row["instance"] != instance:
            raise ReportError(f"{path}: through-unit row outside its unit: '{text}'")
        rows.append(row)
    for instance in top_units():
        if instance not in units:
            raise ReportError(f"{path}: no through-unit count for {instance}")
        found = sum(1 for row in rows if row["instance"] == instance)
        if found != units[instance]:
            raise ReportError(f"{path}: {instance} has {found} through-unit rows for {units[instance]} pin groups")
    for row in rows:
        if row["status"] == "untimed":
            raise ReportError(f"{path}: {row['instance']} has an untimed through-unit pin group")
    for name in NAMED_PATHS:
        if name not in named:
            raise ReportError(f"{path}: no named path '{name}'")
        if named[name]["slack"] is None:
            raise ReportError(f"{path}: named path '{name}' is {named[name]['status']}")
    return {"units": units, "rows": rows, "named": named}


def parse_sta_top(path):
    """Return the path rows of each section of the sta-top log."""
    sections = {}
    through = []
    current = None
    ended = False
    for line in read(path):
        text = line.strip()
        if current == "through" and text.startswith(("chj-top-unit: ", "chj-top-through: ", "chj-top-named: ")):
            through.append(text)
        elif text.startswith("chj-top: "):
            current = text[len("chj-top: "):]
            sections[current] = []
        elif text.startswith("chj-top-none: "):
            if text[len("chj-top-none: "):] != current:
                raise ReportError(f"{path}: '{text}' outside its section")
        elif text.startswith("sta-top: "):
            continue
        elif text == "chj-top-end":
            ended = True
            current = None
        elif current is not None:
            row = TOP_PATH_LINE.match(text)
            if not row:
                raise ReportError(f"{path}: cannot parse line '{text}'")
            sections[current].append(
                {
                    "slack": float(row.group(1)),
                    "start": row.group(2),
                    "end": row.group(3),
                    "units": row.group(4).split(">"),
                }
            )
    if not ended:
        raise ReportError(f"{path}: no end line, the run stopped early")
    for name in STA_TOP_SECTIONS:
        if name not in sections:
            raise ReportError(f"{path}: no section '{name}'")
        if name not in ("tight", "through") and not sections[name]:
            raise ReportError(f"{path}: section '{name}' holds no path")
    if sections["through"]:
        raise ReportError(f"{path}: path line in the through-unit section")
    sections["through"] = parse_through(through, path)
    for row in sections["tight"]:
        if row["slack"] >= TIGHT_SLACK_PS:
            raise ReportError(f"{path}: tight path list holds slack {row['slack']}")
    return sections


def print_sta_top(build):
    path = os.path.join(build, "sta-top", "logs", PLATFORM, TOP, "base", "sta_top.log")
    sections = parse_sta_top(path)
    print(f"Top-level setup paths at WC from the unit netlists ({path})")
    for name in STA_TOP_SECTIONS[:-2]:
        if name == "through":
            continue
        row = sections[name][0]
        units = " > ".join(row["units"])
        print(f"  {name:22} {row['slack']:8.1f}  {row['start']} -> {row['end']} ({units})")
    print_through(sections["through"])
    print("Worst paths of the block")
    for row in sections["worst"]:
        units = " > ".join(row["units"])
        print(f"  {row['slack']:8.1f}  {row['start']} -> {row['end']} ({units})")
    tight = sections["tight"]
    between = [row for row in tight if len(row["units"]) > 1]
    print(f"Setup endpoints below {TIGHT_SLACK_PS:.0f} ps: {len(tight)}, {len(between)} on paths between units")
    groups = {}
    for row in between:
        key = (bus_name(row["start"]), bus_name(row["end"]), " > ".join(row["units"]))
        count, worst = groups.get(key, (0, row["slack"]))
        groups[key] = (count + 1, min(worst, row["slack"]))
    for (start, end, units), (count, worst) in sorted(groups.items(), key=lambda item: item[1][1]):
        noun = "endpoint" if count == 1 else "endpoints"
        print(f"  {worst:8.1f}  {start} -> {end} ({units}, {count} {noun})")


def short_name(name):
    name = re.sub(r"\$_[A-Z0-9_]+_", "", name)
    return re.sub(r"\.g_macro\.g_bank\[\d+\]\.g_slice\[\d+\]\.g_(fake\w+)\.u_macro", r".\1", name)


def print_through(through):
    rows = through["rows"]
    named = [(name, through["named"][name]) for name in NAMED_PATHS]
    timed = sorted((row for row in rows if row["slack"] is not None), key=lambda row: row["slack"])
    lines = []
    for name, row in named + [("", row) for row in timed] + [("", row) for row in rows if row["slack"] is None]:
        group = f"{row['instance']} {row['input']} -> {row['output']}"
        if row["slack"] is None:
            lines.append((name, group, row["status"], ""))
        else:
            units = " > ".join(row["units"])
            path = f"{short_name(row['start'])} -> {short_name(row['end'])} ({units})"
            lines.append((name, group, f"{row['slack']:.1f}", path))
    width = max(len(line[1]) for line in lines)
    print(f"Paths through a unit from an input to an output at WC, worst per pin group ({len(rows)} groups)")
    for name, group, slack, path in lines:
        print(f"  {name:8} {group:{width}} {slack:>11}  {path}".rstrip())
    below = [row for row in timed if row["slack"] < TIGHT_SLACK_PS]
    print(f"Pin groups below {TIGHT_SLACK_PS:.0f} ps: {len(below)}")
    bare = [instance for instance, count in through["units"].items() if count == 0]
    print(f"Units with no input-output path: {', '.join(bare) if bare else 'none'}")


def read_metrics(log_dir):
    metrics = {}
    for path in sorted(glob.glob(os.path.join(log_dir, "*.json"))):
        with open(path, encoding="utf-8") as handle:
            try:
                metrics.update(json.load(handle))
            except json.JSONDecodeError as error:
                raise ReportError(f"{path}: {error}") from error
    return metrics


def metric(metrics, key, log_dir):
    if key not in metrics:
        raise ReportError(f"{log_dir}: no metric {key}")
    return metrics[key]


def bus_name(name):
    name = re.sub(r"\$_[A-Z0-9_]+_", "", name)
    return re.sub(r"\[\d+\]", "[*]", name)


def slack_text(value):
    return f"{value:.1f}"


def print_table(rows):
    columns = [
        ("run", "run"),
        ("design", "design"),
        ("cells", "std cells"),
        ("flops", "flop bits"),
        ("macros", "macros"),
        ("area", "area um2"),
        ("util", "util %"),
        ("WC setup", "WC setup ws/tns"),
        ("WC hold", "WC hold ws/tns"),
        ("BC setup", "BC setup ws/tns"),
        ("BC hold", "BC hold ws/tns"),
        ("far hold", "far-end hold ws WC/BC"),
        ("drc", "DRC"),
        ("antenna", "antenna"),
        ("wire", "wire um"),
    ]
    widths = [max(len(title), *(len(str(row.get(key, "-"))) for row in rows)) for key, title in columns]
    print("  ".join(title.ljust(width) for (_, title), width in zip(columns, widths)))
    for row in rows:
        print("  ".join(str(row.get(key, "-")).ljust(width) for (key, _), width in zip(columns, widths)))


def slack_columns(row, timing):
    for corner in CORNERS:
        for check in CHECKS:
            worst, total = timing["slack"][(corner, check)]
            row[f"{corner} {check}"] = f"{slack_text(worst)}/{slack_text(total)}"


def far_hold(path):
    """Return the hold slack with each port's far register at the other end of the tree."""
    worst = {}
    for line in read(path):
        match = FAR_HOLD_LINE.match(line.strip())
        if match:
            worst[match.group(1)] = float(match.group(2))
    for corner in CORNERS:
        if corner not in worst:
            raise ReportError(f"{path}: no far-end hold line for corner {corner}")
    return "/".join(slack_text(worst[corner]) for corner in CORNERS)


def main():
    if len(sys.argv) == 3 and sys.argv[1] == "--sta-top":
        print_sta_top(sys.argv[2])
        return 0
    if len(sys.argv) != 2:
        print("usage: flow_report.py [--sta-top] BUILD", file=sys.stderr)
        return 2
    build = sys.argv[1]
    rows = []
    paths = []
    tight = []
    latches = []

    # Read the units synthesized alone
    unit_homes = sorted(glob.glob(os.path.join(build, "synth-units", "*")))
    unit_homes = [home for home in unit_homes if os.path.isdir(home)]
    print(f"flow-report: {len(unit_homes)} synth-units runs")
    for home in unit_homes:
        design = os.path.basename(home)
        reports, logs, _ = run_dirs(home, design)
        modules = parse_stat(os.path.join(reports, "synth_stat.txt"))
        if design not in modules:
            raise ReportError(f"{reports}: no stat section for {design}")
        figures = cell_figures(modules[design])
        timing = parse_timing(os.path.join(logs, "synth_timing.log"), True)
        row = {"run": "synth-units", "design": design, **figures}
        row["area"] = f"{figures['area']:.1f}"
        slack_columns(row, timing)
        rows.append(row)
        paths.append(("synth-units", design, timing["paths"]))
        tight.extend(("synth-units", design, entry) for entry in timing["tight"])
        if figures["latches"]:
            latches.append((design, figures["latches"]))

    # Read the whole block, per unit kept in its hierarchy
    home = os.path.join(build, "synth", TOP)
    if os.path.isdir(home):
        print(f"flow-report: synth run of {TOP}")
        reports, logs, _ = run_dirs(home, TOP)
        modules = parse_stat(os.path.join(reports, "synth_stat.txt"))
        timing = parse_timing(os.path.join(logs, "synth_timing.log"), True)
        total = {"cells": 0, "flops": 0, "latches": 0, "macros": 0, "area": 0.0}
        for name in sorted(modules):
            if name == "design hierarchy":
                continue
            figures = cell_figures(modules[name])
            unit = name.split("$")[0]
            instance = name.split(".")[-1] if "$" in name else "top"
            unit_path = timing["units"].get(instance)
            row = {"run": "synth", "design": f"{unit} ({instance})", **figures}
            row["area"] = f"{figures['area']:.1f}"
            row["WC setup"] = slack_text(unit_path["slack"]) if unit_path else "-"
            rows.append(row)
            for key in total:
                total[key] += figures[key]
            if figures["latches"]:
                latches.append((name, figures["latches"]))
        row = {"run": "synth", "design": f"{TOP} (whole)", **total}
        row["area"] = f"{total['area']:.1f}"
        slack_columns(row, timing)
        rows.append(row)
        paths.append(("synth", TOP, timing["paths"]))
        tight.extend(("synth", TOP, entry) for entry in timing["tight"])
        for instance, entry in sorted(timing["units"].items()):
            paths.append(("synth", instance, {"worst": entry}))

    # Read the layouts
    pnr_homes = sorted(glob.glob(os.path.join(build, "pnr", "*")))
    pnr_homes = [home for home in pnr_homes if os.path.isdir(home)]
    for home in pnr_homes:
        design = os.path.basename(home)
        print(f"flow-report: pnr run of {design}")
        reports, logs, _ = run_dirs(home, design)
        modules = parse_stat(os.path.join(reports, "synth_stat.txt"))
        figures = cell_figures(modules[design])
        metrics = read_metrics(logs)
        timing = parse_timing(os.path.join(logs, "final_timing.log"), True)
        row = {
            "run": "pnr",
            "design": design,
            "cells": metric(metrics, "finish__design__instance__count__stdcell", logs),
            "flops": figures["flops"],
            "macros": metric(metrics, "finish__design__instance__count__macros", logs),
            "area": f"{metric(metrics, 'finish__design__instance__area', logs):.1f}",
            "util": f"{100 * metric(metrics, 'finish__design__instance__utilization', logs):.1f}",
            "drc": metric(metrics, "detailedroute__route__drc_errors", logs),
            "antenna": metric(metrics, "detailedroute__antenna__violating__nets", logs),
            "wire": metric(metrics, "detailedroute__route__wirelength", logs),
        }
        slack_columns(row, timing)
        row["far hold"] = far_hold(os.path.join(logs, "final_timing.log"))
        rows.append(row)
        paths.append(("pnr", design, timing["paths"]))
        tight.extend(("pnr", design, entry) for entry in timing["tight"])

    sta_top = os.path.isdir(os.path.join(build, "sta-top"))
    if not rows and not sta_top:
        raise ReportError(f"{build}: no synth-units, synth, sta-top or pnr run")

    if rows:
        print()
        print_table(rows)
        print()
        print("Worst setup path of each kind at WC (ps)")
        for run, design, kinds in paths:
            for kind, entry in kinds.items():
                if entry is None:
                    print(f"  {run:11} {design:22} {kind:10} none")
                else:
                    print(f"  {run:11} {design:22} {kind:10} {entry['slack']:8.1f}  {entry['start']} -> {entry['end']}")
        print()
        # Fold the bits of one bus and the register name suffixes into one line
        print(f"Setup endpoints below {TIGHT_SLACK_PS:.0f} ps of slack at WC: {len(tight)}, by bus")
        groups = {}
        for run, design, entry in tight:
            key = (run, design, bus_name(entry["start"]), bus_name(entry["end"]))
            count, worst = groups.get(key, (0, entry["slack"]))
            groups[key] = (count + 1, min(worst, entry["slack"]))
        for (run, design, start, end), (count, worst) in sorted(groups.items(), key=lambda item: item[1][1]):
            noun = "endpoint" if count == 1 else "endpoints"
            print(f"  {run:11} {design:22} {worst:8.1f}  {start} -> {end} ({count} {noun})")
        for name, count in latches:
            print(f"flow-report: {name} holds {count} latches")
    if sta_top:
        print()
        print_sta_top(build)
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"flow-report: FAIL, {error}", file=sys.stderr)
        sys.exit(1)
