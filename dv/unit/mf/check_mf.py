#!/usr/bin/env python3
"""Checks a pzl_mf unit-test log against a NumPy model of the matched filter."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "rtl", "gen"))
import pzl_coef_gen  # noqa: E402

LATENCY = 12
NUM_SETS = 8
NUM_COEF = 21
OUT_MIN = -(1 << 15)
OUT_MAX = (1 << 15) - 1


def filter_output(words, window):
    """Folded filter: pre-add the pairs, halve each product (floor), round to Q1.15."""
    words = np.asarray(words, dtype=np.int64)
    pair = window[:20] + window[40:20:-1]
    terms = np.concatenate([pair, window[20:21]]) * words
    acc = int(np.sum(np.floor_divide(terms, 2)))
    value = (acc + (1 << 9)) >> 10
    return min(max(value, OUT_MIN), OUT_MAX)


def plain_convolution(words, history):
    """Exact convolution of the same taps, rounded once, as a cross-check."""
    taps = pzl_coef_gen.expand_taps(words)
    full = np.convolve(np.asarray(history, dtype=np.int64), taps)[len(history) - 1]
    value = (int(full) + (1 << 10)) >> 11
    return min(max(value, OUT_MIN), OUT_MAX)


def main(path):
    lines = [line.split() for line in open(path) if line.strip()]
    num_carriers = int(lines[0][1])
    errors = []

    table = [list(map(int, words)) for words in pzl_coef_gen.default_table()]
    writes = []
    tokens = []
    outputs = {}
    applied = {}
    direct = []
    final_sets = {}
    end_cycle = None

    # coefficient reads are checked in file order against the table so far
    for fields in lines[1:]:
        kind = fields[0]
        if kind == "W":
            cycle, set_index, word, value = map(int, fields[1:])
            writes.append((cycle, set_index, word, value))
            if word < NUM_COEF:
                table[set_index][word] = value
        elif kind == "R":
            set_index, word, value = map(int, fields[1:])
            expect = table[set_index][word] if word < NUM_COEF else 0
            if value != expect:
                errors.append("read set %d word %d: got %d, expected %d" % (set_index, word, value, expect))
        elif kind == "T":
            tokens.append(tuple(map(int, fields[1:])))
        elif kind == "O":
            cycle = int(fields[1])
            outputs[cycle] = tuple(map(int, fields[2:]))
        elif kind == "A":
            applied[int(fields[1])] = int(fields[2])
        elif kind == "D":
            direct.append(tuple(map(int, fields[1:])))
        elif kind == "S":
            final_sets[int(fields[1])] = int(fields[2])
        elif kind == "E":
            end_cycle = int(fields[1])

    if end_cycle is None:
        errors.append("log is incomplete")

    # replay the stream with the table as the filter fetches it, in cycle a + 2
    table = [list(map(int, words)) for words in pzl_coef_gen.default_table()]
    write_index = 0
    active = [0] * num_carriers
    direct_index = 0
    direct.sort()
    history = [[] for _ in range(num_carriers)]
    saturated = 0
    first_tokens = 0
    apply_tokens = 0
    sets_used = set()
    plain_mismatch = 0

    for cycle, slot, first, apply, count, shadow_set, sample_i, sample_q in tokens:
        while write_index < len(writes) and writes[write_index][0] <= cycle + 1:
            _, set_index, word, value = writes[write_index]
            if word < NUM_COEF:
                table[set_index][word] = value
            write_index += 1
        while direct_index < len(direct) and direct[direct_index][0] < cycle:
            _, carrier, set_index = direct[direct_index]
            active[carrier] = set_index
            direct_index += 1

        if apply:
            active[slot] = shadow_set
            apply_tokens += 1
            if applied.get(cycle + 1) != slot:
                errors.append("cycle %d: no apply report for carrier %d" % (cycle + 1, slot))
        set_index = active[slot]
        sets_used.add(set_index)

        if first:
            history[slot] = []
            first_tokens += 1
        history[slot].append((sample_i, sample_q))
        recent = history[slot][-41:]
        padded = [(0, 0)] * (41 - len(recent)) + recent
        window_i = np.array([pair[0] for pair in reversed(padded)], dtype=np.int64)
        window_q = np.array([pair[1] for pair in reversed(padded)], dtype=np.int64)
        words = table[set_index]
        expect_i = filter_output(words, window_i)
        expect_q = filter_output(words, window_q)

        for expect, window in ((expect_i, window_i), (expect_q, window_q)):
            if expect in (OUT_MIN, OUT_MAX):
                saturated += 1
            if abs(plain_convolution(words, list(window[::-1])) - expect) > 1:
                plain_mismatch += 1

        got = outputs.pop(cycle + LATENCY, None)
        want = (slot, first, count, expect_i, expect_q)
        if got != want:
            errors.append("cycle %d carrier %d: got %s, expected %s" % (cycle + LATENCY, slot, got, want))

    for cycle in sorted(outputs):
        errors.append("cycle %d: output without a token" % cycle)
    reported = sum(1 for _ in applied)
    if reported != apply_tokens:
        errors.append("%d apply reports for %d apply tokens" % (reported, apply_tokens))

    while direct_index < len(direct):
        _, carrier, set_index = direct[direct_index]
        active[carrier] = set_index
        direct_index += 1
    for carrier in range(num_carriers):
        if final_sets.get(carrier) != active[carrier]:
            errors.append("carrier %d: active set %s, expected %d" % (carrier, final_sets.get(carrier), active[carrier]))

    if plain_mismatch:
        errors.append("%d outputs differ from the plain convolution by more than 1 LSB" % plain_mismatch)
    if not tokens or first_tokens == 0 or apply_tokens == 0 or saturated == 0:
        errors.append("stimulus too weak: %d tokens, %d first, %d apply, %d saturated"
                      % (len(tokens), first_tokens, apply_tokens, saturated))

    print("unit-mf: %d carriers, %d tokens, %d first, %d apply, %d saturated rails, sets %s"
          % (num_carriers, len(tokens), first_tokens, apply_tokens, saturated, sorted(sets_used)))
    for line in errors[:20]:
        print("  " + line)
    if errors:
        print("FAIL: unit-mf, %d errors" % len(errors))
        return 1
    print("PASS: unit-mf")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1] if len(sys.argv) > 1 else "mf_unit.log"))
