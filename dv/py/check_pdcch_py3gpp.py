#!/usr/bin/env python3
"""Compare the model's PDCCH DMRS with py3gpp's pseudo-random sequence.

Reads pdcch_dmrs.txt written by the PDCCH export program: per CORESET symbol
the slot, symbol, N_ID, CRB0, RB0, NRB and carrier NRB, then for every DMRS
RE its subcarrier and the signs of the receiver model's r(m) and of the
transmitter's grid value. The reference follows TS 38.211 section 7.4.1.3:
c_init = (2^17 (14 n_s + l + 1)(2 N_ID + 1) + 2 N_ID) mod 2^31, r(m) from
nrPRBS through QPSK modulation, and subcarrier 12 n + 4 k' + 1 of the CORESET's
RB n carrying r(3 (CRB0 + n) + k'), counted from common RB 0.
"""

import os
import sys

import numpy as np
from py3gpp.nrPRBS import nrPRBS
from py3gpp.nrSymbolModulate import nrSymbolModulate


def reference(slot, sym, nid, crb0, rb0, nrb):
    cinit = ((1 << 17) * (14 * slot + sym + 1) * (2 * nid + 1) + 2 * nid) % (1 << 31)
    last = 3 * (crb0 + rb0 + nrb)
    bits = np.asarray(nrPRBS(cinit, 2 * last), dtype=int)
    symbols = nrSymbolModulate(bits, "QPSK")
    res = []
    for rb in range(rb0, rb0 + nrb):
        for kp in range(3):
            value = symbols[3 * (crb0 + rb) + kp]
            res.append((12 * rb + 4 * kp + 1, int(np.sign(value.real)), int(np.sign(value.imag))))
    return res


def main():
    if len(sys.argv) != 2:
        print("usage: check_pdcch_py3gpp.py <export folder>")
        return 2
    path = os.path.join(sys.argv[1], "pdcch_dmrs.txt")
    failures = 0
    cases = 0
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            fields = [int(f) for f in line.split()]
            if not fields:
                continue
            slot, sym, nid, crb0, rb0, nrb, _ = fields[:7]
            values = fields[7:]
            if len(values) != 5 * 3 * nrb:
                print(f"FAIL line {number}: {len(values) // 5} DMRS REs, expected {3 * nrb}")
                failures += 1
                continue
            cases += 1
            want = reference(slot, sym, nid, crb0, rb0, nrb)
            for n, (k, s_re, s_im) in enumerate(want):
                got = values[5 * n:5 * n + 5]
                if got[0] != k or got[1:3] != [s_re, s_im] or got[3:5] != [s_re, s_im]:
                    print(f"FAIL line {number} (slot {slot} symbol {sym} N_ID {nid} CRB0 {crb0} "
                          f"RB0 {rb0}): DMRS RE {n} model {got}, py3gpp subcarrier {k} "
                          f"signs {s_re} {s_im}")
                    failures += 1
                    break
    if cases == 0:
        print(f"FAIL {path} holds no case")
        return 1
    print(f"pdcch: {cases} CORESET symbols compared, {failures} mismatches")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
