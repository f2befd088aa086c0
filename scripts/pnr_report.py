#!/usr/bin/env python3
"""Layout report of make pnr, one line per unit from the flow's logs and reports."""
import argparse
import glob
import json
import os
import re
import sys

from synth_report import ReportError as StatError, module_totals, parse_stat

# Flow stages in order: name, log stems, metrics file and prefix of the stage
# that closes it, and the result that marks it finished. The GDS merge may
# still be running when the final report is out.
STAGES = [
    ("synth", ["1_1_yosys_canonicalize", "1_2_yosys", "1_synth"], None, None, "1_synth.odb"),
    ("floorplan", ["2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell",
                   "2_4_floorplan_pdn"], "2_1_floorplan", "floorplan", "2_floorplan.odb"),
    ("place", ["3_1_place_gp_skip_io", "3_2_place_iop", "3_3_place_gp", "3_4_place_resized",
               "3_5_place_dp"], "3_5_place_dp", "detailedplace", "3_place.odb"),
    ("cts", ["4_1_cts"], "4_1_cts", "cts", "4_cts.odb"),
    ("grt", ["5_1_grt"], "5_1_grt", "globalroute", "5_1_grt.odb"),
    ("route", ["5_2_route", "5_3_fillcell"], "5_2_route", "detailedroute", "5_route.odb"),
    ("finish", ["6_1_fill", "6_report", "6_1_merge"], "6_report", "finish", "6_final.odb"),
]
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\. .*Peak memory: (\d+)KB\.$")


class ReportError(Exception):
    pass


def stage_log(path):
    """Run time in seconds and peak memory in kB of one finished stage."""
    with open(path) as f:
        for line in f:
            match = ELAPSED.match(line.strip())
            if match:
                hours, minutes, seconds, peak = match.groups()
                time = int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
                return time, int(peak)
    raise ReportError(f"{path}: no elapsed time line")


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return metrics[key]


def corner_slack(path):
    """Setup and hold slack of each corner, written by the flow's final report."""
    slack = {}
    ended = False
    pattern = re.compile(r"^(\S+) (setup|hold) wns (-?[\d.]+) tns (-?[\d.]+)$")
    with open(path) as f:
        for line in f:
            line = line.strip()
            if line == "end":
                ended = True
                continue
            match = pattern.match(line)
            if not match or ended:
                raise ReportError(f"{path}: unparsed line: {line}")
            slack[(match.group(1), match.group(2))] = (float(match.group(3)), float(match.group(4)))
    if not ended:
        raise ReportError(f"{path}: no end mark")
    for key in (("WC", "setup"), ("WC", "hold"), ("BC", "hold")):
        if key not in slack:
            raise ReportError(f"{path}: no {key[0]} {key[1]} line")
    return slack


def outputs(path):
    """Number of outputs with logic after their flip-flop."""
    combinational = 0
    registered = None
    ended = False
    with open(path) as f:
        for line in f:
            line = line.strip()
            if line == "end":
                ended = True
            elif line.startswith("combinational ") or line.startswith("constant "):
                combinational += line.startswith("combinational ")
            elif re.match(r"^registered \d+$", line):
                registered = int(line.split()[1])
            else:
                raise ReportError(f"{path}: unparsed line: {line}")
    if not ended or registered is None:
        raise ReportError(f"{path}: the output check stopped early")
    return combinational


def unit_report(work):
    """Figures of the last finished stage of one flow work folder."""
    results = glob.glob(os.path.join(work, "results", "asap7", "*", "base"))
    if len(results) != 1:
        raise ReportError(f"{work}: no flow results folder")
    design = os.path.basename(os.path.dirname(results[0]))
    logs = os.path.join(work, "logs", "asap7", design, "base")
    reports = os.path.join(work, "reports", "asap7", design, "base")
    results = results[0]

    # Find the last finished stage, summing time and peak memory on the way
    time = 0.0
    peak = 0
    reached = None
    for name, stems, metrics_stem, prefix, result in STAGES:
        if not os.path.exists(os.path.join(results, result)):
            break
        for stem in stems:
            log = os.path.join(logs, stem + ".log")
            if stem == "6_1_merge" and not os.path.exists(log):
                continue
            stem_time, stem_peak = stage_log(log)
            time += stem_time
            peak = max(peak, stem_peak)
        reached = (name, metrics_stem, prefix)
    if reached is None:
        raise ReportError(f"{work}: synthesis has not finished")
    name, metrics_stem, prefix = reached
    row = {"design": design, "stage": name, "time": time, "peak": peak,
           "comb": outputs(os.path.join(work, "outputs.txt"))}
    if metrics_stem is None:
        try:
            modules = parse_stat(os.path.join(reports, "synth_stat.txt"))
            row["cells"], row["area"] = module_totals(modules, design)
        except StatError as error:
            raise ReportError(str(error))
        return row

    # Cells, area and timing of that stage. A finished detailed route has no
    # figures of its own but for the violations, so global routing gives them.
    if name == "route":
        metrics_stem, prefix = "5_1_grt", "globalroute"
    path = os.path.join(logs, metrics_stem + ".json")
    with open(path) as f:
        metrics = json.load(f)
    row["cells"] = metric(metrics, f"{prefix}__design__instance__count__stdcell", path) \
        + metric(metrics, f"{prefix}__design__instance__count__macros", path)
    row["area"] = metric(metrics, f"{prefix}__design__instance__area", path)
    row["util"] = 100 * metric(metrics, f"{prefix}__design__instance__utilization", path)
    row["setup_wns"] = metric(metrics, f"{prefix}__timing__setup__ws", path)
    row["setup_tns"] = metric(metrics, f"{prefix}__timing__setup__tns", path)
    row["hold_wns"] = metric(metrics, f"{prefix}__timing__hold__ws", path)
    row["hold_wc"] = None
    row["corners"] = "both"
    if name == "finish":
        slack = corner_slack(os.path.join(reports, "6_corner_slack.rpt"))
        row["setup_wns"], row["setup_tns"] = slack[("WC", "setup")]
        row["hold_wns"] = slack[("BC", "hold")][0]
        row["hold_wc"] = slack[("WC", "hold")][0]
        row["corners"] = "WC/BC"
    if name in ("route", "finish"):
        path = os.path.join(logs, "5_2_route.json")
        with open(path) as f:
            row["drc"] = metric(json.load(f), "detailedroute__route__drc_errors", path)
    return row


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", nargs="+", help="flow work folders, one per unit")
    args = parser.parse_args()

    header = (f"{'design':<24} {'stage':<9} {'cells':>7} {'area um2':>10} {'util':>5} "
              f"{'setup WNS':>9} {'setup TNS':>10} {'hold WNS':>8} {'corners':>7} {'hold WC':>7} "
              f"{'DRC':>5} {'time':>7} {'peak GB':>7} {'comb out':>8}")
    print(header)
    failed = False
    for work in args.work:
        try:
            row = unit_report(work)
        except (ReportError, OSError, ValueError, KeyError) as error:
            print(f"pnr_report: FAILED: {error}")
            failed = True
            continue
        minutes = f"{int(row['time'] // 3600)}h{int(row['time'] % 3600 // 60):02d}"
        peak = f"{row['peak'] / 1048576:.1f}"
        if "util" not in row:
            print(f"{row['design']:<24} {row['stage']:<9} {row['cells']:7d} {row['area']:10.1f} "
                  f"{'':>5} {'':>9} {'':>10} {'':>8} {'':>7} {'':>7} {'':>5} {minutes:>7} {peak:>7} "
                  f"{row['comb']:8d}")
            continue
        drc = str(row["drc"]) if "drc" in row else "-"
        hold_wc = "-" if row["hold_wc"] is None else f"{row['hold_wc']:.1f}"
        print(f"{row['design']:<24} {row['stage']:<9} {row['cells']:7d} {row['area']:10.1f} "
              f"{row['util']:4.1f}% {row['setup_wns']:9.1f} {row['setup_tns']:10.1f} "
              f"{row['hold_wns']:8.1f} {row['corners']:>7} {hold_wc:>7} {drc:>5} {minutes:>7} "
              f"{peak:>7} {row['comb']:8d}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
