#!/usr/bin/env python3
"""Generate the constant tables of PSS search.

Writes four tables into rtl/pss_search/:
  rfl_pss_sine_rom.v     quarter-wave sine of the SSB mixer
  rfl_pss_hb_coef.v      CSD digits of the shared 47-tap half-band
  rfl_pss_replica_rom.v  4-bit time-domain replicas of the three PSS, first half
  rfl_pss_atan_rom.v     CORDIC arctangents for the frequency offset

The half-band coefficients are designed here (least-squares with Lawson
reweighting towards equiripple) and quantized to signed-digit form. With
--report it prints the design figures of both half-band filters and of the
replicas.
"""

import argparse
import cmath
import math
import os
import sys

import numpy as np

OUT_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "rtl", "pss_search")

# Mixer table
SINE_STEPS = 128
SINE_AMPLITUDE = 512
SINE_W = 10

# Sharp half-band: 4K-1 taps, coefficients in 2^-14, at most four digits
HB_K = 12
HB_FRAC = 14
HB_DIGITS = 4
HB_SHIFT_W = 4
HB_PASS = 0.2197      # SSB subcarrier 8 and 231 at the stage input rate
HB_PSS_EDGE = 0.2344  # PSS subcarriers -60 and +58, the edge of the 1 dB figure
HB_PSS_WEIGHT = 0.09
HB_PSS_FLOOR_DB = -0.8
HB_GUARD_FRAC = 6     # fractional bits the engine keeps of each term

# First half-band: 7 taps, coefficients in 2^-8 (hand-wired in rfl_pss_hb1)
HB1_K = 2
HB1_FRAC = 8
HB1_PASS = 0.11

# Replicas
PSS_LEN = 127
PSS_N = 128
REPLICA_ENERGY_LOG2 = 11
REPLICA_MAX = 7
REPLICA_TAUS = 5           # timing fractions from -1/2 to 1/2 PSS-rate sample
REPLICA_OFFSETS = 29       # offsets from -1.4 to 1.4 subcarriers
REPLICA_OFFSET_MAX = 1.4
REPLICA_MATCH_LOSS = 0.002  # largest loss of the match to the exact PSS the refinement may add

# CORDIC
ATAN_STEPS = 16
ATAN_FRAC = 18


def hb_basis(k_taps, freqs):
    orders = 2 * np.arange(1, k_taps + 1) - 1
    return 2.0 * np.cos(2.0 * np.pi * np.outer(np.atleast_1d(freqs), orders))


def hb_response(coefs, freqs):
    return 0.5 + hb_basis(len(coefs), freqs) @ np.asarray(coefs, dtype=float)


def hb_design(k_taps, f_pass, f_extra=None, extra_weight=1.0, iterations=4000):
    grid = np.linspace(0.0, f_pass, 400)
    weight = np.ones_like(grid)
    if f_extra is not None:
        grid = np.concatenate([grid, [f_extra]])
        weight = np.concatenate([weight, [extra_weight]])
    basis = hb_basis(k_taps, grid)
    target = 0.5 * np.ones_like(grid)
    lawson = np.ones_like(grid)
    coefs = None
    for _ in range(iterations):
        root = np.sqrt(lawson) * weight
        coefs, *_ = np.linalg.lstsq(basis * root[:, None], target * root, rcond=None)
        error = np.abs(basis @ coefs - target) * weight
        lawson = lawson * error
        lawson /= lawson.sum()
    return coefs


def csd_digits(value):
    """Signed digits of an integer as (sign, power) pairs, non-adjacent form."""
    digits = []
    power = 0
    while value != 0:
        if value & 1:
            digit = 2 - (value & 3)
            digits.append((digit, power))
            value -= digit
        value >>= 1
        power += 1
    return digits


def stop_peak(coefs, f_pass):
    freqs = np.linspace(0.5 - f_pass, 0.5, 400)
    return np.max(np.abs(hb_response(coefs, freqs)))


def hb_quantize(coefs):
    scale = 1 << HB_FRAC
    ints = [int(round(c * scale)) for c in coefs]

    def fits(value):
        return len(csd_digits(value)) <= HB_DIGITS

    # Nearest value with few enough digits, then a coordinate search
    for index, value in enumerate(ints):
        for delta in range(0, 4096):
            if fits(value + delta):
                ints[index] = value + delta
                break
            if fits(value - delta):
                ints[index] = value - delta
                break

    def score(candidate):
        quant = np.array(candidate) / scale
        edge_db = 20 * math.log10(hb_response(quant, HB_PSS_EDGE)[0])
        return stop_peak(quant, HB_PASS), edge_db

    best, _ = score(ints)
    for _ in range(8):
        improved = False
        for index in range(len(ints)):
            for delta in range(-12, 13):
                trial = list(ints)
                trial[index] += delta
                if not fits(trial[index]):
                    continue
                peak, edge_db = score(trial)
                if peak < best and edge_db > HB_PSS_FLOOR_DB:
                    best = peak
                    ints = trial
                    improved = True
        if not improved:
            break
    return ints


def hb_truncation_offset(ints):
    """Offset, in units of 2^-HB_GUARD_FRAC, that undoes the engine's term rounding.

    Each digit's term is shifted right with the bits below the kept fraction
    dropped (a floor, mean loss half the dropped range), and a negative digit is
    formed as the one's complement, which subtracts one more unit.
    """
    offset = 0.0
    for value in ints:
        for sign, power in csd_digits(value):
            shift = HB_FRAC - power
            dropped = shift - HB_GUARD_FRAC
            if dropped > 0:
                mean_loss = 0.5 * (1.0 - 2.0 ** (-dropped))
                offset += mean_loss if sign > 0 else -mean_loss
            if sign < 0:
                offset += 1.0
    return int(round(offset))


def pss_sequence(nid2):
    x = [0, 1, 1, 0, 1, 1, 1]
    for i in range(PSS_LEN - 7):
        x.append((x[i + 4] + x[i]) % 2)
    return [1 - 2 * x[(n + 43 * nid2) % PSS_LEN] for n in range(PSS_LEN)]


def pss_time(nid2):
    seq = pss_sequence(nid2)
    out = []
    for i in range(PSS_N):
        acc = 0j
        for n, d in enumerate(seq):
            acc += d * cmath.exp(2j * math.pi * (n - 64) * i / PSS_N)
        out.append(acc)
    return out


def replica_unfold(values):
    half = PSS_N // 2
    real = [values[i] if i <= half else values[PSS_N - i] for i in range(PSS_N)]
    imag = [0] + list(values[half + 1:]) + [0]
    imag = [imag[i] if i <= half else -imag[PSS_N - i] for i in range(PSS_N)]
    return np.array(real) + 1j * np.array(imag)


def offset_grid(nid2):
    """Exact PSS over the timing fractions and offsets of the replica refinement."""
    seq = np.array(pss_sequence(nid2))
    k = np.arange(PSS_LEN) - 64
    rows, truth = [], []
    for tau in np.linspace(-0.5, 0.5, REPLICA_TAUS):
        n = np.arange(PSS_N) + tau
        x = (seq[None, :] * np.exp(2j * np.pi * np.outer(n, k) / PSS_N)).sum(1)
        for offset in np.linspace(-REPLICA_OFFSET_MAX, REPLICA_OFFSET_MAX, REPLICA_OFFSETS):
            rows.append(x * np.exp(2j * np.pi * offset * n / PSS_N))
            truth.append(offset)
    return np.array(rows), np.array(truth)


def offset_bias(grid, p):
    """Rms error in subcarriers of the specified offset estimate (phase of
    sum S_(s+1) conj(S_s) over four segments) with replica p."""
    rows, truth = grid
    seg = PSS_N // 4
    sums = np.stack([(rows[:, seg * i:seg * (i + 1)] * np.conj(p[seg * i:seg * (i + 1)])).sum(1)
                     for i in range(4)], 1)
    phase = (sums[:, 1:] * np.conj(sums[:, :-1])).sum(1)
    return math.sqrt(np.mean((np.angle(phase) / (2 * math.pi) * PSS_N / seg - truth) ** 2))


def replica_refine(nid2, values, weights):
    """Trade steps between components of equal energy weight, which keeps the
    energy, while that lowers the offset bias on the exact PSS, at the cost of
    at most REPLICA_MATCH_LOSS of the match to the exact PSS."""
    grid = offset_grid(nid2)
    exact = np.array(pss_time(nid2))

    def bias(p):
        return offset_bias(grid, p)

    def match(p):
        return abs(np.vdot(p, exact)) ** 2 / (np.vdot(p, p).real * np.vdot(exact, exact).real)

    values = list(values)
    floor = match(replica_unfold(values)) - REPLICA_MATCH_LOSS
    current = bias(replica_unfold(values))
    while True:
        best = None
        for a, va in enumerate(values):
            if abs(va) + 1 > REPLICA_MAX:
                continue
            for b, vb in enumerate(values):
                if a == b or weights[a] != weights[b] or abs(vb) != abs(va) + 1:
                    continue
                for sign in ((1, -1) if va == 0 else ((1 if va > 0 else -1),)):
                    trial = list(values)
                    trial[a] = va + sign
                    trial[b] = vb - (1 if vb > 0 else -1)
                    p = replica_unfold(trial)
                    value = bias(p)
                    if value < current - 1e-9 and (best is None or value < best[0]) and match(p) >= floor:
                        best = (value, trial)
        if best is None:
            return values
        current, values = best


def replica(nid2):
    """4-bit replica whose energy is exactly 2^REPLICA_ENERGY_LOG2.

    The PSS is real in frequency, so its time signal is conjugate-symmetric,
    p[N - i] = conj(p[i]). The replica keeps that symmetry exactly, and the
    ROM holds only entries 0 to N/2, the two real ones in one word.
    """
    ideal = pss_time(nid2)
    half = PSS_N // 2
    target = 1 << REPLICA_ENERGY_LOG2

    # Free components: I of entries 0 to N/2, Q of entries 1 to N/2 - 1; a
    # component of a mirrored entry counts twice in the energy
    comps = [ideal[i].real for i in range(half + 1)] + [ideal[i].imag for i in range(1, half)]
    weights = [1 if i in (0, half) else 2 for i in range(half + 1)] + [2] * (half - 1)
    full = [c.real for c in ideal] + [c.imag for c in ideal]
    rms = math.sqrt(sum(v * v for v in full) / len(full))

    def quant(scale):
        return [min(REPLICA_MAX, max(-REPLICA_MAX, int(round(v * scale)))) for v in comps]

    def energy_of(values):
        return sum(w * q * q for w, q in zip(weights, values))

    # Scale so that the rounded energy sits at the target
    low, high = 0.1 / rms, 20.0 / rms
    for _ in range(60):
        mid = 0.5 * (low + high)
        if energy_of(quant(mid)) < target:
            low = mid
        else:
            high = mid
    scale = 0.5 * (low + high)
    values = quant(scale)

    # Move single components (mirrored pairs together) by one step, cheapest
    # first, until exact. Q stays within +-7 so that its mirror fits 4 bits.
    energy = energy_of(values)
    while energy != target:
        need = target - energy
        best = None
        for index, value in enumerate(values):
            for step in (1, -1):
                new = value + step
                if abs(new) > REPLICA_MAX:
                    continue
                change = weights[index] * (new * new - value * value)
                if change == 0 or (change > 0) != (need > 0) or abs(change) > abs(need):
                    continue
                cost = abs(new - comps[index] * scale) - abs(value - comps[index] * scale)
                key = (abs(change) != abs(need), cost)
                if best is None or key < best[0]:
                    best = (key, index, new)
        if best is None:
            sys.exit(f"replica {nid2}: cannot reach energy {target}")
        values[best[1]] = best[2]
        energy = energy_of(values)

    values = replica_refine(nid2, values, weights)

    # Unfold to all N entries
    real_half = values[:half + 1]
    imag_half = [0] + values[half + 1:] + [0]
    real = [real_half[i] if i <= half else real_half[PSS_N - i] for i in range(PSS_N)]
    imag = [imag_half[i] if i <= half else -imag_half[PSS_N - i] for i in range(PSS_N)]
    return real, imag, scale


def emit_sine(path):
    lines = [
        "// SSB mixer quarter-wave sine table, generated by scripts/gen_pss_tables.py",
        "",
        "module rfl_pss_sine_rom (",
        "    input  wire       clk,",
        "    input  wire [6:0] rom_addr,",
        "    output reg  [9:0] rom_data",
        ");",
        "",
        f"  // Entry k is round({SINE_AMPLITUDE} sin(2 pi k / {4 * SINE_STEPS})), k = 0 to {SINE_STEPS - 1}",
        "  always @(posedge clk) begin",
        "    case (rom_addr)",
    ]
    for k in range(SINE_STEPS):
        value = int(round(SINE_AMPLITUDE * math.sin(math.pi / 2 * k / SINE_STEPS)))
        lines.append(f"      7'd{k}: rom_data <= 10'd{value};")
    lines += [
        "      default: rom_data <= 10'd0;",
        "    endcase",
        "  end",
        "",
        "endmodule",
    ]
    write(path, lines)


def emit_coef(path, ints, offset):
    lines = [
        "// Half-band coefficient digits, generated by scripts/gen_pss_tables.py",
        "",
        "module rfl_pss_hb_coef (",
        "    input  wire [ 3:0] coef_pair,",
        f"    output reg  [{HB_DIGITS * (HB_SHIFT_W + 2) - 1}:0] coef_digits,",
        "    output wire [ 7:0] coef_bias",
        ");",
        "",
        "  // Pair j weighs the samples 2j and 46-2j from the newest. Each digit is",
        "  // {enable, negative, shift[3:0]} and stands for 2^-shift, and the pair's",
        "  // coefficient is the sum of its digits.",
        "  always @(*) begin",
        "    case (coef_pair)",
    ]
    for pair in range(HB_K):
        value = ints[HB_K - 1 - pair]
        digits = sorted(csd_digits(value), key=lambda d: -d[1])
        fields = [f"1{1 if sign < 0 else 0}{HB_FRAC - power:04b}" for sign, power in digits]
        while len(fields) < HB_DIGITS:
            fields.append("000000")
        word = "_".join(reversed(fields))
        lines.append(f"      4'd{pair}: coef_digits = 24'b{word};  // {value} / 2^{HB_FRAC}")
    lines += [
        f"      default: coef_digits = {{{HB_DIGITS * (HB_SHIFT_W + 2)}{{1'b0}}}};",
        "    endcase",
        "  end",
        "",
        f"  // Terms keep {HB_GUARD_FRAC} fractional bits and a negative digit is a one's",
        "  // complement. The engine adds this many units of the last term bit to every",
        "  // output, which cancels both on average.",
        f"  assign coef_bias = 8'd{offset};",
        "",
        "endmodule",
    ]
    write(path, lines)


def emit_replica(path, reps):
    lines = [
        "// PSS replicas at the PSS rate, generated by scripts/gen_pss_tables.py",
        "",
        "module rfl_pss_replica_rom (",
        "    input  wire       clk,",
        "    input  wire [1:0] rom_nid2,",
        "    input  wire [5:0] rom_index,",
        "    output wire [7:0] rom_data",
        ");",
        "",
        f"  // Words are {{Q[3:0], I[3:0]}} of p_m[i] for i from 1 to {PSS_N // 2 - 1}. Every replica has",
        f"  // energy 2^{REPLICA_ENERGY_LOG2} and p_m[{PSS_N} - i] = conj(p_m[i]), so p_m[0] and p_m[{PSS_N // 2}] are",
        f"  // real. Word 0 holds them as {{I of p_m[{PSS_N // 2}], I of p_m[0]}}.",
        "  reg [7:0] rom_data0;",
        "  reg [7:0] rom_data1;",
        "  reg [7:0] rom_data2;",
        "  reg [1:0] rom_nid2_r;",
        "",
    ]
    for nid2, (real, imag, _) in enumerate(reps):
        lines += [
            f"  // N_ID2 {nid2}",
            "  always @(posedge clk) begin",
            "    case (rom_index)",
        ]
        half = PSS_N // 2
        if imag[0] != 0 or imag[half] != 0:
            sys.exit(f"replica {nid2}: entries 0 and {half} are not real")
        for i in range(half):
            high = real[half] if i == 0 else imag[i]
            word = ((high & 0xF) << 4) | (real[i] & 0xF)
            label = f"6'd{i}:"
            lines.append(f"      {label:<6} rom_data{nid2} <= 8'h{word:02x};")
        lines += [
            "    endcase",
            "  end",
            "",
        ]
    lines += [
        "  always @(posedge clk) begin",
        "    rom_nid2_r <= rom_nid2;",
        "  end",
        "",
        "  assign rom_data = (rom_nid2_r == 2'd0) ? rom_data0 : (rom_nid2_r == 2'd1) ? rom_data1 : rom_data2;",
        "",
        "endmodule",
    ]
    write(path, lines)


def emit_atan(path):
    lines = [
        "// CORDIC arctangent table, generated by scripts/gen_pss_tables.py",
        "",
        "module rfl_pss_atan_rom (",
        "    input  wire [ 3:0] rom_step,",
        "    output reg  [15:0] rom_angle",
        ");",
        "",
        f"  // Entry i is atan(2^-i) in 2^-{ATAN_FRAC} turns",
        "  always @(*) begin",
        "    case (rom_step)",
    ]
    for i in range(ATAN_STEPS):
        value = int(round(math.atan(2.0 ** -i) / (2 * math.pi) * (1 << ATAN_FRAC)))
        lines.append(f"      4'd{i}: rom_angle = 16'd{value};")
    lines += [
        "      default: rom_angle = 16'd0;",
        "    endcase",
        "  end",
        "",
        "endmodule",
    ]
    write(path, lines)


def write(path, lines):
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"wrote {os.path.relpath(path)}")


def chain_alias(quant, q1, ssb_mu):
    """Largest gain of the chain at ingress frequencies that alias onto SSB
    subcarriers 8 to 231, against the gain at 0 Hz, in dB."""
    spacing = 30e3 if ssb_mu else 15e3
    rate = 7.68e6 if ssb_mu else 3.84e6
    rates = [30.72e6, 15.36e6] if ssb_mu else [30.72e6, 15.36e6, 7.68e6]
    band = np.linspace(-112 * spacing, 111 * spacing, 4461)
    worst = -math.inf
    for wraps in range(-8, 9):
        freqs = band + wraps * rate
        freqs = freqs[(freqs >= -15.36e6) & (freqs < 15.36e6)]
        if wraps == 0 or freqs.size == 0:
            continue
        gain = np.ones_like(freqs)
        for stage, stage_rate in enumerate(rates):
            gain = gain * np.abs(hb_response(q1 if stage == 0 else quant, freqs / stage_rate))
        worst = max(worst, float(np.max(gain)))
    dc = hb_response(q1, 0.0)[0] * hb_response(quant, 0.0)[0] ** (len(rates) - 1)
    return 20 * math.log10(worst / dc)


def report(ints, hb1_ints, reps, offset):
    quant = np.array(ints) / (1 << HB_FRAC)
    fp = np.linspace(0.0, HB_PASS, 400)
    ripple = np.max(np.abs(20 * np.log10(hb_response(quant, fp))))
    stop = 20 * math.log10(stop_peak(quant, HB_PASS))
    edge = 20 * math.log10(hb_response(quant, HB_PSS_EDGE)[0])
    quarter = 20 * math.log10(hb_response(quant, 0.25)[0])
    print(f"half-band {4 * HB_K - 1} taps, coefficients /2^{HB_FRAC}: {ints}")
    print(f"  digits per coefficient: {[len(csd_digits(v)) for v in ints]}")
    print(f"  passband ripple to {HB_PASS} fs: {ripple:.3f} dB")
    print(f"  stopband from {0.5 - HB_PASS:.4f} fs: {stop:.1f} dB")
    print(f"  gain at {HB_PSS_EDGE} fs: {edge:.3f} dB, at 0.25 fs: {quarter:.3f} dB")
    print(f"  term rounding offset: {offset} units of 2^-{HB_GUARD_FRAC}")
    q1 = np.array(hb1_ints) / (1 << HB1_FRAC)
    fp1 = np.linspace(0.0, HB1_PASS, 400)
    print(f"first half-band 7 taps, coefficients /2^{HB1_FRAC}: {hb1_ints}")
    print(f"  passband ripple to {HB1_PASS} fs: "
          f"{np.max(np.abs(20 * np.log10(hb_response(q1, fp1)))):.3f} dB, "
          f"stopband from {0.5 - HB1_PASS:.2f} fs: {20 * math.log10(stop_peak(q1, HB1_PASS)):.1f} dB")
    for ssb_mu in (0, 1):
        print(f"chain to the {30 if ssb_mu else 15} kHz SSB stream: largest alias onto subcarriers "
              f"8 to 231 {chain_alias(quant, q1, ssb_mu):.1f} dB")
    for nid2, (real, imag, scale) in enumerate(reps):
        ideal = pss_time(nid2)
        quantized = [complex(r, i) for r, i in zip(real, imag)]
        num = abs(sum(q * ideal[k].conjugate() for k, q in enumerate(quantized))) ** 2
        den = sum(abs(q) ** 2 for q in quantized) * sum(abs(v) ** 2 for v in ideal)
        peak = max(max(abs(v) for v in real), max(abs(v) for v in imag))
        grid = offset_grid(nid2)
        bias = offset_bias(grid, np.array(quantized))
        bias_exact = offset_bias(grid, np.array(ideal))
        print(f"replica {nid2}: energy {sum(abs(q) ** 2 for q in quantized):.0f}, "
              f"largest component {peak}, match to the exact PSS {10 * math.log10(num / den):.3f} dB, "
              f"offset bias {100 * bias:.2f} % of the spacing rms ({100 * bias_exact:.2f} % "
              f"with the exact PSS)")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--report", action="store_true", help="print the design figures")
    args = parser.parse_args()

    coefs = hb_design(HB_K, HB_PASS, HB_PSS_EDGE, HB_PSS_WEIGHT)
    ints = hb_quantize(coefs)
    offset = hb_truncation_offset(ints)
    hb1 = hb_design(HB1_K, HB1_PASS)
    hb1_ints = [int(round(c * (1 << HB1_FRAC))) for c in hb1]
    reps = [replica(nid2) for nid2 in range(3)]

    os.makedirs(OUT_DIR, exist_ok=True)
    emit_sine(os.path.join(OUT_DIR, "rfl_pss_sine_rom.v"))
    emit_coef(os.path.join(OUT_DIR, "rfl_pss_hb_coef.v"), ints, offset)
    emit_replica(os.path.join(OUT_DIR, "rfl_pss_replica_rom.v"), reps)
    emit_atan(os.path.join(OUT_DIR, "rfl_pss_atan_rom.v"))
    if args.report:
        report(ints, hb1_ints, reps, offset)
    return 0


if __name__ == "__main__":
    sys.exit(main())
