import collections
import importlib.util
import json
import math
import os

import numpy as np

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))

A_NOM = 8192.0
ONE = 1 << 30
MF_TAPS = 41
MF_CENTRE = 20
FARROW_DELAY = 2
DETECTOR_SHIFT = {1: 13, 0: 15, -1: 16}
MU_OF_CODE = {0: 1, 1: 0, 2: -1, 3: 0}

# slope per symbol at A_NOM for QPSK from the gain table of the detector
SLOPE = {
    1: {0.05: 0.138, 0.10: 0.305, 0.20: 0.630, 0.35: 1.081},
    0: {0.05: 0.34, 0.10: 0.36, 0.20: 0.40, 0.35: 0.46},
    -1: {0.05: 0.32, 0.10: 0.32, 0.20: 0.32, 0.35: 0.33},
}


def load_module(name, path):
    spec = importlib.util.spec_from_file_location(name, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def generator():
    return load_module("pzl_gen", os.path.join(REPO, "dv", "gen", "pzl_gen.py"))


def coefficient_words(rolloff, sps):
    module = load_module("pzl_coef_gen", os.path.join(REPO, "rtl", "gen", "pzl_coef_gen.py"))
    return [int(v) for v in module.coefficient_set(rolloff, sps)]


def mf_taps(words):
    half = np.array(words, dtype=np.float64) / 32768.0
    return np.concatenate([half, half[-2::-1]])


def ontime_amplitude(rms, rolloff, sps, taps):
    gen = generator()
    offsets = (np.arange(MF_TAPS) - MF_CENTRE) / sps
    return 16.0 * rms * float(np.sum(taps * gen.rrc(offsets, rolloff)))


# gains

def loop_gains(blt, zeta, kd):
    theta = blt / (zeta + 1.0 / (4.0 * zeta))
    denominator = 2.0 * kd * (1.0 + 2.0 * zeta * theta + theta * theta)
    return 4.0 * zeta * theta / denominator, 4.0 * theta * theta / denominator


def quantize_gain(gain):
    shift = int(math.floor(math.log2(255.5 / gain))) - 8
    mantissa = int(round(gain * 2.0 ** (shift + 8)))
    if mantissa > 255:
        shift -= 1
        mantissa = int(round(gain * 2.0 ** (shift + 8)))
    return mantissa, shift


def tloop_word(kp, ki):
    kp_mant, kp_shift = quantize_gain(kp)
    ki_mant, ki_shift = quantize_gain(ki)
    return kp_mant | (kp_shift << 8) | (ki_mant << 16) | (ki_shift << 24)


def tloop_gains(word):
    kp = (word & 0xFF) * 2.0 ** -(((word >> 8) & 0x1F) + 8)
    ki = ((word >> 16) & 0xFF) * 2.0 ** -(((word >> 24) & 0x1F) + 8)
    return kp, ki


def tloop_for(mu, rolloff, sps, amplitude, blt, zeta=0.707):
    kd = SLOPE[mu][rolloff] * (amplitude / A_NOM) ** (1 + mu) / sps
    return tloop_word(*loop_gains(blt, zeta, kd))


# stimulus

def read_stimulus(base):
    with open(base + ".json") as handle:
        sidecar = json.load(handle)
    words = np.fromfile(base + ".bin", dtype=">u4").astype(np.int64)
    num = sidecar["num_carriers"]
    words = words.reshape(-1, num)
    i_part = ((words & 0xFFF) ^ 0x800) - 0x800
    q_part = (((words >> 12) & 0xFFF) ^ 0x800) - 0x800
    return sidecar, i_part, q_part


def carrier_register(sidecar, carrier, name):
    return int(sidecar["carriers"][carrier]["registers"][name], 16)


def global_register(sidecar, address, default):
    value = default
    for addr, data in sidecar["register_writes"]:
        if int(addr, 16) == address:
            value = int(data, 16)
    return value


def matched_filter(i_part, q_part, taps):
    x = i_part.astype(np.float64) + 1j * q_part.astype(np.float64)
    return 16.0 * np.convolve(x, taps)[:len(x)]


# floating-point loop

def normalize(x, mu, clamp):
    if x == 0:
        return 0j
    if mu == 1:
        return x
    power = x.real * x.real + x.imag * x.imag
    if mu == 0:
        return A_NOM * x / math.sqrt(power)
    return A_NOM * A_NOM * x / max(power, clamp)


def farrow(y, n, mu):
    a = y[n - 3] if n >= 3 else 0j
    b = y[n - 2] if n >= 2 else 0j
    c = y[n - 1] if n >= 1 else 0j
    d = y[n]

    # passband cubic of the interpolator specification, in real arithmetic
    c3 = 0.2153 * (d - a) + 0.6249 * (b - c)
    c2 = 0.6699 * a - 1.2663 * b + 0.6085 * c + 0.0240 * d
    c1 = (c - b) - c2 - c3
    return b + mu * (c1 + mu * (c2 + mu * c3))


def run_loop(y, step, mu, kp, ki, clamp, delay):
    """On-time sample index, fractional interval and detector output of every symbol."""
    y = y.tolist()
    scale = 2.0 ** -DETECTOR_SHIFT[mu]
    gain_p = kp * 2.0 ** -13
    gain_i = ki * 2.0 ** -13
    t = 2.0
    ontime = True
    first = True
    corr = 0.0
    integ = 0.0
    queue = collections.deque()
    mid = 0j
    prev = 0j
    out_n = []
    out_mu = []
    out_u = []
    for n in range(len(y)):
        strobe = t < 1.0
        if strobe:
            frac = t
            x = farrow(y, n, frac)
        if queue and queue[0][0] == n:
            corr = queue.popleft()[1]
        width = min(max(step + corr, 1.0), 4.0)
        t = t + width - 1.0 if t < 1.0 else t - 1.0
        if not strobe:
            continue
        if ontime:
            norm = normalize(x, mu, clamp)
            if first:
                u = 0.0
                first = False
            else:
                d = prev - norm
                u = (d.real * mid.real + d.imag * mid.imag) * scale
            prev = norm
            queue.append((n + delay, gain_p * u + integ))
            integ += gain_i * u
            out_n.append(n)
            out_mu.append(frac)
            out_u.append(u)
        else:
            mid = x
        ontime = not ontime
    return np.array(out_n), np.array(out_mu), np.array(out_u)


# design instants from the probe

def read_probe(path, num_carriers):
    firsts = [[] for _ in range(num_carriers)]
    strobes = [[] for _ in range(num_carriers)]
    corrections = [[] for _ in range(num_carriers)]
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            carrier = int(fields[1])
            if fields[0] == "I":
                strobes[carrier].append((int(fields[2]), int(fields[3])))
            elif fields[0] == "C":
                corrections[carrier].append((int(fields[2]), int(fields[3])))
            elif fields[0] == "F":
                firsts[carrier].append(int(fields[2]))
    return firsts, strobes, corrections


class ProbeError(Exception):
    pass


def reconstruct(firsts, strobes, corrections, step, delay, carrier):
    """Replays the documented NCO with the probed corrections and returns the on-time sample
    index, interval (Q30) and correction of every symbol. Every probed strobe must match."""
    if len(firsts) != 1 or firsts[0] != 0:
        raise ProbeError("carrier %d: first tokens %s, expected one with count 0" % (carrier, firsts))
    absolute = []
    last = 0
    for count, ontime in strobes:
        last = last + ((count - last) % 256)
        absolute.append((last, ontime))
    ontime_samples = [n for n, ontime in absolute if ontime]
    if len(corrections) > len(ontime_samples):
        raise ProbeError("carrier %d: %d corrections for %d on-time interpolants"
                         % (carrier, len(corrections), len(ontime_samples)))
    queue = collections.deque()
    for k, (value, target) in enumerate(corrections):
        if target != (ontime_samples[k] + delay) % 256:
            raise ProbeError("carrier %d: correction %d has target %d for sample %d"
                             % (carrier, k, target, ontime_samples[k]))
        queue.append((ontime_samples[k] + delay, value))

    t = 2 * ONE
    corr = 0
    ontime = True
    index = 0
    out = []
    end = absolute[-1][0] if absolute else 0
    for n in range(end + 1):
        strobe = t < ONE
        if strobe:
            if index >= len(absolute) or absolute[index] != (n, int(ontime)):
                seen = absolute[index] if index < len(absolute) else None
                raise ProbeError("carrier %d: NCO replay strobes sample %d (on-time %d), probe shows %s"
                                 % (carrier, n, int(ontime), seen))
            if ontime:
                out.append((n, t))
            index += 1
            ontime = not ontime
        elif index < len(absolute) and absolute[index][0] == n:
            raise ProbeError("carrier %d: probe strobes sample %d, NCO replay does not" % (carrier, n))
        if queue and queue[0][0] == n:
            corr = queue.popleft()[1]
        width = min(max(step + corr, ONE), (1 << 32) - 1)
        t = t + width - ONE if t < ONE else t - ONE
    values = [value for value, _ in corrections]
    samples = np.array([n for n, _ in out], dtype=np.int64)
    fractions = np.array([f for _, f in out], dtype=np.float64) / ONE
    return samples, fractions, np.array(values[:len(out)], dtype=np.float64)


# timing error against the generator truth

def timing_error(samples, fractions, truth):
    position = samples - MF_CENTRE - FARROW_DELAY + fractions
    t = truth["time_of_sample0"] + position * truth["symbols_per_sample"]
    return t - np.round(t)
