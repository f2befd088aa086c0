#!/usr/bin/env python3
"""Floating-point MMSE-IRC reference for the model's two-layer equalizer."""

import argparse
import os
import sys

try:
    import numpy as np
except ImportError as error:
    print(f"FAIL  NumPy cannot be imported: {error}")
    sys.exit(1)

FAILURES = []


class ParseError(Exception):
    pass


def report(name, ok, detail):
    print(f"{'PASS' if ok else 'FAIL'}  {name}: {detail}", flush=True)
    if not ok:
        FAILURES.append(name)


def read_rows(folder, name):
    path = os.path.join(folder, name)
    if not os.path.isfile(path):
        raise ParseError(f"{name} is missing")
    with open(path, encoding="ascii") as handle:
        rows = [line.split() for line in handle if line.strip()]
    if not rows:
        raise ParseError(f"{name} is empty")
    return rows


def to_floats(fields, name, count):
    try:
        values = [float(field) for field in fields]
    except ValueError as error:
        raise ParseError(f"{name}: cannot parse {' '.join(fields)[:80]}: {error}") from error
    if len(values) != count:
        raise ParseError(f"{name}: expected {count} fields, found {len(values)}")
    return values


def check_random_cases(folder):
    """Model's x, SINR and row norm against NumPy, SINR also by the MMSE identity."""
    lines = read_rows(folder, "mmse.txt")
    if len(lines) % 3 != 0:
        raise ParseError("mmse.txt: a case is cut short")
    rows = [lines[i] + lines[i + 1] + lines[i + 2] for i in range(0, len(lines), 3)]
    worst = {"x": 0.0, "sinr": 0.0, "identity": 0.0, "g": 0.0}
    for fields in rows:
        v = to_floats(fields, "mmse.txt", 24)
        h = np.array([[v[0] + 1j * v[1], v[2] + 1j * v[3]], [v[4] + 1j * v[5], v[6] + 1j * v[7]]])
        y = np.array([v[8] + 1j * v[9], v[10] + 1j * v[11]])
        r = np.array([[v[12], v[14] + 1j * v[15]], [v[14] - 1j * v[15], v[13]]])
        model_x = np.array([v[16] + 1j * v[17], v[20] + 1j * v[21]])
        model_sinr = np.array([v[18], v[22]])
        model_g = np.array([v[19], v[23]])

        # Unbiased MMSE-IRC in NumPy's complex arithmetic
        inverse = np.linalg.inv(h @ h.conj().T + r)
        nu = np.real(np.diag(h.conj().T @ inverse @ h))
        equalizer = np.diag(1.0 / nu) @ h.conj().T @ inverse
        x = equalizer @ y
        sinr = nu / (1.0 - nu)
        norms = np.linalg.norm(equalizer, axis=1)

        # The same SINR from the MMSE error covariance (I + H^H R^-1 H)^-1
        error_cov = np.linalg.inv(np.eye(2) + h.conj().T @ np.linalg.solve(r, h))
        identity = 1.0 / np.real(np.diag(error_cov)) - 1.0

        worst["x"] = max(worst["x"], float(np.max(np.abs(model_x - x) / (1.0 + np.abs(x)))))
        worst["sinr"] = max(worst["sinr"], float(np.max(np.abs(model_sinr - sinr) / (1.0 + sinr))))
        worst["identity"] = max(worst["identity"],
                                float(np.max(np.abs(model_sinr - identity) / (1.0 + identity))))
        worst["g"] = max(worst["g"], float(np.max(np.abs(model_g - norms) / norms)))
    report("MMSE-IRC against NumPy", max(worst.values()) < 1e-9,
           f"{len(rows)} random 2x2 cases, largest relative error x {worst['x']:.2e}, SINR "
           f"{worst['sinr']:.2e}, SINR by the MMSE identity {worst['identity']:.2e}, row norm "
           f"{worst['g']:.2e}")


def check_covariance(folder, name):
    """Model's noise covariance against the channel's true one, per RB group."""
    estimates = {}
    truth = {}
    for fields in read_rows(folder, name):
        if fields[0] == "cov":
            symbol, group = int(fields[1]), int(fields[2])
            estimates.setdefault(group, []).append(to_floats(fields[3:], name, 4))
        elif fields[0] == "truecov":
            truth[int(fields[1])] = to_floats(fields[2:], name, 4)
    if not truth:
        raise ParseError(f"{name}: no true covariance")
    groups = [g for g in truth if g in estimates and np.any(np.array(estimates[g]))]
    if not groups:
        raise ParseError(f"{name}: no RB group with both an estimate and the truth")

    def matrix(values):
        return np.array([[values[0], values[2] + 1j * values[3]], [values[2] - 1j * values[3], values[1]]])

    # Compare the mean over groups and the spread of single groups
    model = np.mean([matrix(np.mean(estimates[g], axis=0)) for g in groups], axis=0)
    exact = np.mean([matrix(truth[g]) for g in groups], axis=0)
    scale = float(np.real(np.trace(exact)))
    mean_error = float(np.max(np.abs(model - exact))) / scale
    group_errors = [float(np.max(np.abs(matrix(np.mean(estimates[g], axis=0)) - matrix(truth[g]))))
                    / float(np.real(np.trace(matrix(truth[g])))) for g in groups]
    ratio = float(model[1, 1].real / model[0, 0].real)
    exact_ratio = float(exact[1, 1].real / exact[0, 0].real)
    report(f"Noise covariance {name}", mean_error < 0.1 and max(group_errors) < 0.5,
           f"{len(groups)} RB groups, mean R against the true R: largest entry error {mean_error:.3f} of "
           f"the trace (limit 0.1), worst single group {max(group_errors):.3f} (limit 0.5), R11/R00 "
           f"{ratio:.2f} against {exact_ratio:.2f}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", help="folder written by model_export")
    args = parser.parse_args()
    print(f"Checking MMSE-IRC exports in {args.folder}", flush=True)
    checks = [("MMSE-IRC against NumPy", lambda: check_random_cases(args.folder))]
    for name in ("rx_case6.txt", "rx_case7.txt"):
        checks.append((f"Noise covariance {name}", lambda name=name: check_covariance(args.folder, name)))
    for name, check in checks:
        try:
            check()
        except ParseError as error:
            report(name, False, str(error))
    if FAILURES:
        print(f"{len(FAILURES)} of the checks failed: {', '.join(FAILURES)}")
        return 1
    print("All MMSE checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
