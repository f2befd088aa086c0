#!/usr/bin/env python3
"""Post-equalization SINR target over the 200 slots of the sinr_* top-level runs."""

import argparse
import glob
import math
import os
import sys

SLOTS = 200
TARGET_DB = 0.5


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", help="run folder of make test-top")
    args = parser.parse_args()
    files = sorted(glob.glob(os.path.join(args.folder, "sinr_*.txt")))
    print(f"sinr_target: reading {len(files)} files from {args.folder}", flush=True)
    seen = {}
    for path in files:
        with open(path, encoding="ascii") as handle:
            for number, line in enumerate(handle, 1):
                fields = line.split()
                try:
                    if len(fields) != 8 or fields[0] != "slot":
                        raise ValueError("expected 8 fields starting with slot")
                    slot, count = int(fields[1]), int(fields[2])
                    values = [float(field) for field in fields[3:]]
                except ValueError as error:
                    print(f"sinr_target: FAIL, {path} line {number}: {error}")
                    return 1
                if slot in seen:
                    print(f"sinr_target: FAIL, slot {slot} appears twice")
                    return 1
                seen[slot] = (count, *values)
    missing = [slot for slot in range(SLOTS) if slot not in seen]
    if missing:
        print(f"sinr_target: FAIL, {len(missing)} of {SLOTS} slots have no figures "
              f"(first {missing[:8]}), so the target cannot be judged")
        return 1

    # Mean reported SINR in dB over every beat, and the SINR measured against
    # the sent symbols over every beat, for the block and the model
    beats = sum(v[0] for v in seen.values())
    reported_dut = sum(v[1] for v in seen.values()) / beats
    reported_model = sum(v[2] for v in seen.values()) / beats
    signal = sum(v[3] for v in seen.values())
    measured_dut = 10 * math.log10(signal / sum(v[4] for v in seen.values()))
    measured_model = 10 * math.log10(signal / sum(v[5] for v in seen.values()))
    reported = reported_dut - reported_model
    measured = measured_dut - measured_model
    short = [slot for slot, v in sorted(seen.items())
             if abs((v[1] - v[2]) / v[0]) > TARGET_DB or abs(10 * math.log10(v[5] / v[4])) > TARGET_DB]
    print(f"sinr_target: {SLOTS} slots, {beats} beats")
    print(f"sinr_target: reported SINR, mean in dB: block {reported_dut:.2f} dB, model "
          f"{reported_model:.2f} dB, difference {reported:+.2f} dB")
    print(f"sinr_target: measured against the sent symbols: block {measured_dut:.2f} dB, model "
          f"{measured_model:.2f} dB, difference {measured:+.2f} dB")
    print(f"sinr_target: {len(short)} slots short of {TARGET_DB} dB on their own: {short[:20]}")
    ok = abs(reported) <= TARGET_DB and abs(measured) <= TARGET_DB
    print(f"sinr_target: {'PASS' if ok else 'FAIL'}, target within {TARGET_DB} dB of the model")
    # Exit 3 marks a missed target, apart from a run that could not be read
    return 0 if ok else 3


if __name__ == "__main__":
    sys.exit(main())
