#!/usr/bin/env python3
"""Compare the sequence generator's output words with py3gpp's nrPRBS.

Reads the vector files that the sequence generator testbench writes into its
build folder (one request per line: c_init in hex, start, word count, then
the 24-bit words the design produced, in hex). Bit i of word w must equal
c(start + 24 w + i) of nrPRBS(c_init, ...).

nrPRBS runs both LFSRs bit by bit in Python, which costs about 40 us per bit,
so by default the check takes every vector of the directed test, every
vector that needs at most SHORT_BITS sequence bits (up to SHORT_MAX of them),
and the vector with the largest start of every other file. --all compares
every vector.
"""

import argparse
import glob
import os
import sys
from multiprocessing import Pool

WORD_W = 24
NC = 1600
SHORT_BITS = 3000
SHORT_MAX = 120


def load(path):
    vectors = []
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) < 3:
                raise ValueError(f"{path}:{number}: expected c_init, start and word count")
            cinit = int(fields[0], 16)
            start = int(fields[1])
            count = int(fields[2])
            words = [int(word, 16) for word in fields[3:]]
            if len(words) != count:
                raise ValueError(f"{path}:{number}: {len(words)} words listed, {count} expected")
            if cinit >= 1 << 31 or start >= 1 << 17 or count >= 1 << 7:
                raise ValueError(f"{path}:{number}: field out of range")
            vectors.append((os.path.basename(path), number, cinit, start, words))
    return vectors


def compare(vector):
    from py3gpp.nrPRBS import nrPRBS

    name, number, cinit, start, words = vector
    if not words:
        return (name, number, 0, None)
    sequence = nrPRBS(cinit, start + WORD_W * len(words))
    for index, word in enumerate(words):
        for bit in range(WORD_W):
            want = int(sequence[start + WORD_W * index + bit])
            if (word >> bit) & 1 != want:
                return (name, number, WORD_W * len(words),
                        f"c_init {cinit:08x} start {start}: word {index} bit {bit} is "
                        f"{(word >> bit) & 1}, nrPRBS gives {want}")
    return (name, number, WORD_W * len(words), None)


def select(files, take_all):
    chosen = []
    skipped = 0
    short = 0
    for path in files:
        vectors = load(path)
        if not vectors:
            raise ValueError(f"{path} is empty")
        if take_all or "directed" in os.path.basename(path):
            chosen += vectors
            continue
        longest = max(vectors, key=lambda v: v[3])
        for vector in vectors:
            cost = vector[3] + WORD_W * len(vector[4])
            if vector is longest or (cost <= SHORT_BITS and short < SHORT_MAX):
                chosen.append(vector)
                short += vector is not longest
            else:
                skipped += 1
    return chosen, skipped


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("paths", nargs="*", default=["build/unit_seqgen"],
                        help="vector files or folders holding seqgen_vectors_*.txt")
    parser.add_argument("--all", action="store_true", help="compare every vector")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()

    try:
        import py3gpp.nrPRBS  # noqa: F401
    except ImportError as error:
        print(f"FAILED: py3gpp cannot be imported ({error}); install it with pip install py3gpp")
        return 2

    files = []
    for path in args.paths:
        if os.path.isdir(path):
            files += sorted(glob.glob(os.path.join(path, "seqgen_vectors_*.txt")))
        elif os.path.isfile(path):
            files.append(path)
        else:
            print(f"FAILED: {path} does not exist")
            return 2
    if not files:
        print(f"FAILED: no vector files in {' '.join(args.paths)}; run make test-seqgen first")
        return 2

    try:
        chosen, skipped = select(files, args.all)
    except ValueError as error:
        print(f"FAILED: {error}")
        return 2
    print(f"seqgen py3gpp check: {len(files)} files, {len(chosen)} vectors to compare, "
          f"{skipped} long vectors left out (use --all to include them)")
    for path in files:
        print(f"  {path}")

    failures = 0
    bits = 0
    largest = 0
    with Pool(max(1, args.jobs)) as pool:
        for done, (name, number, count, problem) in enumerate(pool.imap(compare, chosen), 1):
            bits += count
            if problem:
                failures += 1
                print(f"MISMATCH {name}:{number}: {problem}")
            if done % 25 == 0 or done == len(chosen):
                print(f"  compared {done}/{len(chosen)} vectors, {bits} bits")
    for vector in chosen:
        largest = max(largest, vector[3])
    print(f"largest start compared: {largest}")
    if bits == 0:
        print("FAILED: no bits compared")
        return 1
    if failures:
        print(f"FAILED: {failures} vectors differ from nrPRBS")
        return 1
    print(f"PASSED: {len(chosen)} vectors, {bits} bits equal to nrPRBS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
