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

    # Demodulation: py3gpp per symbol with the same window, ramp removed
    starts = np.concatenate(([0], np.cumsum(info["SymbolLengths"])))
    worst = 0.0
    worst_grid = 0.0
    ramp = np.exp(2j * np.pi * win * (np.arange(nsc) - 6 * nrb) / nfft)
    for sym in range(14):
        cp = int(info["CyclicPrefixLengths"][sym])
        segment = waveform[starts[sym]:starts[sym] + cp + nfft] * math.sqrt(nfft)
        column = nrOFDMDemodulate(waveform=segment, nrb=nrb, scs=15 * 2**mu, initialNSlot=sym,
                                  SampleRate=FS, CyclicPrefixFraction=(cp - win + 0.5) / cp)
        if column.shape != (nsc, 1):
            raise ParseError(f"nrOFDMDemodulate returned shape {column.shape}")
        model = demod[:, sym] * ramp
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


def check_wiener(folder):
    bias = None
    coef = np.zeros(768)
    seen = 0
    for fields in read_lines(folder, "wiener.txt"):
        if fields[0] == "bias":
            bias = numbers(fields[1:], int, "wiener.txt", 1)[0]
        elif fields[0] == "coef":
            addr, value = numbers(fields[1:], int, "wiener.txt", 2)
            coef[addr] = value
            seen += 1
        else:
            raise ParseError(f"wiener.txt: unknown line {fields[0]}")
    if bias is None or seen != 768:
        raise ParseError("wiener.txt: bias or coefficients missing")
    sets = coef.reshape(8, 12, 8) / 1024.0
    worst_sum = float(np.max(np.abs(sets.sum(axis=2) - 1.0)))

    # Set 0 is the type 1 interior set; pilot j of an RB sits at tap j + 2
    residual = 0.0
    for j in range(3):
        taps = sets[0, 4 * j].copy()
        taps[j + 2] -= 1.0
        residual += float(np.sum(taps**2)) / 3
    expected = round(2.0 / residual * 4096)
    report("Default Wiener sets", worst_sum <= 4 / 1024 and abs(bias - expected) <= 1,
           f"8 sets, largest deviation of a row sum from one {worst_sum * 1024:.1f}/1024, noise bias {bias} "
           f"against {expected} from the type 1 interior residual")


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
        "port": field(regs[0x134], 6, 4),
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
                values[n] = column[n] - dc
                dc += values[n] / 2**shift
            if comp == 0:
                out[ant] += values
            else:
                out[ant] += 1j * values
    y = out * rotation[np.newaxis, :] * 2**gain / 16
    return np.clip(y.real, -2048, 2047) + 1j * np.clip(y.imag, -2048, 2047)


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
    nfft = 2048 >> mu
    nsc = 12 * nrb
    samples = ingress(case["pairs"], *case["ingress"])
    cps = [(160 if l in (0, 7) else 144) if mu == 0 else (88 if l == 0 else 72) for l in range(14)]
    starts = np.concatenate(([0], np.cumsum(np.array(cps) + nfft)))

    # Demodulation of every PDSCH symbol
    y = {}
    for sym in range(14):
        if job["pdsch_sym"] >> sym & 1:
            first = starts[sym] + cps[sym] - win
            spectrum = np.fft.fft(samples[:, first:first + nfft], axis=1)
            y[sym] = spectrum[:, (np.arange(nsc) - 6 * nrb) % nfft]

    pilots_per_rb = 3 if job["type"] == 1 else 2
    taps = 8 if job["type"] == 1 else 6
    delta = job["port"] // 2 if job["type"] == 1 else 2 * (job["port"] // 2)
    weights = np.array([1.0, -1.0 if job["port"] % 2 else 1.0])
    prg_size = {0: 2, 1: 4}.get(job["prg"], 0)
    allocated = [rb for rb in range(nrb) if job["alloc"] >> rb & 1]

    segments = []
    for rb in allocated:
        if segments and segments[-1][-1] == rb - 1 and not (prg_size and (crb0 + rb) % prg_size == 0):
            segments[-1].append(rb)
        else:
            segments.append([rb])

    def offset(j):
        return (4 * j if job["type"] == 1 else 6 * j) + delta

    def subcarriers(rb, j):
        step = 2 if job["type"] == 1 else 1
        return [12 * rb + offset(j), 12 * rb + offset(j) + step]

    estimate = {}
    noise = {}
    groups = (nrb + job["rbg"] - 1) // job["rbg"]
    for d in range(14):
        if not job["dmrs_sym"] >> d & 1:
            continue
        c_init = ((1 << 17) * (14 * job["slot"] + d + 1) * (2 * job["nid"] + 1) + 2 * job["nid"] +
                  job["nscid"]) % (1 << 31)
        sequence = gold_qpsk(c_init, 2 * pilots_per_rb * (crb0 + nrb) + 2)
        channel = np.zeros((2, nsc), dtype=complex)
        residual = np.zeros(groups)
        counts = np.zeros(groups)
        for segment in segments:
            pilots = []
            for rb in segment:
                for j in range(pilots_per_rb):
                    n = pilots_per_rb * (crb0 + rb) + j
                    ref = sequence[2 * n:2 * n + 2]
                    pilots.append(0.5 * np.sum(weights * np.conj(ref) * y[d][:, subcarriers(rb, j)], axis=1))
            pilots = np.array(pilots)
            total = len(pilots)
            for q, rb in enumerate(segment):
                index = 1 if q == 0 else 2 if q == len(segment) - 1 else 0
                chosen = job["sets"][index]
                start = min(max(pilots_per_rb * q - 2, 0), max(total - taps, 0))
                used = min(taps, total - start)
                window = pilots[start:start + used]
                for i in range(12):
                    channel[:, 12 * rb + i] = coef[chosen, i, :used] @ window
                for j in range(pilots_per_rb):
                    error = pilots[pilots_per_rb * q + j] - channel[:, 12 * rb + offset(j)]
                    residual[rb // job["rbg"]] += float(np.sum(np.abs(error) ** 2))
                    counts[rb // job["rbg"]] += 2
        estimate[d] = channel / math.sqrt(job["cdm"])
        noise[d] = np.where(counts > 0, case["bias"] / 4096.0 * residual / np.maximum(counts, 1), 0.0)

    beats = []
    for sym in range(14):
        mask = pdsch_mask(job, nrb, sym)
        if not mask.any():
            continue
        d = nearest_dmrs(job, sym)
        for k in np.nonzero(mask)[0]:
            h = estimate[d][:, k]
            power = float(np.sum(np.abs(h) ** 2))
            x = np.sum(np.conj(h) * y[sym][:, k]) / power
            beats.append((sym, int(k), 0, job["tag"], x, power / noise[d][(k // 12) // job["rbg"]]))
    stages = {"ydem": y, "est": estimate, "noise": noise, "cdm": job["cdm"]}
    return beats, stages


def compare_stages(case, stages):
    """Largest relative differences of the demodulated grid, estimates and noise."""
    worst = {}
    for kind in ("ydem", "est"):
        error = 0.0
        scale = 0.0
        for (sym, k), values in case[kind].items():
            source = stages[kind].get(sym)
            if source is None:
                raise ParseError(f"{kind} for symbol {sym} has no counterpart")
            reference = source[:, k] * (math.sqrt(stages["cdm"]) if kind == "est" else 1.0)
            error = max(error, float(np.max(np.abs(np.array(values) - reference))))
            scale = max(scale, float(np.max(np.abs(reference))))
        worst[kind] = error / scale if scale > 0 else error
    error = 0.0
    for (sym, group), value in case["noise"].items():
        reference = stages["noise"][sym][group]
        error = max(error, abs(value - reference) / (abs(reference) + 1e-30))
    worst["noise"] = error
    return worst


def read_case(folder, name):
    case = {"regs": {}, "coef": [0] * 768, "pairs": [], "beats": [], "ydem": {}, "est": {}, "noise": {}}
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
            case["bias"] = numbers(fields[1:], int, name, 1)[0]
        elif kind == "coef":
            addr, value = numbers(fields[1:], int, name, 2)
            case["coef"][addr] = value
        elif kind == "pair":
            case["pairs"].append(numbers(fields[1:], int, name, 4))
        elif kind in ("ydem", "est"):
            sym, k = numbers(fields[1:3], int, name)
            values = numbers(fields[3:], float, name, 4)
            case[kind][(sym, k)] = (complex(values[0], values[1]), complex(values[2], values[3]))
        elif kind == "noise":
            sym, group = numbers(fields[1:3], int, name)
            case["noise"][(sym, group)] = numbers(fields[3:], float, name, 1)[0]
        elif kind == "beat":
            sym, sc, layer, tag = numbers(fields[1:5], int, name)
            x_re, x_im, sinr = numbers(fields[5:], float, name, 3)
            case["beats"].append((sym, sc, layer, tag, complex(x_re, x_im), sinr))
        else:
            raise ParseError(f"{name}: unknown line {kind}")
    for key in ("carrier", "ingress", "bias"):
        if key not in case:
            raise ParseError(f"{name}: no {key} line")
    if not case["pairs"] or not case["beats"]:
        raise ParseError(f"{name}: no samples or no beats")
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
    report(f"Receiver {name}", worst_x < 1e-6 and worst_sinr < 1e-6 and max(worst.values()) < 1e-6,
           f"{len(model)} beats in the same order, largest error x {worst_x:.2e}, SINR {worst_sinr:.2e} "
           f"(relative), stages {stage_text}, against a NumPy receiver written from the specification")


def check_loopback(folder):
    lines = read_lines(folder, "loopback.txt")
    gaps = []
    worst_evm = -100.0
    for fields in lines:
        values = numbers(fields, float, "loopback.txt", 10)
        signal, error, predicted = values[7], values[8], values[9]
        evm = 10 * math.log10(error / signal)
        worst_evm = max(worst_evm, evm)
        gaps.append(evm - 10 * math.log10(predicted))
    mean_gap = float(np.mean(gaps))
    report("Transceiver loopback", abs(mean_gap) < 4.0 and worst_evm < -8.0,
           f"{len(lines)} slots at 20 dB SNR, measured minus predicted error power {mean_gap:+.2f} dB on "
           f"average (limit 4 dB), worst EVM {worst_evm:.1f} dB (limit -8 dB)")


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
    for index in range(4):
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
