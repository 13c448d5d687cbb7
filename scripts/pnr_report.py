#!/usr/bin/env python3
"""Judge the layouts of make pnr and print one line per unit."""

import argparse
import json
import pathlib
import sys

SLACKS = ("setup_WC", "hold_WC", "setup_BC", "hold_BC")


def read_figures(path):
    figures = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != 2:
            raise ValueError(f"{path}: unparsed line: {line!r}")
        figures[words[0]] = words[1]
    return figures


def judge(root, unit):
    """Return the faults of one unit's layout and its figures."""
    folder = root / unit
    results = folder / "flow" / "results" / "asap7" / unit / "base"
    logs = folder / "flow" / "logs" / "asap7" / unit / "base"
    faults = []
    figures = {}
    if not (folder / "synth" / f"{unit}.v").exists():
        return ["no synthesized netlist"], figures
    if not (results / "6_final.odb").exists():
        return ["layout did not finish"], figures
    route = json.loads((logs / "5_2_route.json").read_text())
    figures["drc"] = route.get("detailedroute__route__drc_errors")
    if figures["drc"] is None:
        faults.append("router DRC count missing")
    elif figures["drc"] != 0:
        faults.append(f"{figures['drc']} router DRC violations")
    final = json.loads((logs / "6_report.json").read_text())
    figures["cells"] = final.get("finish__design__instance__count__stdcell")
    figures["macros"] = final.get("finish__design__instance__count__macros")
    check = folder / "layout_check.txt"
    if not check.exists():
        faults.append("layout checks did not run")
        return faults, figures
    try:
        figures.update(read_figures(check))
    except ValueError as error:
        faults.append(str(error))
        return faults, figures
    for name in ("unrouted_nets", "wiring_faults"):
        if figures.get(name) != "0":
            faults.append(f"{name} {figures.get(name, 'missing')}")
    for name in SLACKS:
        try:
            slack = float(figures[name])
        except (KeyError, ValueError):
            faults.append(f"{name} {figures.get(name, 'missing')}")
            continue
        if slack < 0:
            faults.append(f"{name} {slack} ps")
    equivalence = folder / "equivalence.result"
    if not equivalence.exists() or equivalence.read_text().strip() != "equivalent":
        faults.append("routed netlist not proved equal to the RTL")
    return faults, figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--gate", help="folder of the gate-level results")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    root = pathlib.Path(args.root)
    passed = failed = 0
    for unit in args.units:
        try:
            faults, figures = judge(root, unit)
        except (OSError, ValueError) as error:
            faults, figures = [f"unreadable result: {error}"], {}
        slacks = " ".join(f"{name} {figures.get(name, '-')}" for name in SLACKS)
        line = (f"{unit}: cells {figures.get('cells', '-')}, macros {figures.get('macros', '-')}, "
                f"{slacks} ps")
        if faults:
            failed += 1
            print(f"FAIL {line}: {'; '.join(faults)}")
        else:
            passed += 1
            print(f"PASS {line}")
    if args.gate:
        for check in ("test", "reset"):
            result = pathlib.Path(args.gate) / f"{check}.result"
            if result.exists() and result.read_text().strip() == "passed":
                passed += 1
                print(f"PASS gate-level {check}")
            else:
                failed += 1
                print(f"FAIL gate-level {check}: no passed result in {result}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
