#!/usr/bin/env python3
"""Floating-point study of the SSB half-frame timing estimators over the cell-search captures.

Reads the grids that dv/model/cellsearch_export.sv writes for the captures of the
top-level cellsearch test and runs, in real arithmetic, the timing estimator of
SSB detection and the one it replaced. Every SSB whose PSS lies in the search
window counts; the first one of a capture stands for the capture.
"""

import argparse
import sys

import numpy as np

BAND = np.arange(240) - 120
CENTRE = np.arange(56, 183)


def load(path):
    captures = []
    capture = ssb = None
    with open(path) as handle:
        for line in handle:
            f = line.split()
            if f[0] == "capture":
                capture = dict(n=int(f[1]), mu=int(f[2]), nid=int(f[5]), delay=float(f[9]),
                               sinr=float(f[10]), ssbs=[])
            elif f[0] == "ssb":
                ssb = dict(index=int(f[1]), in_window=int(f[3]), advance=int(f[4]),
                           y=np.zeros((4, 2, 240), complex), g=np.zeros((4, 240), complex))
                capture["ssbs"].append(ssb)
            elif f[0] == "y":
                s, a, k = int(f[1]), int(f[2]), int(f[3])
                ssb["y"][s, a, k] = float(f[4]) + 1j * float(f[5])
                ssb["g"][s, k] = float(f[6]) + 1j * float(f[7])
            elif f[0] == "end":
                captures.append(capture)
    return captures


def smooth(h, half, scale):
    """Centred sum of 2 half + 1 references over scale; band edges keep their value."""
    out = h.copy()
    for n in range(half, len(h) - half):
        out[n] = h[n - half:n + half + 1].sum() / scale
    return out


def estimate(ssb, nid, mu, new):
    """Delay of the channel after the window start, in SSB samples."""
    r = 8 if mu == 0 else 4
    advance = ssb["advance"] / r
    ramp = advance if new else 0.0
    fine = 32 if mu == 0 else 16
    half, scale = (7, 16) if new else (3, 8)
    coarse_sum = fine_sum = 0
    for s in (0, 2):
        for a in range(2):
            h = ssb["y"][s, a, CENTRE] * np.conj(ssb["g"][s, CENTRE])
            h = smooth(h * np.exp(2j * np.pi * BAND[CENTRE] * ramp / 256), half, scale)
            coarse_sum += (h[:-8] * np.conj(h[8:])).sum()
            fine_sum += (h[:-fine] * np.conj(h[fine:])).sum()
    angle_fine = np.angle(fine_sum)
    if mu == 0:
        group = 7 if new else 2
        dmrs_sum = 0
        for s in (1, 3):
            for a in range(2):
                k = np.arange(nid % 4, 240, 4)
                ls = ssb["y"][s, a, k] * np.conj(ssb["g"][s, k])
                ls *= np.exp(2j * np.pi * BAND[k] * ramp / 256)
                u = np.convolve(ls, np.ones(group), "valid")
                dmrs_sum += (u[:-8] * np.conj(u[8:])).sum()
        share = 0.75 if new else 0.5
        angle_fine += share * np.angle(np.exp(1j * (np.angle(dmrs_sum) - angle_fine)))
    period = 256 / fine
    tau_fine = np.angle(np.exp(1j * angle_fine)) / (2 * np.pi) * period
    tau_coarse = np.angle(coarse_sum) / (2 * np.pi) * 32
    return ramp + tau_fine + np.round((tau_coarse - tau_fine) / period) * period


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("grids", help="cellsearch_grids.txt of cellsearch_export")
    args = parser.parse_args()
    captures = load(args.grids)
    if len(captures) != 100:
        print(f"cellsearch_timing: FAIL, {len(captures)} captures in {args.grids}, expected 100")
        return 1
    for new, name in ((False, "PSS and SSS lag products with the DMRS slope averaged (before)"),
                      (True, "window ramp removed, 15-term smoothing, 7-term DMRS groups, 3/4 share")):
        errors, misses = [], []
        for c in captures:
            r = 8 if c["mu"] == 0 else 4
            first = None
            for ssb in c["ssbs"]:
                if not ssb["in_window"]:
                    continue
                error = (estimate(ssb, c["nid"], c["mu"], new) * r - ssb["advance"] - c["delay"])
                errors.append(error)
                if first is None:
                    first = error
            if abs(first) > 2.0:
                misses.append(f"{c['n']} ({first:+.1f} at {c['sinr']:.1f} dB)")
        errors = np.array(errors)
        print(f"cellsearch_timing: {name}")
        print(f"  {len(errors)} SSBs: rms error {np.sqrt(np.mean(errors ** 2)):.2f} samples, "
              f"{np.mean(np.abs(errors) > 2.0) * 100:.1f} % beyond 2 samples")
        print(f"  first SSB of each capture beyond 2 samples: {len(misses)} of {len(captures)}: "
              + ", ".join(misses))
    return 0


if __name__ == "__main__":
    sys.exit(main())
