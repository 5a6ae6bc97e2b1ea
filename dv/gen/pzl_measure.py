#!/usr/bin/env python3
import argparse
import json
import sys

import numpy as np

# label rotation by a quarter turn, from the constellations in pzl_gen.py
QPSK_TURN = {0: 2, 2: 3, 3: 1, 1: 0}
SEARCH = 256


def read_beats(path):
    beats = {}
    with open(path) as handle:
        for line in handle:
            carrier, seq, word = line.split()
            beats.setdefault(int(carrier), []).append((int(seq), int(word, 16)))
    return beats


def last_run(entries):
    # a reset restarts the sequence numbers, so only the beats after the last restart count
    start = 0
    for index in range(1, len(entries)):
        if entries[index][0] == 0 and entries[index - 1][0] != 65535:
            start = index
    return entries[start:]


def received_labels(entries, modulation):
    labels = []
    for _, word in entries:
        hard = (word >> 24) & 0xF
        if modulation == "qpsk":
            labels.append(((hard & 1) << 1) | ((hard >> 1) & 1))
        else:
            labels.append(hard & 1)
    return np.array(labels)


def rotations(modulation):
    if modulation == "qpsk":
        table = np.arange(4)
        result = []
        for _ in range(4):
            result.append(table.copy())
            table = np.array([QPSK_TURN[v] for v in table])
        return result
    return [np.array([0, 1]), np.array([1, 0])]


def measure(truth, received, modulation, skip, samples):
    labels = np.array(truth["labels"])
    # symbols whose pulse lies inside the stream, because a test may loop it
    last_time = truth["time_of_sample0"] + (samples - 1) * truth["symbols_per_sample"]
    last_index = int(np.floor(last_time)) - 17 - truth["first_symbol"]
    best = None
    for offset in range(0, SEARCH):
        count = min(len(received), last_index - offset) - skip
        if count < 100:
            continue
        sent = labels[offset + skip:offset + skip + count]
        for turn, table in enumerate(rotations(modulation)):
            errors = int(np.count_nonzero(table[sent] != received[skip:skip + count]))
            if best is None or errors / count < best[0] / best[3]:
                best = (errors, offset, turn, count)
    if best is None:
        return None
    errors, offset, turn, count = best
    return {"symbols": count, "errors": errors, "ser": errors / count, "offset": offset,
            "rotation": turn}


def main():
    parser = argparse.ArgumentParser(description="symbol error rate of received beats")
    parser.add_argument("--sidecar", required=True, help="JSON written by pzl_gen.py")
    parser.add_argument("--beats", required=True, help="beats written with +BEATS_FILE")
    parser.add_argument("--skip", type=int, default=500, help="symbols left out for acquisition")
    parser.add_argument("--max-ser", type=float, help="fail above this symbol error rate")
    parser.add_argument("--min-esn0", type=float, default=0.0,
                        help="apply --max-ser only to carriers at or above this Es/N0 in dB")
    args = parser.parse_args()

    with open(args.sidecar) as handle:
        sidecar = json.load(handle)
    beats = read_beats(args.beats)

    failed = False
    for carrier, params in enumerate(sidecar["carriers"]):
        modulation = params["modulation"]
        if not params["enable"] or modulation not in ("bpsk", "qpsk"):
            continue
        entries = last_run(beats.get(carrier, []))
        result = measure(params["truth"], received_labels(entries, modulation), modulation,
                         args.skip, sidecar["samples_per_carrier"])
        esn0 = params["esn0_db"]
        if result is None:
            print("carrier %2d %-5s too few symbols (%d)" % (carrier, modulation, len(entries)))
            failed = True
            continue
        limited = args.max_ser is not None and (esn0 is None or esn0 >= args.min_esn0)
        bad = limited and result["ser"] > args.max_ser
        failed |= bad
        print("carrier %2d %-5s sps %.3f Es/N0 %5s dB: %d errors in %d symbols, SER %.2e%s" %
              (carrier, modulation, params["sps"],
               "inf" if esn0 is None else "%.1f" % esn0, result["errors"], result["symbols"],
               result["ser"], "  FAIL" if bad else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
