#!/usr/bin/env python3
"""Frequency loop noise at symbol level, against the scatter of one CP measurement

The loop follows the specification's rules (Tracking, Loops) with the CP
correlation of every symbol applied in the next symbol and the DMRS phase of
symbols 2 and 11 applied two symbols after symbol 11. Frequencies are in units
of the RMS scatter of one CP measurement, sigma_1. The DMRS phase scatters by
DMRS_SIGMA of that. Each slot draws a channel power: a gamma law of shape 6 for
a channel with several paths across the band, or the mean power of a flat
Rayleigh channel on two antennas for one path. The CP and DMRS scatter of a
slot grow with one over the root of that power.
"""

import argparse

import numpy as np

DMRS_SIGMA = 1.0 / 30.0
LOCK_THRESHOLD = 2.0
SYMBOLS = 14
DMRS = (2, 11)


def run(slots, kf_p, kf_i, kf_l, one_path, seed):
    rng = np.random.default_rng(seed)
    loop_freq = 0.0
    drift = 0.0
    published = 0.0
    locked = False
    waiting = []
    errors = np.zeros(slots * SYMBOLS)
    symbol = 0
    for _ in range(slots):
        if one_path:
            h = rng.normal(size=2) + 1j * rng.normal(size=2)
            power = np.sum(np.abs(h) ** 2) / 4.0
        else:
            power = rng.gamma(6.0, 1.0 / 6.0)
        scale = 1.0 / np.sqrt(max(power, 0.02))
        slot_errors = []
        for index in range(SYMBOLS):
            error = -published
            errors[symbol] = error
            slot_errors.append(error)
            waiting.append((symbol + 1, error + rng.normal() * scale, False))
            if index == DMRS[1]:
                mean = np.mean(slot_errors[DMRS[0]:DMRS[1]])
                waiting.append((symbol + 2, mean + rng.normal() * scale * DMRS_SIGMA, True))

            # Apply the measurements due in this symbol
            later = []
            for due, value, reference in waiting:
                if due > symbol:
                    later.append((due, value, reference))
                    continue
                if not locked:
                    shift_p, shift_i = kf_p, kf_i
                elif reference:
                    boost = min(kf_l, kf_p)
                    shift_p, shift_i = kf_p - boost, max(kf_i - boost, 0)
                else:
                    shift_p, shift_i = kf_p + kf_l, kf_i + kf_l
                if reference:
                    locked = abs(value) < LOCK_THRESHOLD
                loop_freq += value / 2.0 ** shift_p
                drift += value / 2.0 ** shift_i
            waiting = later

            # Symbol end: publish, then add the drift
            published = loop_freq
            loop_freq += drift
            symbol += 1
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--slots", type=int, default=3000)
    parser.add_argument("--settle", type=int, default=10)
    args = parser.parse_args()
    print("KF_P KF_I KF_L | RMS, several paths | RMS, one path | largest, one path")
    for kf_p, kf_i, kf_l in ((3, 8, 0), (3, 8, 2), (3, 8, 3), (2, 6, 0), (2, 6, 3)):
        row = []
        for one_path in (False, True):
            errors = run(args.slots, kf_p, kf_i, kf_l, one_path, seed=1)[args.settle * SYMBOLS:]
            row.append(np.sqrt(np.mean(errors ** 2)))
            if one_path:
                row.append(np.max(np.abs(errors)))
        print(f"{kf_p:4d} {kf_i:4d} {kf_l:4d} | {row[0]:18.3f} | {row[1]:13.3f} | {row[2]:17.2f}",
              flush=True)


if __name__ == "__main__":
    main()
