#!/usr/bin/env python3
"""Reference model cross-check against py3gpp and NumPy."""

import argparse
import math
import os
import sys

try:
    import numpy as np
except ImportError as error:
    print(f"FAIL  NumPy cannot be imported: {error}")
    sys.exit(1)

try:
    from py3gpp import (nrCarrierConfig, nrOFDMDemodulate, nrOFDMModulate, nrPBCHDMRS,
                        nrPRBS, nrPSS, nrSSS, nrSymbolModulate)
except ImportError as error:
    print(f"FAIL  py3gpp cannot be imported: {error}")
    sys.exit(1)

FS = 30.72e6
FAILURES = []


class ParseError(Exception):
    pass


def report(name, ok, detail):
    print(f"{'PASS' if ok else 'FAIL'}  {name}: {detail}", flush=True)
    if not ok:
        FAILURES.append(name)


def read_lines(folder, name):
    path = os.path.join(folder, name)
    if not os.path.isfile(path):
        raise ParseError(f"{name} is missing")
    with open(path, encoding="ascii") as handle:
        lines = [line.split() for line in handle if line.strip()]
    if not lines:
        raise ParseError(f"{name} is empty")
    return lines


def numbers(fields, kind, name, count=None):
    try:
        values = [kind(field) for field in fields]
    except ValueError as error:
        raise ParseError(f"{name}: cannot parse {' '.join(fields)[:80]}: {error}") from error
    if count is not None and len(values) != count:
        raise ParseError(f"{name}: expected {count} fields, found {len(values)}")
    return values


# Sequences


def check_gold(folder):
    lines = read_lines(folder, "gold.txt")
    worst = 0
    for fields in lines:
        if len(fields) != 4:
            raise ParseError("gold.txt: expected 4 fields per line")
        c_init, first, count = numbers(fields[:3], int, "gold.txt")
        model = np.array([int(ch) for ch in fields[3]], dtype=int)
        if len(model) != count:
            raise ParseError(f"gold.txt: {len(model)} bits where {count} were announced")
        reference = nrPRBS(c_init, first + count)[first:].astype(int)
        worst = max(worst, int(np.sum(model != reference)))
    report("Gold sequence", worst == 0,
           f"{len(lines)} sequences against nrPRBS, most differing bits {worst}")


def check_dmrs_cinit(folder):
    lines = read_lines(folder, "dmrs_cinit.txt")
    bad = 0
    for fields in lines:
        slot, sym, nid, nscid, model = numbers(fields, int, "dmrs_cinit.txt", 5)
        expected = ((1 << 17) * (14 * slot + sym + 1) * (2 * nid + 1) + 2 * nid + nscid) % (1 << 31)
        bad += model != expected
    report("PDSCH DMRS c_init", bad == 0, f"{len(lines)} cases, {bad} differ")


def check_pss(folder):
    lines = read_lines(folder, "pss.txt")
    bad = 0
    for fields in lines:
        values = numbers(fields, int, "pss.txt", 128)
        bad += int(np.sum(np.array(values[1:]) != nrPSS(values[0]).astype(int)))
    report("PSS", bad == 0 and len(lines) == 3, f"{len(lines)} N_ID2 values against nrPSS, {bad} differ")


def check_sss(folder):
    lines = read_lines(folder, "sss.txt")
    bad = 0
    for fields in lines:
        values = numbers(fields, int, "sss.txt", 128)
        bad += int(np.sum(np.array(values[1:]) != nrSSS(values[0]).astype(int)))
    report("SSS", bad == 0, f"{len(lines)} cell IDs against nrSSS, {bad} differ")


def check_pbch_dmrs(folder):
    lines = read_lines(folder, "pbch_dmrs.txt")
    worst = 0.0
    for fields in lines:
        values = numbers(fields, float, "pbch_dmrs.txt", 2 + 288)
        model = np.array(values[2::2]) + 1j * np.array(values[3::2])
        reference = np.asarray(nrPBCHDMRS(int(values[0]), int(values[1])))
        worst = max(worst, float(np.max(np.abs(model - reference))))
    report("PBCH DMRS", worst < 1e-6, f"{len(lines)} cell IDs against nrPBCHDMRS, largest error {worst:.2e}")


def check_qam(folder):
    lines = read_lines(folder, "qam.txt")
    worst = 0.0
    names = {2: "qpsk", 4: "16qam", 6: "64qam"}
    for fields in lines:
        qm, value = numbers(fields[:2], int, "qam.txt")
        re_part, im_part = numbers(fields[2:], float, "qam.txt", 2)
        if qm not in names:
            raise ParseError(f"qam.txt: unknown modulation order {qm}")
        bits = np.array([(value >> bit) & 1 for bit in range(qm)])
        reference = np.asarray(nrSymbolModulate(bits, names[qm]))[0]
        worst = max(worst, abs(complex(re_part, im_part) - reference))
    report("Modulation mapper", worst < 1e-6 and len(lines) == 84,
           f"{len(lines)} points against nrSymbolModulate, largest error {worst:.2e}")


# Numerology and OFDM


def py3gpp_cp_lengths(mu):
    carrier = nrCarrierConfig(NSizeGrid=24, SubcarrierSpacing=15 * 2**mu)
    grid = np.zeros((12 * 24, 14), dtype=complex)
    _, info = nrOFDMModulate(carrier, grid, SampleRate=FS, initialNSlot=0)
    return info, carrier


def check_numerology(folder):
    lines = read_lines(folder, "numerology.txt")
    bad = []
    seen = 0
    for fields in lines:
        if fields[0] == "slot":
            mu, nfft, slot_len, slots = numbers(fields[1:], int, "numerology.txt", 4)
            info, carrier = py3gpp_cp_lengths(mu)
            if nfft != info["Nfft"]:
                bad.append(f"mu {mu} N {nfft} vs {info['Nfft']}")
            if slot_len != int(np.sum(info["SymbolLengths"])):
                bad.append(f"mu {mu} slot length {slot_len}")
            if slots != carrier.SlotsPerFrame:
                bad.append(f"mu {mu} slots per frame {slots}")
        elif fields[0] == "cp":
            mu, sym, cp, start = numbers(fields[1:], int, "numerology.txt", 4)
            info, _ = py3gpp_cp_lengths(mu)
            if cp != int(info["CyclicPrefixLengths"][sym]):
                bad.append(f"mu {mu} symbol {sym} CP {cp} vs {info['CyclicPrefixLengths'][sym]}")
            if start != int(np.sum(info["SymbolLengths"][:sym])):
                bad.append(f"mu {mu} symbol {sym} start {start}")
            seen += 1
        else:
            raise ParseError(f"numerology.txt: unknown line {fields[0]}")
    report("CP lengths and symbol starts", not bad and seen == 28,
           f"{seen} symbols of both numerologies against nrOFDMModulate" +
           (f", differences: {'; '.join(bad[:4])}" if bad else ""))


def read_grid(folder, name):
    lines = read_lines(folder, name)
    if lines[0][0] != "carrier":
        raise ParseError(f"{name}: first line must name the carrier")
    mu, nrb, win = numbers(lines[0][1:], int, name, 3)
    values = {}
    for fields in lines[1:]:
        index = numbers(fields[:-2], int, name)
        re_part, im_part = numbers(fields[-2:], float, name, 2)
        values[tuple(index)] = complex(re_part, im_part)
    return mu, nrb, win, values


def check_ofdm(folder, mu_name):
    mu, nrb, win, grid_values = read_grid(folder, f"ofdm_grid_{mu_name}.txt")
    _, _, _, time_values = read_grid(folder, f"ofdm_time_{mu_name}.txt")
    _, _, _, demod_values = read_grid(folder, f"ofdm_demod_{mu_name}.txt")
    nsc = 12 * nrb
    nfft = 2048 >> mu
    grid = np.zeros((nsc, 14), dtype=complex)
    demod = np.zeros((nsc, 14), dtype=complex)
    for (sym, k), value in grid_values.items():
        grid[k, sym] = value
    for (sym, k), value in demod_values.items():
        demod[k, sym] = value
    if len(grid_values) != 14 * nsc or len(demod_values) != 14 * nsc:
        raise ParseError(f"{mu_name}: grid or demodulated grid is incomplete")
    model_time = np.array([time_values[(n,)] for n in range(len(time_values))])

    # Modulation: the model scales by 1/sqrt(N) where py3gpp's IFFT uses 1/N
    carrier = nrCarrierConfig(NSizeGrid=nrb, SubcarrierSpacing=15 * 2**mu)
    waveform, info = nrOFDMModulate(carrier, grid, SampleRate=FS, initialNSlot=0)
    if len(waveform) != len(model_time):
        report(f"OFDM modulation {mu_name}", False,
               f"model slot has {len(model_time)} samples, py3gpp {len(waveform)}")
        return
    reference = waveform * math.sqrt(nfft)
    error = float(np.max(np.abs(model_time - reference)) / np.sqrt(np.mean(np.abs(reference) ** 2)))
    report(f"OFDM modulation {mu_name}", error < 1e-6,
           f"{len(model_time)} samples, {nrb} RB, against nrOFDMModulate, largest error {error:.2e} of rms")

    # Demodulation: py3gpp per symbol with the same window. py3gpp takes the
    # window advance out like the specification does.
    starts = np.concatenate(([0], np.cumsum(info["SymbolLengths"])))
    worst = 0.0
    worst_grid = 0.0
    for sym in range(14):
        cp = int(info["CyclicPrefixLengths"][sym])
        segment = waveform[starts[sym]:starts[sym] + cp + nfft] * math.sqrt(nfft)
        column = nrOFDMDemodulate(waveform=segment, nrb=nrb, scs=15 * 2**mu, initialNSlot=sym,
                                  SampleRate=FS, CyclicPrefixFraction=(cp - win + 0.5) / cp)
        if column.shape != (nsc, 1):
            raise ParseError(f"nrOFDMDemodulate returned shape {column.shape}")
        model = demod[:, sym]
        scale = np.sqrt(np.mean(np.abs(column[:, 0]) ** 2))
        worst = max(worst, float(np.max(np.abs(model - column[:, 0])) / scale))
        worst_grid = max(worst_grid, float(np.max(np.abs(model / math.sqrt(nfft) - grid[:, sym]))))
    report(f"OFDM demodulation {mu_name}", worst < 1e-6 and worst_grid < 1e-6,
           f"14 symbols, window {win} samples into the CP, against nrOFDMDemodulate: largest error "
           f"{worst:.2e} of rms, {worst_grid:.2e} against the sent grid")


# Equalization


def check_mrc(folder):
    lines = read_lines(folder, "mrc.txt")
    worst_x = 0.0
    worst_sinr = 0.0
    for fields in lines:
        values = numbers(fields, float, "mrc.txt", 12)
        h = np.array([[values[0] + 1j * values[1]], [values[2] + 1j * values[3]]])
        y = np.array([[values[4] + 1j * values[5]], [values[6] + 1j * values[7]]])
        sigma2 = values[8]
        model_x = values[9] + 1j * values[10]
        model_sinr = values[11]

        # Unbiased MMSE of one layer, the MRC result in exact arithmetic
        weights = np.linalg.solve(h @ h.conj().T + sigma2 * np.eye(2), h)
        biased = (weights.conj().T @ y)[0, 0]
        gain = (weights.conj().T @ h)[0, 0].real
        x = biased / gain
        sinr = gain / (1.0 - gain)
        worst_x = max(worst_x, abs(model_x - x) / (1.0 + abs(x)))
        worst_sinr = max(worst_sinr, abs(model_sinr - sinr) / sinr)
    report("MRC against NumPy MMSE", worst_x < 1e-9 and worst_sinr < 1e-9,
           f"{len(lines)} random 2x1 cases, largest error x {worst_x:.2e}, SINR {worst_sinr:.2e} (relative)")


def residual_factor(taps, dmrs_type, used, own_tap):
    """Noise power of a residual over that of a despread pilot, own pilots at delta 0."""
    pilots = 3 if dmrs_type == 1 else 2
    total = 0.0
    for j in range(pilots):
        row = taps[(12 // pilots) * j, :used].copy()
        row[own_tap + j] -= 1.0
        total += float(np.sum(row**2)) / pilots
    return total


def check_wiener(folder):
    layout = {}
    coef = np.zeros(768)
    seen = 0
    for fields in read_lines(folder, "wiener.txt"):
        if fields[0] == "bias":
            number, bias, dmrs_type, used, own_tap = numbers(fields[1:], int, "wiener.txt", 5)
            layout[number] = (bias, dmrs_type, used, own_tap)
        elif fields[0] == "coef":
            addr, value = numbers(fields[1:], int, "wiener.txt", 2)
            coef[addr] = value
            seen += 1
        else:
            raise ParseError(f"wiener.txt: unknown line {fields[0]}")
    if sorted(layout) != list(range(8)) or seen != 768:
        raise ParseError("wiener.txt: biases or coefficients missing")
    sets = coef.reshape(8, 12, 8) / 1024.0
    worst_sum = float(np.max(np.abs(sets.sum(axis=2) - 1.0)))

    # Each set's bias is 2 over its residual factor; taps beyond the set's use are zero
    bad = []
    for number, (bias, dmrs_type, used, own_tap) in layout.items():
        expected = min(round(2.0 / residual_factor(sets[number], dmrs_type, used, own_tap) * 4096), 65535)
        if abs(bias - expected) > 1 or np.any(sets[number, :, used:] != 0):
            bad.append(f"set {number} bias {bias} against {expected}")
    report("Default Wiener sets", worst_sum <= 4 / 1024 and not bad,
           f"8 sets, largest deviation of a row sum from one {worst_sum * 1024:.1f}/1024, noise biases "
           f"{[layout[n][0] for n in range(8)]} recomputed from the taps" +
           (f", differences: {'; '.join(bad)}" if bad else ""))


# Independent receiver following the specification


def field(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)


def rect(word, nrb_high):
    return field(word, 6, 0), field(word, nrb_high, 8), field(word, 29, 16)


def decode_job(regs):
    job = {
        "tag": field(regs[0x100], 7, 0),
        "slot": field(regs[0x100], 12, 8),
        "pdsch": field(regs[0x104], 0, 0),
        "rects": [rect(regs[0x108], 12), rect(regs[0x10C], 14), rect(regs[0x110], 14),
                  rect(regs[0x140], 14), rect(regs[0x144], 14)],
        "alloc": regs[0x120] | regs[0x124] << 32 | regs[0x128] << 64 | field(regs[0x12C], 9, 0) << 96,
        "pdsch_sym": field(regs[0x130], 13, 0),
        "dmrs_sym": field(regs[0x130], 29, 16),
        "type": 2 if field(regs[0x134], 0, 0) else 1,
        "layers": 2 if field(regs[0x134], 1, 1) else 1,
        "ports": (field(regs[0x134], 6, 4), field(regs[0x134], 10, 8)),
        "cdm": field(regs[0x134], 13, 12),
        "nscid": field(regs[0x134], 16, 16),
        "prg": field(regs[0x134], 21, 20),
        "rbg": field(regs[0x134], 28, 24),
        "nid": field(regs[0x138], 15, 0),
        "sets": (field(regs[0x13C], 2, 0), field(regs[0x13C], 6, 4), field(regs[0x13C], 10, 8)),
    }
    return job


def ingress(pairs, dc_shift, gain, nco):
    shift = max(dc_shift, 4)
    count = len(pairs)
    out = np.zeros((2, count), dtype=complex)
    phase = (np.arange(count, dtype=object) * nco) % (1 << 32)
    rotation = np.exp(-2j * np.pi * phase.astype(float) / 2**32)
    for ant in range(2):
        for comp in range(2):
            dc = 0.0
            column = pairs[:, 2 * ant + comp].astype(float)
            values = np.empty(count)
            for n in range(count):
                values[n] = min(max(column[n] - math.floor(dc * 16 + 0.5) / 16, -32768.0), 32767.9375)
                dc += (column[n] - dc) / 2**shift
            if comp == 0:
                out[ant] += values
            else:
                out[ant] += 1j * values
    y = out * rotation[np.newaxis, :] * 2**gain / 16
    y_re = np.floor(y.real + 0.5)
    y_im = np.floor(y.imag + 0.5)
    return np.clip(y_re, -2048, 2047) + 1j * np.clip(y_im, -2048, 2047)


def gold_qpsk(c_init, count):
    bits = nrPRBS(c_init, 2 * count).astype(int)
    return ((1 - 2 * bits[0::2]) + 1j * (1 - 2 * bits[1::2])) / math.sqrt(2)


def pdsch_mask(job, nrb, sym):
    mask = np.zeros(12 * nrb, dtype=bool)
    if not (job["pdsch"] and job["pdsch_sym"] >> sym & 1):
        return mask
    for rb in range(nrb):
        if not job["alloc"] >> rb & 1:
            continue
        if any(n > 0 and m >> sym & 1 and r0 <= rb < r0 + n for r0, n, m in job["rects"]):
            continue
        for i in range(12):
            if job["dmrs_sym"] >> sym & 1:
                group = i % 2 if job["type"] == 1 else (i % 6) // 2
                if group < job["cdm"]:
                    continue
            mask[12 * rb + i] = True
    return mask


def nearest_dmrs(job, sym):
    dmrs = [d for d in range(14) if job["dmrs_sym"] >> d & 1]
    if sym in dmrs:
        return sym
    before = [d for d in dmrs if d < sym]
    after = [d for d in dmrs if d > sym]
    if not before:
        return after[0]
    if not after:
        return before[-1]
    d_p, d_n = before[-1], after[0]
    waiting = sum(1 for l in range(sym, d_n + 1) if job["pdsch_sym"] >> l & 1)
    return d_n if d_n - sym < sym - d_p and waiting <= 3 else d_p


def receiver(case):
    mu, nrb, crb0, win = case["carrier"]
    job = decode_job(case["regs"])
    coef = np.array(case["coef"], dtype=float).reshape(8, 12, 8) / 1024.0
    bias = np.array(case["bias"], dtype=float) / 4096.0
    nfft = 2048 >> mu
    nsc = 12 * nrb
    samples = ingress(case["pairs"], *case["ingress"])
    cps = [(160 if l in (0, 7) else 144) if mu == 0 else (88 if l == 0 else 72) for l in range(14)]
    starts = np.concatenate(([0], np.cumsum(np.array(cps) + nfft)))

    # Demodulation of every PDSCH symbol, window advance removed, and the FFT
    # rounding step from the largest I or Q part over all N bins
    y = {}
    step = {}
    ramp = np.exp(2j * np.pi * win * np.arange(nfft) / nfft)
    for sym in range(14):
        if job["pdsch_sym"] >> sym & 1:
            first = starts[sym] + cps[sym] - win
            spectrum = np.fft.fft(samples[:, first:first + nfft], axis=1) * ramp[np.newaxis, :]
            y[sym] = spectrum[:, (np.arange(nsc) - 6 * nrb) % nfft]
            step[sym] = max(np.max(np.abs(spectrum.real)), np.max(np.abs(spectrum.imag))) / 256

    pilots_per_rb = 3 if job["type"] == 1 else 2
    taps = 8 if job["type"] == 1 else 6
    ports = job["ports"][:job["layers"]]
    prg_size = {0: 2, 1: 4}.get(job["prg"], 0)
    allocated = [rb for rb in range(nrb) if job["alloc"] >> rb & 1]

    segments = []
    for rb in allocated:
        if segments and segments[-1][-1] == rb - 1 and not (prg_size and (crb0 + rb) % prg_size == 0):
            segments[-1].append(rb)
        else:
            segments.append([rb])

    def offset(j, port):
        delta = port // 2 if job["type"] == 1 else 2 * (port // 2)
        return (4 * j if job["type"] == 1 else 6 * j) + delta

    def subcarriers(rb, j, port):
        step_pair = 2 if job["type"] == 1 else 1
        return [12 * rb + offset(j, port), 12 * rb + offset(j, port) + step_pair]

    estimate = {}
    covariance = {}
    row_sum = np.zeros(nsc)
    groups = (nrb + job["rbg"] - 1) // job["rbg"]
    for d in range(14):
        if not job["dmrs_sym"] >> d & 1:
            continue
        c_init = ((1 << 17) * (14 * job["slot"] + d + 1) * (2 * job["nid"] + 1) + 2 * job["nid"] +
                  job["nscid"]) % (1 << 31)
        sequence = gold_qpsk(c_init, 2 * pilots_per_rb * (crb0 + nrb) + 2)
        channel = np.zeros((len(ports), 2, nsc), dtype=complex)
        sums = np.zeros((groups, 2, 2), dtype=complex)
        counts = np.zeros(groups)
        for layer, port in enumerate(ports):
            weights = np.array([1.0, -1.0 if port % 2 else 1.0])
            for segment in segments:
                pilots = []
                for rb in segment:
                    for j in range(pilots_per_rb):
                        n = pilots_per_rb * (crb0 + rb) + j
                        ref = sequence[2 * n:2 * n + 2]
                        pilots.append(0.5 * np.sum(weights * np.conj(ref) * y[d][:, subcarriers(rb, j, port)],
                                                   axis=1))
                pilots = np.array(pilots)
                total = len(pilots)
                for q, rb in enumerate(segment):
                    index = 1 if q == 0 else 2 if q == len(segment) - 1 else 0
                    chosen = job["sets"][index]
                    start = min(max(pilots_per_rb * q - 2, 0), max(total - taps, 0))
                    used = min(taps, total - start)
                    window = pilots[start:start + used]
                    for i in range(12):
                        channel[layer, :, 12 * rb + i] = coef[chosen, i, :used] @ window
                        row_sum[12 * rb + i] = float(np.sum(np.abs(coef[chosen, i, :used])))
                    for j in range(pilots_per_rb):
                        error = pilots[pilots_per_rb * q + j] - channel[layer, :, 12 * rb + offset(j, port)]
                        sums[rb // job["rbg"]] += bias[chosen] * np.outer(error, np.conj(error))
                        counts[rb // job["rbg"]] += 1
        estimate[d] = channel / math.sqrt(job["cdm"])
        covariance[d] = sums / np.maximum(counts, 1)[:, np.newaxis, np.newaxis]

    beats = []
    for sym in range(14):
        mask = pdsch_mask(job, nrb, sym)
        if not mask.any():
            continue
        d = nearest_dmrs(job, sym)
        for k in np.nonzero(mask)[0]:
            h = estimate[d][:, :, k].T
            r = covariance[d][(k // 12) // job["rbg"]]
            if job["layers"] == 1:
                power = float(np.sum(np.abs(h) ** 2))
                x = np.sum(np.conj(h[:, 0]) * y[sym][:, k]) / power
                sigma2 = float(np.trace(r).real) / 2
                beats.append((sym, int(k), 0, job["tag"], x, power / sigma2, step[sym],
                              1 / math.sqrt(power), row_sum[k], abs(x)))
                continue
            inverse = np.linalg.inv(h @ h.conj().T + r)
            nu = np.real(np.diag(h.conj().T @ inverse @ h))
            equalizer = np.diag(1 / nu) @ h.conj().T @ inverse
            x = equalizer @ y[sym][:, k]
            for layer in range(2):
                beats.append((sym, int(k), layer, job["tag"], x[layer], nu[layer] / (1 - nu[layer]),
                              step[sym], float(np.linalg.norm(equalizer[layer])), row_sum[k],
                              float(np.linalg.norm(x))))
    stages = {"ydem": y, "est": estimate, "cov": covariance, "step": step, "cdm": job["cdm"]}
    return beats, stages


def compare_stages(case, stages):
    """Largest relative differences of the demodulated grid, estimates, covariances and steps."""
    worst = {}
    for kind in ("ydem", "est"):
        error = 0.0
        scale = 0.0
        for key, values in case[kind].items():
            if kind == "ydem":
                source = stages[kind].get(key[0])
                reference = None if source is None else source[:, key[1]]
            else:
                source = stages[kind].get(key[0])
                reference = None if source is None else source[key[2], :, key[1]] * math.sqrt(stages["cdm"])
            if reference is None:
                raise ParseError(f"{kind} for symbol {key[0]} has no counterpart")
            error = max(error, float(np.max(np.abs(np.array(values) - reference))))
            scale = max(scale, float(np.max(np.abs(reference))))
        worst[kind] = error / scale if scale > 0 else error
    error = 0.0
    for (sym, group), values in case["cov"].items():
        reference = stages["cov"][sym][group]
        model = np.array([[values[0], complex(values[2], values[3])],
                          [complex(values[2], -values[3]), values[1]]])
        error = max(error, float(np.max(np.abs(model - reference))) / (float(np.abs(np.trace(reference))) + 1e-30))
    worst["cov"] = error
    error = 0.0
    for sym, value in case["step"].items():
        error = max(error, abs(value - stages["step"][sym]) / stages["step"][sym])
    worst["step"] = error
    return worst


def read_case(folder, name):
    case = {"regs": {}, "coef": [0] * 768, "bias": [None] * 8, "pairs": [], "beats": [], "ydem": {},
            "est": {}, "cov": {}, "step": {}, "truecov": {}}
    for fields in read_lines(folder, name):
        kind = fields[0]
        if kind == "carrier":
            case["carrier"] = numbers(fields[1:], int, name, 4)
        elif kind == "ingress":
            dc_shift, _, gain, nco = numbers(fields[1:], int, name, 4)
            case["ingress"] = (dc_shift, gain, nco)
        elif kind == "reg":
            addr, value = numbers(fields[1:], int, name, 2)
            case["regs"][addr] = value
        elif kind == "bias":
            number, value = numbers(fields[1:], int, name, 2)
            case["bias"][number] = value
        elif kind == "coef":
            addr, value = numbers(fields[1:], int, name, 2)
            case["coef"][addr] = value
        elif kind == "pair":
            case["pairs"].append(numbers(fields[1:], int, name, 4))
        elif kind == "ydem":
            sym, k = numbers(fields[1:3], int, name)
            values = numbers(fields[3:], float, name, 4)
            case[kind][(sym, k)] = (complex(values[0], values[1]), complex(values[2], values[3]))
        elif kind == "est":
            sym, k, layer = numbers(fields[1:4], int, name)
            values = numbers(fields[4:], float, name, 4)
            case[kind][(sym, k, layer)] = (complex(values[0], values[1]), complex(values[2], values[3]))
        elif kind == "cov":
            sym, group = numbers(fields[1:3], int, name)
            case["cov"][(sym, group)] = numbers(fields[3:], float, name, 4)
        elif kind == "truecov":
            group = numbers(fields[1:2], int, name)[0]
            case["truecov"][group] = numbers(fields[2:], float, name, 4)
        elif kind == "step":
            sym = numbers(fields[1:2], int, name)[0]
            case["step"][sym] = numbers(fields[2:], float, name, 1)[0]
        elif kind == "beat":
            sym, sc, layer, tag = numbers(fields[1:5], int, name)
            x_re, x_im, sinr, step, gain, row, norm = numbers(fields[5:], float, name, 7)
            case["beats"].append((sym, sc, layer, tag, complex(x_re, x_im), sinr, step, gain, row, norm))
        else:
            raise ParseError(f"{name}: unknown line {kind}")
    for key in ("carrier", "ingress"):
        if key not in case:
            raise ParseError(f"{name}: no {key} line")
    if None in case["bias"]:
        raise ParseError(f"{name}: a noise bias line is missing")
    if not case["pairs"] or not case["beats"] or not case["cov"] or not case["step"]:
        raise ParseError(f"{name}: no samples, beats, covariances or FFT steps")
    case["pairs"] = np.array(case["pairs"])
    return case


def check_receiver(folder, name):
    case = read_case(folder, name)
    reference, stages = receiver(case)
    worst = compare_stages(case, stages)
    stage_text = ", ".join(f"{kind} {value:.2e}" for kind, value in worst.items())
    model = case["beats"]
    order_ok = len(model) == len(reference) and all(
        m[:4] == r[:4] for m, r in zip(model, reference))
    if not order_ok:
        report(f"Receiver {name}", False,
               f"beat order differs: model {len(model)} beats, independent receiver {len(reference)}")
        return
    worst_x = max(abs(m[4] - r[4]) / (1.0 + abs(r[4])) for m, r in zip(model, reference))
    worst_sinr = max(abs(m[5] - r[5]) / (1.0 + r[5]) for m, r in zip(model, reference))
    worst_bound = max(abs(m[6] * m[7] - r[6] * r[7]) / (1e-9 + r[6] * r[7]) for m, r in zip(model, reference))
    worst_row = max(abs(m[8] * m[9] - r[8] * r[9]) / (1e-9 + r[8] * r[9]) for m, r in zip(model, reference))
    layers = 1 + max(m[2] for m in model)
    ok = max(worst_x, worst_sinr, worst_bound, worst_row, *worst.values()) < 1e-6
    report(f"Receiver {name}", ok,
           f"{layers} layer(s), {len(model)} beats in the same order, largest error x {worst_x:.2e}, "
           f"SINR {worst_sinr:.2e}, q g {worst_bound:.2e}, C ||x|| {worst_row:.2e} (relative), stages "
           f"{stage_text}, against a NumPy receiver written from the specification")


def check_loopback(folder):
    lines = read_lines(folder, "loopback.txt")
    gaps = []
    worst_evm = {1: -100.0, 2: -100.0}
    for fields in lines:
        values = numbers(fields, float, "loopback.txt", 11)
        layers, signal, error, predicted = int(values[4]), values[8], values[9], values[10]
        if layers not in worst_evm:
            raise ParseError(f"loopback.txt: {layers} layers")
        evm = 10 * math.log10(error / signal)
        worst_evm[layers] = max(worst_evm[layers], evm)
        gaps.append(evm - 10 * math.log10(predicted))
    mean_gap = float(np.mean(gaps))

    # Two layers at 20 dB share the power and meet nearly singular 2x2
    # channels in some REs, which set the EVM, hence the looser limit
    report("Transceiver loopback", abs(mean_gap) < 4.0 and worst_evm[1] < -8.0 and worst_evm[2] < -5.0,
           f"{len(lines)} slots at 20 dB SNR, one and two layers, measured minus predicted error power "
           f"{mean_gap:+.2f} dB on average (limit 4 dB), worst EVM {worst_evm[1]:.1f} dB with one layer "
           f"(limit -8 dB) and {worst_evm[2]:.1f} dB with two (limit -5 dB)")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", help="folder written by model_export")
    args = parser.parse_args()
    print(f"Checking model exports in {args.folder}", flush=True)
    checks = [
        ("Gold sequence", lambda: check_gold(args.folder)),
        ("PDSCH DMRS c_init", lambda: check_dmrs_cinit(args.folder)),
        ("PSS", lambda: check_pss(args.folder)),
        ("SSS", lambda: check_sss(args.folder)),
        ("PBCH DMRS", lambda: check_pbch_dmrs(args.folder)),
        ("Modulation mapper", lambda: check_qam(args.folder)),
        ("Numerology", lambda: check_numerology(args.folder)),
        ("OFDM mu0", lambda: check_ofdm(args.folder, "mu0")),
        ("OFDM mu1", lambda: check_ofdm(args.folder, "mu1")),
        ("Default Wiener sets", lambda: check_wiener(args.folder)),
        ("MRC", lambda: check_mrc(args.folder)),
    ]
    for index in range(8):
        name = f"rx_case{index}.txt"
        checks.append((name, lambda name=name: check_receiver(args.folder, name)))
    checks.append(("Loopback", lambda: check_loopback(args.folder)))
    for name, check in checks:
        try:
            check()
        except ParseError as error:
            report(name, False, str(error))
    if FAILURES:
        print(f"{len(FAILURES)} of the checks failed: {', '.join(FAILURES)}")
        return 1
    print("All model checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
