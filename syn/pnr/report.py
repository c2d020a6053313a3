#!/usr/bin/env python3
"""Table of the layouts of make pnr: one row per unit from the stock flow's reports.

Usage: syn/pnr/report.py OUT UNIT...   (OUT: the folder of make pnr, $(BUILD)/pnr)

For each unit, OUT/<unit>/ is the flow's WORK_HOME and OUT/<unit>/run.txt the flow's exit
status and run time (written by syn/pnr/pnr.mk). Read from the flow: the finish metrics
(logs/.../6_report.json: area, utilisation) and the detailed router's (5_2_route.json: DRC
count, wire length); then syn/pnr/sta_corner.tcl on the finished block, once per corner with
that corner's Liberty files only: setup and hold WNS/TNS at WC and BC on the extracted
parasitics, the signal nets without a wire, the cells (physical-only cells left out) and
macros. Writes OUT/table.txt and prints it. Exit status 1 when a unit has no result, a report or a figure is missing, or a unit
has an unrouted net, a DRC violation or a negative slack; a setup slack at WC below 10% of the
core period is marked as a missed goal, not a failure.
"""
import json
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CONFIG = os.path.join(ROOT, "syn", "pnr", "config.mk")
STA_TCL = os.path.join(ROOT, "syn", "pnr", "sta_corner.tcl")
CORE_PERIOD_PS = 2000.0
GOAL_PS = 0.1 * CORE_PERIOD_PS
TIMEOUT_S = 1800


def flow_env(unit):
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    env["AXL_PNR_UNIT"] = unit
    return env


def flow_var(unit, work, name):
    out = subprocess.run(
        ["make", "-s", "-f", os.path.join(os.environ["FLOW_HOME"], "Makefile"),
         "DESIGN_CONFIG=" + CONFIG, "WORK_HOME=" + work, "print-" + name],
        env=flow_env(unit), capture_output=True, text=True, timeout=300, check=False).stdout
    m = re.search(r"^%s: (.*)$" % re.escape(name), out, re.M)
    if not m or not m.group(1).strip():
        raise RuntimeError("flow variable %s not set" % name)
    return m.group(1).split()


def keyvals(path):
    vals = {}
    with open(path) as f:
        for line in f:
            if "=" in line:
                k, v = line.strip().split("=", 1)
                vals[k] = v
    return vals


def metric(metrics, key):
    if key not in metrics:
        raise RuntimeError("metric %s missing" % key)
    return float(metrics[key])


def corner_sta(unit, work, results, corner):
    libs = flow_var(unit, work, corner + "_LIB_FILES")
    env = flow_env(unit)
    env["AXL_PNR_LIBS"] = " ".join(libs)
    env["AXL_PNR_RESULTS"] = results
    proc = subprocess.run(["openroad", "-no_init", "-no_splash", "-exit", STA_TCL], env=env,
                          capture_output=True, text=True, timeout=TIMEOUT_S, check=False)
    with open(os.path.join(work, "sta_%s.log" % corner), "w") as f:
        f.write(proc.stdout + proc.stderr)
    vals = dict(re.findall(
        r"^(setup_ws|setup_tns|hold_ws|hold_tns|unrouted|cells|macros)=(\S+)$", proc.stdout,
        re.M))
    if proc.returncode != 0 or len(vals) != 7:
        raise RuntimeError("timing at %s failed, see %s/sta_%s.log" % (corner, work, corner))
    return {k: float(v) for k, v in vals.items()}


def unit_row(out, unit):
    work = os.path.join(out, unit)
    run = os.path.join(work, "run.txt")
    if not os.path.isfile(run):
        raise RuntimeError("no run (no %s)" % run)
    run_vals = keyvals(run)
    if run_vals.get("flow_status") != "0":
        raise RuntimeError("flow failed (status %s), see %s/flow.log"
                           % (run_vals.get("flow_status"), work))
    nick = flow_var(unit, work, "DESIGN_NICKNAME")[0]
    logs = os.path.join(work, "logs", "asap7", nick, "base")
    results = os.path.join(work, "results", "asap7", nick, "base")
    metrics = {}
    for name in ("5_2_route.json", "6_report.json"):
        path = os.path.join(logs, name)
        if not os.path.isfile(path):
            raise RuntimeError("report %s missing" % path)
        with open(path) as f:
            metrics.update(json.load(f))
    row = {
        "area": metric(metrics, "finish__design__instance__area"),
        "util": metric(metrics, "finish__design__instance__utilization"),
        "drc": metric(metrics, "detailedroute__route__drc_errors"),
        "wire": metric(metrics, "detailedroute__route__wirelength"),
        "seconds": float(run_vals["run_seconds"]),
    }
    for corner in ("WC", "BC"):
        for k, v in corner_sta(unit, work, results, corner).items():
            row[corner + "_" + k] = v
    row["cells"] = row["WC_cells"]
    row["macros"] = row["WC_macros"]
    return row


def main():
    if len(sys.argv) < 3 or not os.environ.get("FLOW_HOME"):
        sys.exit("usage: FLOW_HOME=... report.py OUT UNIT...")
    out = os.path.abspath(sys.argv[1])
    status = 0
    head = ("%-8s %7s %3s %8s %5s %8s %8s %8s %8s %8s %8s %8s %8s %4s %5s %8s %6s  %s"
            % ("unit", "cells", "mac", "area_um2", "util", "WC_wns", "WC_tns", "BC_wns",
               "BC_tns", "WCh_wns", "WCh_tns", "BCh_wns", "BCh_tns", "drc", "unrt",
               "wire_um", "run_s", "verdict"))
    lines = [head,
             "(setup WNS/TNS at WC and BC, then hold WNS/TNS at WC and BC, in ps; drc: "
             "detailed router violations; unrt: signal nets without a wire)"]
    for unit in sys.argv[2:]:
        try:
            r = unit_row(out, unit)
        except (RuntimeError, OSError, ValueError, subprocess.TimeoutExpired) as err:
            lines.append("%-8s FAILED: %s" % (unit, err))
            status = 1
            continue
        bad = []
        if r["drc"] != 0:
            bad.append("DRC")
        if r["WC_unrouted"] != 0 or r["BC_unrouted"] != 0:
            bad.append("unrouted nets")
        for c in ("WC", "BC"):
            for m in ("setup", "hold"):
                if r["%s_%s_ws" % (c, m)] < 0:
                    bad.append("%s %s" % (c, m))
        if bad:
            verdict = "FAILED: " + ", ".join(bad)
            status = 1
        elif r["WC_setup_ws"] < GOAL_PS:
            verdict = "pass; goal of %.0f ps WC setup slack missed" % GOAL_PS
        else:
            verdict = "pass"
        lines.append("%-8s %7d %3d %8.0f %5.1f %8.1f %8.1f %8.1f %8.1f %8.1f %8.1f %8.1f %8.1f "
                     "%4d %5d %8.0f %6.0f  %s"
                     % (unit, r["cells"], r["macros"], r["area"], 100 * r["util"],
                        r["WC_setup_ws"], r["WC_setup_tns"], r["BC_setup_ws"],
                        r["BC_setup_tns"], r["WC_hold_ws"], r["WC_hold_tns"], r["BC_hold_ws"],
                        r["BC_hold_tns"], r["drc"], r["WC_unrouted"], r["wire"], r["seconds"],
                        verdict))
    text = "\n".join(lines) + "\n"
    with open(os.path.join(out, "table.txt"), "w") as f:
        f.write(text)
    sys.stdout.write(text)
    sys.exit(status)


if __name__ == "__main__":
    main()
