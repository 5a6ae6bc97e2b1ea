#!/usr/bin/env python3

import pathlib
import re
import subprocess
import sys
import tempfile

HEADER = pathlib.Path("sw/pzl_demod_regs.h")
DEFS = pathlib.Path("rtl/include/pzl_defs.vh")


def header_values(path):
    values = {}
    for name, text in re.findall(r"^#define\s+(PZL_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$",
                                 path.read_text(), re.M):
        values[name] = int(text, 0)
    return values


def verilog_number(text):
    text = text.replace("_", "").strip()
    match = re.fullmatch(r"(\d+)?'([hdb])([0-9A-Fa-f]+)", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2}[match.group(2)])
    return int(text)


def defs_values(path):
    values = {}
    for name, text in re.findall(r"^localparam\s+(?:\[[^\]]*\]\s*)?(PZL_\w+)\s*=\s*([^;]+);",
                                 path.read_text(), re.M):
        try:
            values[name] = verilog_number(text)
        except ValueError:
            pass
    return values


def main():
    header = header_values(HEADER)
    defs = defs_values(DEFS)

    # header name, pzl_defs.vh name
    pairs = [(name, name) for name in defs if name.startswith("PZL_REG_")]
    pairs += [
        ("PZL_ID_VALUE", "PZL_ID_VALUE"),
        ("PZL_CARRIER_BASE", "PZL_CARRIER_BASE"),
        ("PZL_CARRIER_STRIDE", "PZL_CARRIER_STRIDE"),
        ("PZL_COEF_BASE", "PZL_COEF_BASE"),
        ("PZL_COEF_SET_STRIDE", "PZL_COEF_SET_STRIDE"),
        ("PZL_COEF_NUM_SETS", "PZL_NUM_SETS"),
        ("PZL_COEF_NUM_WORDS", "PZL_NUM_COEF"),
        ("PZL_CREG_CFG", "PZL_CREG_CFG"),
        ("PZL_CREG_STEP", "PZL_CREG_STEP"),
        ("PZL_CREG_TLOOP", "PZL_CREG_TLOOP"),
        ("PZL_CREG_TPULL", "PZL_CREG_TPULL"),
        ("PZL_CREG_CLOOP", "PZL_CREG_CLOOP"),
        ("PZL_CREG_CACQ", "PZL_CREG_CACQ"),
        ("PZL_CREG_RING", "PZL_CREG_RING"),
        ("PZL_CREG_CSTATUS", "PZL_CREG_STATUS"),
        ("PZL_CREG_ESN0", "PZL_CREG_ESN0"),
        ("PZL_CREG_FREQ", "PZL_CREG_FREQ"),
        ("PZL_CREG_GAPS", "PZL_CREG_GAPS"),
        ("PZL_CREG_DROPS", "PZL_CREG_DROPS"),
        ("PZL_CREG_AGC_GAIN", "PZL_CREG_AGC_GAIN"),
        ("PZL_CTRL_RESYNC_SHIFT", "PZL_CTRL_RESYNC_BIT"),
        ("PZL_STATUS_ALIGNED_SHIFT", "PZL_STATUS_ALIGNED_BIT"),
        ("PZL_STATUS_RESYNC_SHIFT", "PZL_STATUS_RESYNC_BIT"),
        ("PZL_IRQ_SLOT_ERROR_SHIFT", "PZL_IRQ_SLOT_ERROR_BIT"),
        ("PZL_IRQ_DROP_SHIFT", "PZL_IRQ_DROP_BIT"),
        ("PZL_IRQ_GAP_SHIFT", "PZL_IRQ_GAP_BIT"),
        ("PZL_IRQ_TLOCK_LOSS_SHIFT", "PZL_IRQ_TLOCK_LOSS_BIT"),
        ("PZL_IRQ_CLOCK_LOSS_SHIFT", "PZL_IRQ_CLOCK_LOSS_BIT"),
        ("PZL_AGC_REF_SHIFT", "PZL_AGC_REF_LSB"),
        ("PZL_AGC_RATE_SHIFT", "PZL_AGC_RATE_LSB"),
        ("PZL_AGC_FREEZE_SHIFT", "PZL_AGC_FREEZE_BIT"),
        ("PZL_LOCK_ON_SHIFT", "PZL_LOCK_ON_LSB"),
        ("PZL_LOCK_OFF_SHIFT", "PZL_LOCK_OFF_LSB"),
        ("PZL_LOCK_AVG_SHIFT", "PZL_LOCK_AVG_LSB"),
        ("PZL_EST_SHIFT_SHIFT", "PZL_EST_SHIFT_LSB"),
        ("PZL_EST_FLOOR_SHIFT", "PZL_EST_FLOOR_LSB"),
        ("PZL_EST_M2MIN_SHIFT", "PZL_EST_M2MIN_LSB"),
        ("PZL_CFG_ENABLE_SHIFT", "PZL_CFG_ENABLE_BIT"),
        ("PZL_CFG_MOD_SHIFT", "PZL_CFG_MOD_LSB"),
        ("PZL_CFG_MU_SHIFT", "PZL_CFG_MU_LSB"),
        ("PZL_CFG_SET_SHIFT", "PZL_CFG_SET_LSB"),
        ("PZL_GAIN_KP_MANT_SHIFT", "PZL_GAIN_KP_MANT_LSB"),
        ("PZL_GAIN_KP_SHIFT_SHIFT", "PZL_GAIN_KP_SHIFT_LSB"),
        ("PZL_GAIN_KI_MANT_SHIFT", "PZL_GAIN_KI_MANT_LSB"),
        ("PZL_GAIN_KI_SHIFT_SHIFT", "PZL_GAIN_KI_SHIFT_LSB"),
        ("PZL_CACQ_FLL_MANT_SHIFT", "PZL_CACQ_FLL_MANT_LSB"),
        ("PZL_CACQ_FLL_SHIFT_SHIFT", "PZL_CACQ_FLL_SHIFT_LSB"),
        ("PZL_CACQ_DWELL_SHIFT", "PZL_CACQ_DWELL_LSB"),
        ("PZL_CACQ_LOSS_SHIFT", "PZL_CACQ_LOSS_LSB"),
        ("PZL_TPULL_MASK", "PZL_TPULL_MASK"),
        ("PZL_RING_MASK", "PZL_RING_MASK"),
        ("PZL_MOD_BPSK", "PZL_MOD_BPSK"),
        ("PZL_MOD_QPSK", "PZL_MOD_QPSK"),
        ("PZL_MOD_8PSK", "PZL_MOD_8PSK"),
        ("PZL_MOD_16APSK", "PZL_MOD_16APSK"),
        ("PZL_MU_PLUS1", "PZL_MU_PLUS1"),
        ("PZL_MU_ZERO", "PZL_MU_ZERO"),
        ("PZL_MU_MINUS1", "PZL_MU_MINUS1"),
        ("PZL_CFG_RESET", "PZL_CFG_RESET"),
        ("PZL_STEP_RESET", "PZL_STEP_RESET"),
        ("PZL_TPULL_RESET", "PZL_TPULL_RESET"),
        ("PZL_RING_RESET", "PZL_RING_RESET"),
        ("PZL_BEAT_LLR0_SHIFT", "PZL_BEAT_LLR0_LSB"),
        ("PZL_BEAT_LLR1_SHIFT", "PZL_BEAT_LLR1_LSB"),
        ("PZL_BEAT_LLR2_SHIFT", "PZL_BEAT_LLR2_LSB"),
        ("PZL_BEAT_LLR3_SHIFT", "PZL_BEAT_LLR3_LSB"),
        ("PZL_BEAT_HARD_SHIFT", "PZL_BEAT_HARD_LSB"),
        ("PZL_BEAT_MOD_SHIFT", "PZL_BEAT_MOD_LSB"),
        ("PZL_BEAT_TLOCK_SHIFT", "PZL_BEAT_TLOCK_BIT"),
        ("PZL_BEAT_CLOCK_SHIFT", "PZL_BEAT_CLOCK_BIT"),
        ("PZL_BEAT_SEQ_SHIFT", "PZL_BEAT_SEQ_LSB"),
        ("PZL_BEAT_DROP_SHIFT", "PZL_BEAT_DROP_BIT"),
        ("PZL_BEAT_CARRIER_SHIFT", "PZL_BEAT_CARRIER_LSB"),
    ]

    # register-wide masks are the union of the header's field masks
    unions = {
        "PZL_CFG_MASK": ["PZL_CFG_ENABLE_MASK", "PZL_CFG_MOD_MASK", "PZL_CFG_MU_MASK",
                         "PZL_CFG_SET_MASK"],
        "PZL_GAIN_MASK": ["PZL_GAIN_KP_MANT_MASK", "PZL_GAIN_KP_SHIFT_MASK",
                          "PZL_GAIN_KI_MANT_MASK", "PZL_GAIN_KI_SHIFT_MASK"],
        "PZL_TLOOP_MASK": ["PZL_GAIN_KP_MANT_MASK", "PZL_GAIN_KP_SHIFT_MASK",
                           "PZL_GAIN_KI_MANT_MASK", "PZL_GAIN_KI_SHIFT_MASK", "PZL_TLOOP_HOP_EN_MASK"],
        "PZL_CACQ_MASK": ["PZL_CACQ_FLL_MANT_MASK", "PZL_CACQ_FLL_SHIFT_MASK",
                          "PZL_CACQ_DWELL_MASK", "PZL_CACQ_LOSS_MASK"],
        "PZL_AGC_MASK": ["PZL_AGC_REF_MASK", "PZL_AGC_RATE_MASK", "PZL_AGC_FREEZE_MASK"],
        "PZL_LOCK_MASK": ["PZL_LOCK_ON_MASK", "PZL_LOCK_OFF_MASK", "PZL_LOCK_AVG_MASK"],
        "PZL_EST_MASK": ["PZL_EST_SHIFT_MASK", "PZL_EST_FLOOR_MASK", "PZL_EST_M2MIN_MASK"],
    }

    errors = []
    checks = 0
    for header_name, defs_name in pairs:
        checks += 1
        if header_name not in header or defs_name not in defs:
            errors.append(f"{header_name} or {defs_name} not found")
        elif header[header_name] != defs[defs_name]:
            errors.append(f"{header_name} = {header[header_name]:#x}, "
                          f"{defs_name} = {defs[defs_name]:#x}")
    for defs_name, fields in unions.items():
        checks += 1
        union = 0
        for field in fields:
            union |= header.get(field, 0)
        if union != defs.get(defs_name):
            errors.append(f"{defs_name} = {defs.get(defs_name, 0):#x}, header fields give {union:#x}")

    # every field mask must sit at its shift
    for name, mask in header.items():
        if name.endswith("_MASK") and not name.startswith("PZL_BEAT_"):
            shift_name = name[:-len("_MASK")] + "_SHIFT"
            if shift_name in header and mask:
                checks += 1
                lowest = (mask & -mask).bit_length() - 1
                if lowest != header[shift_name]:
                    errors.append(f"{name} {mask:#x} does not start at {shift_name} = {header[shift_name]}")

    # the header must compile cleanly as C and C++
    source = ('#include "pzl_demod_regs.h"\n'
              'unsigned ring_of_last(void) { return PZL_CARRIER_REG(31, PZL_CREG_RING); }\n'
              'unsigned carrier_of(unsigned long long beat) { return PZL_BEAT_FIELD(beat, CARRIER); }\n')
    with tempfile.TemporaryDirectory() as directory:
        for compiler, suffix, standard in (("gcc", "c", "-std=c99"), ("g++", "cpp", "-std=c++11")):
            checks += 1
            path = pathlib.Path(directory) / f"probe.{suffix}"
            path.write_text(source)
            result = subprocess.run([compiler, standard, "-Wall", "-Wextra", "-pedantic", "-Werror",
                                     "-Isw", "-c", str(path), "-o", str(path) + ".o"],
                                    capture_output=True, text=True)
            if result.returncode != 0:
                errors.append(f"{compiler} failed on the header:\n{result.stderr}")

    for error in errors:
        print(f"ERROR {error}")
    print(f"{checks} checks, {len(errors)} errors")
    if errors:
        print("FAIL: unit-regs")
        return 1
    print("PASS: unit-regs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
