#!/usr/bin/env python3
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import pzl_gen  # noqa: E402

failures = []


def check(condition, message):
    if not condition:
        failures.append(message)
        print("FAIL " + message)


def pulse_energy_and_isi():
    times = np.arange(-40.0, 40.0, 1.0 / 64)
    for beta in (0.05, 0.10, 0.20, 0.35):
        pulse = pzl_gen.rrc(times, beta)
        energy = np.sum(pulse * pulse) / 64
        check(abs(energy - 1.0) < 2e-3, "rrc energy %.4f at roll-off %.2f" % (energy, beta))
        for lag in (1, 2, 3):
            shifted = pzl_gen.rrc(times - lag, beta)
            isi = np.sum(pulse * shifted) / 64
            check(abs(isi) < 5e-3, "rrc isi %.4f at lag %d, roll-off %.2f" % (isi, lag, beta))
        singular = np.array([1.0 / (4 * beta)])
        near = np.array([1.0 / (4 * beta) + 1e-7])
        check(abs(pzl_gen.rrc(singular, beta)[0] - pzl_gen.rrc(near, beta)[0]) < 1e-4,
              "rrc not continuous at 1/(4 beta), roll-off %.2f" % beta)


def constellations():
    for modulation in ("bpsk", "qpsk", "8psk", "16apsk"):
        points = pzl_gen.constellation(modulation, 2.85)
        energy = np.mean(np.abs(points) ** 2)
        check(abs(energy - 1.0) < 1e-12, "%s mean energy %.6f" % (modulation, energy))
        check(len(set(np.round(points, 9))) == len(points), "%s points not distinct" % modulation)

    # label bit b0 is the first (most significant) bit of the label
    qpsk = pzl_gen.constellation("qpsk", 0)
    for label, point in enumerate(qpsk):
        check((point.real < 0) == bool(label & 2), "qpsk b0 of label %d" % label)
        check((point.imag < 0) == bool(label & 1), "qpsk b1 of label %d" % label)

    psk8 = pzl_gen.constellation("8psk", 0)
    order = np.argsort(np.angle(psk8))
    for index in range(8):
        a = order[index]
        b = order[(index + 1) % 8]
        check(bin(a ^ b).count("1") == 1, "8psk labels %d and %d are neighbours" % (a, b))

    apsk = pzl_gen.constellation("16apsk", 2.85)
    radii = np.abs(apsk)
    check(abs(radii[0] / radii[12] - 2.85) < 1e-9, "16apsk ring ratio")


def stream_properties():
    case = {
        "samples": 3000,
        "carrier_defaults": {"sps": {"uniform": [2.2, 4.0]}, "rms": 400.0},
        "carriers": {"1": {"esn0_db": 10.0, "seed": 77}, "2": {"zero": True},
                     "3": {"gap_prob": 0.1}},
    }
    stream, writes, sidecar = pzl_gen.build(case, 8, 5)
    words = stream.reshape(-1, 8)
    check(stream.size == 3000 * 8, "stream length")
    check(all(((words[:, c] >> 24) & 0x1F == c).all() for c in range(8)), "slot order")

    def samples(column):
        i_part = (words[:, column] & 0xFFF).astype(np.int64)
        q_part = ((words[:, column] >> 12) & 0xFFF).astype(np.int64)
        i_part -= (i_part >= 2048) * 4096
        q_part -= (q_part >= 2048) * 4096
        return i_part + 1j * q_part

    rms = np.sqrt(np.mean(np.abs(samples(0)[100:]) ** 2))
    check(abs(rms / 400.0 - 1.0) < 0.05, "noiseless rms %.1f for 400" % rms)
    noisy = np.sqrt(np.mean(np.abs(samples(1)[100:]) ** 2))
    sps = sidecar["carriers"][1]["sps"]
    expected = 400.0 * np.sqrt(1.0 + sps / 10.0)
    check(abs(noisy / expected - 1.0) < 0.05, "noisy rms %.1f for %.1f" % (noisy, expected))
    check(not np.any(samples(2)), "zero carrier")
    gaps = np.count_nonzero((words[:, 3] >> 31) == 0)
    check(200 < gaps < 400 and gaps == sidecar["carriers"][3]["truth"]["gaps"],
          "gap count %d" % gaps)

    # a carrier with its own seed keeps its samples when the others change
    case["carrier_defaults"]["rms"] = 900.0
    case["carriers"]["1"]["rms"] = 400.0
    other, _, _ = pzl_gen.build(case, 8, 6)
    check(np.array_equal(other.reshape(-1, 8)[:, 1], words[:, 1]), "carrier isolation")

    commit = [w for w in writes if w[0] == pzl_gen.REG_COMMIT]
    check(commit == [(pzl_gen.REG_COMMIT, 0xFF)] and writes[-1][0] == pzl_gen.REG_COMMIT,
          "single commit last")
    steps = {w[0]: w[1] for w in writes}
    for c in range(8):
        step = steps[pzl_gen.CARRIER_BASE + pzl_gen.CARRIER_STRIDE * c + 4]
        wanted = sidecar["carriers"][c]["sps"] / 2.0
        check(abs(step / 2.0 ** 30 - wanted) < 2.0 ** -29, "STEP of carrier %d" % c)


def main():
    pulse_energy_and_isi()
    constellations()
    stream_properties()
    if failures:
        print("%d checks failed" % len(failures))
        return 1
    print("generator checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
