#!/usr/bin/env python3
"""Compare the SSB model's export with py3gpp and a NumPy receiver."""

import argparse
import os
import sys

try:
    import numpy as np
except ImportError as error:
    print(f"FAIL  NumPy cannot be imported: {error}")
    sys.exit(1)
try:
    from py3gpp import (nrCarrierConfig, nrOFDMModulate, nrPBCHDMRS, nrPBCHDMRSIndices,
                        nrPBCHIndices, nrPSS, nrPSSIndices, nrSSS, nrSSSIndices)
except ImportError as error:
    print(f"FAIL  py3gpp cannot be imported: {error}")
    sys.exit(1)

FS = 30720000
HALF_FRAME = 153600
failures = []


class ParseError(Exception):
    pass


def report(name, ok, detail):
    print(f"{'PASS' if ok else 'FAIL'}  {name}: {detail}")
    if not ok:
        failures.append(name)


def read_lines(folder, name):
    path = os.path.join(folder, name)
    if not os.path.isfile(path):
        raise ParseError(f"{name} is missing")
    with open(path) as handle:
        lines = [line.split() for line in handle if line.strip()]
    if not lines:
        raise ParseError(f"{name} is empty")
    return lines


def reference_grid(cell_id, issb):
    """Column-major 240 x 4 SSB grid of py3gpp without the PBCH data."""
    grid = np.zeros(960, dtype=complex)
    grid[nrPSSIndices()] = nrPSS(cell_id % 3)
    grid[nrSSSIndices()] = nrSSS(cell_id)
    grid[nrPBCHDMRSIndices(cell_id)] = nrPBCHDMRS(cell_id, issb)
    return grid


def check_grid(folder):
    lines = read_lines(folder, "ssb_grid.txt")
    worst = 0.0
    bad_pbch = 0
    for fields in lines:
        if len(fields) != 2 + 2 * 960:
            raise ParseError("ssb_grid.txt: expected 1922 fields per line")
        cell_id, issb = int(fields[0]), int(fields[1])
        values = np.array([float(v) for v in fields[2:]])
        model = values[0::2] + 1j * values[1::2]
        reference = reference_grid(cell_id, issb)
        pbch = nrPBCHIndices(cell_id)
        others = np.setdiff1d(np.arange(960), pbch)
        worst = max(worst, float(np.max(np.abs(model[others] - reference[others]))))
        # PBCH data is random QPSK at exactly the PBCH positions
        qpsk = np.abs(np.abs(model[pbch].real) - 1 / np.sqrt(2)) + np.abs(np.abs(model[pbch].imag) - 1 / np.sqrt(2))
        bad_pbch += int(np.sum(qpsk > 1e-6))
    report("SSB grid", worst < 1e-6 and bad_pbch == 0,
           f"{len(lines)} grids against nrPSS, nrSSS, nrPBCHDMRS and their index functions, "
           f"largest error {worst:.2e}, {bad_pbch} PBCH REs not QPSK")


def cp_pattern(mu):
    """CP lengths of one slot at 30.72 Msps, from nrOFDMModulate."""
    carrier = nrCarrierConfig(NSizeGrid=20, SubcarrierSpacing=15 * 2**mu)
    grid = np.zeros((240, 14), dtype=complex)
    _, info = nrOFDMModulate(carrier, grid, SampleRate=FS, initialNSlot=0)
    return [int(v) for v in info["CyclicPrefixLengths"]]


def symbol_starts(mu, count):
    """First CP sample of every symbol of a half frame."""
    pattern = cp_pattern(mu)
    nfft = 2048 >> mu
    starts = []
    pos = 0
    for n in range(count):
        starts.append(pos)
        pos += pattern[n % 14] + nfft
    return starts, pattern


def first_symbols(ssb_case, lmax):
    """TS 38.213 section 4.1 for carriers up to 3 GHz (L 4) and 3 to 6 GHz (L 8)."""
    if ssb_case == 1:
        return [base + 28 * n for n in range(lmax // 4) for base in (4, 8, 16, 20)]
    return [base + 14 * n for n in range(lmax // 2) for base in (2, 8)]


def check_timing(folder):
    lines = read_lines(folder, "ssb_timing.txt")
    bad = 0
    seen = set()
    for fields in lines:
        if len(fields) != 13:
            raise ParseError("ssb_timing.txt: expected 13 fields per line")
        mu, ssb_case, l8, i, first, start, u0, u1, u2, u3, span, bar0, bar1 = (int(v) for v in fields)
        lmax = 8 if l8 else 4
        seen.add((ssb_case, l8))
        starts, pattern = symbol_starts(mu, 80)
        expect_first = first_symbols(ssb_case, lmax)[i]
        useful = [starts[expect_first + s] + pattern[(expect_first + s) % 14] for s in range(4)]
        expected = [expect_first, starts[expect_first]] + useful + [starts[expect_first + 4] - starts[expect_first]]
        expected += [i if l8 else i + 0, i if l8 else i + 4]
        model = [first, start, u0, u1, u2, u3, span, bar0, bar1]
        if model != expected:
            bad += 1
            print(f"      case {ssb_case} L{lmax} SSB {i}: model {model}, expected {expected}")
        if starts[expect_first + 4] > HALF_FRAME:
            bad += 1
    report("SSB burst timing", bad == 0 and len(seen) == 6,
           f"{len(lines)} SSBs of cases A, B, C with L 4 and 8 against TS 38.213 section 4.1 "
           f"and nrOFDMModulate CP lengths, {bad} differ")


def numpy_wave(grid, mu, first, shift):
    """Direct sum of the SSB's subcarriers, phase restarted at every useful part."""
    nfft = 2048 >> mu
    scs = 15000 * 2**mu
    starts, pattern = symbol_starts(mu, first + 5)
    out = []
    for s in range(4):
        cp = pattern[(first + s) % 14]
        m = np.arange(-cp, nfft)
        freq = 7500 * shift + (np.arange(240) - 120) * scs
        column = grid[s * 240:(s + 1) * 240]
        out.append(np.exp(2j * np.pi * np.outer(m, freq) / FS) @ column / np.sqrt(nfft))
    return np.concatenate(out)


def py3gpp_wave(grid, mu, first, shift):
    """The same SSB placed in a carrier grid and modulated by nrOFDMModulate."""
    nrb = 60 >> mu
    nfft = 2048 >> mu
    bins = shift * 7500 // (15000 * 2**mu)
    carrier = nrCarrierConfig(NSizeGrid=nrb, SubcarrierSpacing=15 * 2**mu)
    slot = np.zeros((12 * nrb, 14), dtype=complex)
    l0 = first % 14
    for s in range(4):
        rows = 6 * nrb + bins + np.arange(240) - 120
        slot[rows, l0 + s] = grid[s * 240:(s + 1) * 240]
    wave, _ = nrOFDMModulate(carrier, slot, SampleRate=FS, initialNSlot=0)
    starts, _ = symbol_starts(mu, 15)
    return wave[starts[l0]:starts[l0 + 4]] * np.sqrt(nfft)


def check_wave(folder):
    lines = read_lines(folder, "ssb_wave.txt")
    cases = []
    for fields in lines:
        if fields[0] == "case":
            cases.append({"head": [int(v) for v in fields[1:]], "g": [], "w": []})
        elif fields[0] in ("g", "w") and cases:
            cases[-1][fields[0]].append(complex(float(fields[1]), float(fields[2])))
        else:
            raise ParseError(f"ssb_wave.txt: unexpected line {fields[:3]}")
    if len(cases) != 4:
        raise ParseError(f"ssb_wave.txt: {len(cases)} cases, expected 4")
    for case in cases:
        mu, ssb_case, shift, cell_id, index, start, length = case["head"]
        grid = np.array(case["g"])
        model = np.array(case["w"])
        if len(grid) != 960 or len(model) != length:
            raise ParseError("ssb_wave.txt: grid or waveform of the wrong length")
        first = first_symbols(ssb_case, 4)[index]
        rms = np.sqrt(np.mean(np.abs(model) ** 2))
        error = np.max(np.abs(model - numpy_wave(grid, mu, first, shift))) / rms
        detail = f"{15 * 2**mu} kHz SSB, shift {shift}: NumPy sum {error:.1e} of RMS"
        ok = error < 1e-6
        if (shift * 7500) % (15000 * 2**mu) == 0:
            error = np.max(np.abs(model - py3gpp_wave(grid, mu, first, shift))) / rms
            detail += f", nrOFDMModulate {error:.1e} of RMS"
            ok = ok and error < 1e-6
        report("SSB waveform", ok, detail)


def parse_captures(folder):
    captures = []
    for fields in read_lines(folder, "ssb_capture.txt"):
        tag = fields[0]
        if tag == "capture":
            head = fields[1:]
            captures.append({"mu": int(head[0]), "case": int(head[1]), "shift": int(head[2]),
                             "cell": int(head[3]), "issb": int(head[4]), "hf": int(head[5]),
                             "scale": float(head[6]), "noise_var": float(head[7]),
                             "rsrp": float(head[8]), "sinr": float(head[9]),
                             "delay": float(head[10]), "path": [], "fir": [[], []], "x": {},
                             "useful": {}, "y": {}, "noise": {}, "pbch": [], "closed": False})
            continue
        if not captures:
            raise ParseError("ssb_capture.txt: data before the first capture line")
        c = captures[-1]
        if tag == "path":
            c["path"].append((int(fields[1]), float(fields[2]), complex(float(fields[3]), float(fields[4]))))
        elif tag == "fir":
            c["fir"][int(fields[1])].append(complex(float(fields[2]), float(fields[3])))
        elif tag == "x":
            v = [float(f) for f in fields[2:6]]
            c["x"][int(fields[1])] = (complex(v[0], v[1]), complex(v[2], v[3]))
        elif tag == "useful":
            c["useful"][int(fields[1])] = int(fields[2])
        elif tag == "y":
            c["y"][(int(fields[1]), int(fields[2]), int(fields[3]))] = complex(float(fields[4]), float(fields[5]))
        elif tag == "noise":
            c["noise"][int(fields[1])] = float(fields[2])
        elif tag == "pbch":
            v = [float(f) for f in fields[3:]]
            c["pbch"].append((int(fields[1]), int(fields[2]), v))
        elif tag == "end":
            c["closed"] = True
        else:
            raise ParseError(f"ssb_capture.txt: unknown line {tag}")
    if len(captures) != 4 or not all(c["closed"] for c in captures):
        raise ParseError("ssb_capture.txt: expected 4 complete captures")
    return captures


# Half-band coefficients of the specification's SSB transform at odd offsets 1, 3, 5, ...
HB1 = np.array([75, -12]) / 256
HB2 = np.array([5200, -1696, 988, -664, 483, -356, 267, -202, 150, -108, 76, -87]) / 16384


def half_band(pairs, spacing):
    """Symmetric half-band taps with centre 1/2, spaced for the 30.72 Msps stream."""
    taps = np.zeros(4 * len(pairs) - 1)
    centre = 2 * len(pairs) - 1
    taps[centre] = 0.5
    taps[centre + 1::2] = pairs
    taps[centre - 1::-2] = pairs
    spaced = np.zeros((len(taps) - 1) * spacing + 1)
    spaced[::spacing] = taps
    return spaced


def cascade(mu):
    """The chain as one filter on the 30.72 Msps stream: 99 taps at 30 kHz, 283 at 15 kHz."""
    g = np.convolve(half_band(HB1, 1), half_band(HB2, 2))
    if mu == 0:
        g = np.convolve(g, half_band(HB2, 4))
    return g


def numpy_transform(c, ant, s):
    """256-point transform of the chain's output at every D-th pair from the useful part."""
    mu = c["mu"]
    d = 8 >> mu
    g = cascade(mu)
    reach = (len(g) - 1) // 2
    first = c["useful"][s]
    m = np.arange(-reach, 255 * d + reach + 1)
    x = np.array([c["x"][first + i][ant] for i in m])
    x = x * np.exp(-2j * np.pi * c["shift"] * m / 4096)
    stream = np.convolve(x, g, mode="valid")[::d]
    return np.fft.fft(stream)[(np.arange(240) - 120) % 256]


def chain_response(mu, nu):
    """Response of the cascade at nu cycles per 30.72 Msps sample."""
    g = cascade(mu)
    q = np.arange(len(g)) - (len(g) - 1) // 2
    return np.exp(-2j * np.pi * np.outer(nu, q)) @ g


def check_capture(c, number):
    mu = c["mu"]
    label = f"capture {number} ({15 * 2**mu} kHz, shift {c['shift']}, SNR {'40' if number < 2 else '6'} dB)"
    y = {}
    worst = 0.0
    for a in range(2):
        for s in range(4):
            y[a, s] = numpy_transform(c, a, s)
            model = np.array([c["y"][a, s, k] for k in range(240)])
            worst = max(worst, float(np.max(np.abs(model - y[a, s]) / (np.max(np.abs(y[a, s])) + 1e-30))))
    report("SSB transform", worst < 1e-6, f"{label}: NumPy half-band cascade and DFT, largest error {worst:.1e} of peak")

    # PBCH REs, estimates and noise from the specification's definitions
    cell_id, issb = c["cell"], c["issb"]
    dmrs_idx = nrPBCHDMRSIndices(cell_id)
    dmrs = dict(zip(dmrs_idx, nrPBCHDMRS(cell_id, issb)))
    pbch_idx = nrPBCHIndices(cell_id)
    expected = []
    noise = {}
    for s in (1, 2, 3):
        h = {}
        sq = []
        for a in range(2):
            ls = {k: y[a, s][k] * np.conj(dmrs[s * 240 + k]) for k in range(240) if s * 240 + k in dmrs}
            for rb in range(20):
                group = [ls[k] for k in ls if k // 12 == rb]
                if group:
                    mean = np.mean(group)
                    h[a, rb] = mean
                    sq += [abs(v - mean) ** 2 for v in group]
        noise[s] = 1.5 * np.mean(sq)
        for index in sorted(i for i in pbch_idx if i // 240 == s):
            k = index % 240
            expected.append((s, k, [y[0, s][k], y[1, s][k], h[0, k // 12], h[1, k // 12]]))
    order_ok = [(s, k) for s, k, _ in c["pbch"]] == [(s, k) for s, k, _ in expected]
    worst = 0.0
    scale = max(abs(v) for _, _, vals in expected for v in vals)
    if order_ok:
        for (_, _, m), (_, _, e) in zip(c["pbch"], expected):
            model = [complex(m[2 * i], m[2 * i + 1]) for i in range(4)]
            worst = max(worst, max(abs(p - q) for p, q in zip(model, e)) / scale)
    noise_err = max(abs(c["noise"][s] - noise[s]) / noise[s] for s in (1, 2, 3))
    report("PBCH REs and estimates", order_ok and len(expected) == 432 and worst < 1e-6 and noise_err < 1e-6,
           f"{label}: {len(c['pbch'])} REs in the order of nrPBCHIndices, largest error {worst:.1e}, "
           f"noise variance {noise_err:.1e} relative")

    # Truth: mean delay, RSRP and SINR from the exported channel
    paths = c["path"]
    power = [abs(g) ** 2 for _, _, g in paths]
    delay = sum(p * d for p, (_, d, _) in zip(power, paths)) / sum(power)
    nfft = 2048 >> mu
    freq = 7500 * c["shift"] + (np.arange(56, 183) - 120) * 15000 * 2**mu
    resp = []
    for a in range(2):
        fir = np.array(c["fir"][a])
        resp.append(np.exp(-2j * np.pi * np.outer(freq, np.arange(len(fir))) / FS) @ fir)
    # The chain's gain on the signal at each SSS RE, and on white noise with its aliases
    d = 8 >> mu
    sub = (np.arange(56, 183) - 120) / 256
    chain = np.abs(chain_response(mu, sub / d)) ** 2
    gain = np.mean(np.abs(np.concatenate(resp)) ** 2 * np.tile(chain, 2))
    noise_gain = np.mean(sum(np.abs(chain_response(mu, (sub + k) / d)) ** 2 for k in range(d)))
    rsrp = 256 * (c["scale"] / np.sqrt(nfft)) ** 2 * gain
    sinr = gain / (c["noise_var"] * noise_gain)
    # The model transforms the cell through the chain, whose reach beyond the
    # CP takes in a little of the neighbouring symbols
    ok = abs(delay - c["delay"]) < 1e-6 and abs(rsrp / c["rsrp"] - 1) < 3e-3 and abs(sinr / c["sinr"] - 1) < 3e-3
    report("SSB truth", ok, f"{label}: mean delay {delay:.3f} (model {c['delay']:.3f}), "
           f"RSRP {rsrp:.2f} (model {c['rsrp']:.2f}), SINR {10 * np.log10(sinr):.2f} dB "
           f"(model {10 * np.log10(c['sinr']):.2f} dB)")

    # The truth's units against what the received SSB shows
    empty = [y[a, 0][k] for a in range(2) for k in list(range(0, 56)) + list(range(183, 240))]
    noise_re = np.mean(np.abs(empty) ** 2) / 256
    sss = np.concatenate([y[a, 2][56:183] for a in range(2)])
    signal = np.mean(np.abs(sss) ** 2) / 256 - noise_re
    rsrp_db = 10 * np.log10(signal / c["rsrp"])
    sinr_db = 10 * np.log10(signal / noise_re) - 10 * np.log10(c["sinr"])
    limit = 0.3 if number < 2 else 1.0
    report("SSB truth against the received SSB", abs(rsrp_db) < limit and (number < 2 or abs(sinr_db) < 1.5),
           f"{label}: measured RSRP {rsrp_db:+.2f} dB and SINR {sinr_db:+.2f} dB from the truth")

    # At 40 dB every PBCH RE equalizes to its transmitted QPSK symbol
    if number < 2:
        wrong = 0
        for _, _, m in c["pbch"]:
            ys = [complex(m[0], m[1]), complex(m[2], m[3])]
            hs = [complex(m[4], m[5]), complex(m[6], m[7])]
            z = sum(np.conj(h) * v for h, v in zip(hs, ys)) / sum(abs(h) ** 2 for h in hs)
            tx = complex(m[8], m[9])
            wrong += int(np.sign(z.real) != np.sign(tx.real) or np.sign(z.imag) != np.sign(tx.imag))
        report("PBCH loopback", wrong == 0, f"{label}: {wrong} of {len(c['pbch'])} REs decided wrongly")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", help="output folder of ssb_export")
    args = parser.parse_args()
    try:
        check_grid(args.folder)
        check_timing(args.folder)
        check_wave(args.folder)
        for number, capture in enumerate(parse_captures(args.folder)):
            check_capture(capture, number)
    except (ParseError, ValueError, KeyError, IndexError) as error:
        print(f"FAIL  export unreadable: {error}")
        return 1
    if failures:
        print(f"check_ssb_py3gpp: {len(failures)} checks failed")
        return 1
    print("check_ssb_py3gpp: every check passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
