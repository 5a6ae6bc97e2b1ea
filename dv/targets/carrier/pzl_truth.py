import json
import math

import numpy as np

MF_CENTRE = 20
FARROW_BASE = 2
UNIT = 1 << 30
TURN = 1 << 32
PHASE_INDEX_SHIFT = 20
PHASE_STEPS = 4096

# points per quarter turn of phase ambiguity, and the angle of the decision grid
AMBIGUITY = {"bpsk": 2, "qpsk": 4, "8psk": 8, "16apsk": 4}
GRID_OFFSET = {"bpsk": 0.0, "qpsk": 0.125, "8psk": 0.0, "16apsk": 0.125}


def load_sidecar(path):
    with open(path) as handle:
        return json.load(handle)


def load_probe(path):
    """Per carrier: arrays of symbol index, sample, mu, phase, freq and beat."""
    rows = {}
    with open(path) as handle:
        for line in handle:
            if line.startswith("#"):
                continue
            fields = line.split()
            rows.setdefault(int(fields[0]), []).append(
                (int(fields[1]), int(fields[2]), int(fields[3]), int(fields[4]), int(fields[5]),
                 int(fields[6], 16)))
    result = {}
    for carrier, entries in rows.items():
        table = np.array(entries, dtype=object)
        result[carrier] = {
            "symbol": np.array([e[0] for e in entries], dtype=np.int64),
            "sample": np.array([e[1] for e in entries], dtype=np.float64),
            "mu": np.array([e[2] for e in entries], dtype=np.float64),
            "phase": np.array([e[3] for e in entries], dtype=np.float64),
            "freq": np.array([e[4] for e in entries], dtype=np.float64),
            "beat": np.array([e[5] for e in entries], dtype=np.uint64),
        }
        del table
    return result


def read_beats(path):
    beats = {}
    with open(path) as handle:
        for line in handle:
            carrier, seq, word = line.split()
            beats.setdefault(int(carrier), []).append((int(seq), int(word, 16)))
    return beats


def carrier_turns(params, times):
    """Carrier phase of the transmitted signal in turns at symbol times."""
    turns = float(params["dft"]) * times + float(params["phase"])
    if params.get("step_time") is not None:
        step = float(params["step_time"])
        after = times >= step
        turns = turns + np.where(after, float(params.get("step_phase", 0.0)) +
                                 float(params.get("step_dft", 0.0)) * (times - step), 0.0)
    return turns


def errors(params, probe):
    """True timing error in symbols, phase error in turns and symbol index of every output symbol.

    The on-time interpolant of sample n sits at MF output position n - 2 + mu, which is input
    sample n - 22 + mu because the 41-tap filter is centred on its tap 20.
    """
    truth = params["truth"]
    position = probe["sample"] - MF_CENTRE - FARROW_BASE + probe["mu"] / UNIT
    times = truth["time_of_sample0"] + position * truth["symbols_per_sample"]
    nearest = np.rint(times)
    timing = times - nearest
    derotation = (np.floor(probe["phase"] / (1 << PHASE_INDEX_SHIFT)) + 0.5) / PHASE_STEPS
    modulation = params["modulation"]
    period = 1.0 / AMBIGUITY[modulation]
    residual = carrier_turns(params, times) - derotation
    phase = (residual + period / 2) % period - period / 2
    return timing, phase, nearest.astype(np.int64)


def hard_labels(beats, modulation):
    """Transmitted label numbers in pzl_gen order from the HARD field."""
    hard = (np.asarray(beats, dtype=np.uint64) >> np.uint64(24)) & np.uint64(0xF)
    hard = hard.astype(np.int64)
    bits = {"bpsk": 1, "qpsk": 2, "8psk": 3, "16apsk": 4}[modulation]
    # pzl_gen labels are the integer b0 b1 ... with b0 the most significant bit
    value = np.zeros_like(hard)
    for bit in range(bits):
        value = (value << 1) | ((hard >> bit) & 1)
    return value


def constellation(modulation, ring):
    if modulation == "bpsk":
        return np.array([1.0, -1.0], dtype=np.complex128)
    if modulation == "qpsk":
        return np.exp(1j * np.pi / 4 * np.array([1, 7, 3, 5]))
    if modulation == "8psk":
        return np.exp(1j * np.pi / 4 * np.array([1, 0, 4, 5, 2, 7, 3, 6]))
    inner = 1.0 / math.sqrt((4 + 12 * ring * ring) / 16.0)
    outer = ring * inner
    outer_angles = np.array([3, -3, 9, -9, 1, -1, 11, -11, 5, -5, 7, -7]) * np.pi / 12
    inner_angles = np.array([1, -1, 3, -3]) * np.pi / 4
    return np.concatenate([outer * np.exp(1j * outer_angles), inner * np.exp(1j * inner_angles)])


def rotation_tables(modulation, ring):
    """Label maps for every rotation of the constellation by its ambiguity step."""
    points = constellation(modulation, ring)
    count = AMBIGUITY[modulation]
    tables = []
    for turn in range(count):
        rotated = points * np.exp(2j * np.pi * turn / count)
        distance = np.abs(rotated[:, None] - points[None, :])
        tables.append(np.argmin(distance, axis=1))
    return tables


def bits_of(labels, bits):
    return np.stack([(labels >> (bits - 1 - b)) & 1 for b in range(bits)], axis=1)
