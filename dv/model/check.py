#!/usr/bin/env python3
# ============================================================================
# check.py : frame checks after a top-level run
# ============================================================================
"""Checks the frames that the testbench received, independently of its
scoreboard: the CRC of every frame with zlib, the sequence of new frames,
the limits that every setpoint must meet, and the prediction target.

usage: check.py FOLDER
"""

import json
import math
import os
import sys

import ecg_check
import event_log
import heat_check
import stats
from packets import FLG_RESEND, FLG_SAFE, decode_frame, encode_frame

failures = []


def fail(text):
    failures.append(text)
    if len(failures) <= 30:
        print("FAIL " + text)


def load_frames(folder):
    frames = []
    path = os.path.join(folder, "frames.txt")
    if not os.path.exists(path):
        fail("no frames.txt")
        return frames
    for line in open(path):
        cycle, hexdata, safe = line.split()
        f = decode_frame(bytes.fromhex(hexdata))
        f["cycle"] = int(cycle)
        f["hex"] = hexdata
        f["safe_at_start"] = int(safe)
        frames.append(f)
    return frames


def check_limits(config, new):
    regs = config["regs"]
    sel = regs["KV_SEL"] & 3
    kv = regs["KV%d" % sel] & 0xFF
    lo = regs["KV%d_LIMITS" % sel] & 0xFFFF
    hi = regs["KV%d_LIMITS" % sel] >> 16

    # A commit changes the fallback from its record on, and a record queued
    # ahead of it can still be lowered with the new one.
    fallback = {m["seq"]: m["fallback"] for m in config.get("frames", []) if "fallback" in m}
    for f in new:
        own = fallback.get(f["seq"], regs["FALLBACK"])
        bound = max(own, fallback.get((f["seq"] - 1) & 0xFFFF, own))
        sp = f["setpoint"]
        if f["flags"] & FLG_SAFE:
            if sp > bound:
                fail("seq %d in safe state at %d above the fallback %d" % (f["seq"], sp, bound))
            continue
        if sp < lo or sp > hi:
            fail("seq %d setpoint %d outside [%d, %d]" % (f["seq"], sp, lo, hi))
        if kv * sp > regs["POWER_CAP"]:
            fail("seq %d power %d above the cap" % (f["seq"], kv * sp))
    if config.get("check_slew"):
        up = regs["SLEW_UP"]
        for a, b in zip(new, new[1:]):
            if b["setpoint"] - a["setpoint"] > up:
                fail("seq %d rises %d after seq %d, slew limit %d" % (
                    b["seq"], b["setpoint"] - a["setpoint"], a["seq"], up))
    if config.get("check_budget"):
        n = regs["NVIEWS"]
        values = [f["setpoint"] for f in new]
        window = sum(values[:n])
        worst = window
        for i in range(n, len(values)):
            window += values[i] - values[i - n]
            worst = max(worst, window)
        if len(values) >= n and worst > regs["BUDGET"]:
            fail("%d consecutive setpoints sum to %d, budget %d" % (n, worst, regs["BUDGET"]))


def check_cap_fault(config, new):
    """Frames of a run with the planted limiter fault: every new frame once,
    in order and byte for byte as the model made it, the frame of the faulty
    command at the safe setpoint, and every frame up to the clear at the
    fallback."""
    fault = config["cap_fault"]
    seen = [f["seq"] for f in new]
    wanted = [int(h[2:4] + h[0:2], 16) for h in fault["frames"]]
    if seen != wanted:
        fail("new frames %s, expected one each of %s" % (seen, wanted))
    for f, h in zip(new, fault["frames"]):
        if f["hex"] != h:
            fail("seq %d frame %s, model %s" % (f["seq"], f["hex"], h))
    for f in new:
        if f["seq"] < fault["seq"] or f["seq"] > fault["clear_after"]:
            if f["flags"] & FLG_SAFE:
                fail("seq %d outside safe state flagged SAFE" % f["seq"])
            continue
        if not f["flags"] & FLG_SAFE or f["setpoint"] != fault["fallback"]:
            fail("seq %d in safe state with setpoint %d, flags %04x, fallback %d" % (
                f["seq"], f["setpoint"], f["flags"], fault["fallback"]))
        if f["seq"] == fault["seq"] and f["setpoint"] == fault["command"]:
            fail("seq %d carries the faulty command %d" % (f["seq"], fault["command"]))
    if fault["seq"] not in seen:
        fail("no frame of the faulty command, seq %d" % fault["seq"])


def check_exact(config, new):
    """Every new frame once, in order and byte for byte as the model made
    it, none in safe state."""
    frames = config["frames"]
    if len(new) != len(frames):
        fail("%d new frames, the model made %d" % (len(new), len(frames)))
    differing = 0
    for f, m in zip(new, frames):
        data = encode_frame(m["seq"], m["flags"], m["target"], m["setpoint"]).hex()
        if f["hex"] != data:
            differing += 1
            fail("seq %d frame %s, model %s" % (f["seq"], f["hex"], data))
        elif f["safe_at_start"]:
            fail("seq %d started in safe state" % f["seq"])
    print("compared %d frames with the model, %d differ" % (min(len(new), len(frames)), differing))


def check_episodes(config, folder, new):
    """Frames of the timed safe cases against the model's, listed by the
    episode (cause and clear offset) they belong to."""
    expected = {}
    for name in sorted(os.listdir(folder)):
        if not (name.startswith("expected") and name.endswith(".txt")):
            continue
        for line in open(os.path.join(folder, name)):
            if line.startswith("F "):
                data = line.split()[1]
                expected[int(data[2:4] + data[0:2], 16)] = data
    seen = {f["seq"]: f["hex"] for f in new}
    for cause, offset, first, last in config["episodes"]:
        wrong = [seq for seq in range(first, last + 1) if seen.get(seq) != expected.get(seq)]
        if wrong:
            fail("cause %s, clear at entry + %d: seq %s differ from the model" % (
                cause, offset, " ".join(str(seq) for seq in wrong)))


def check_prediction(config, new):
    pred = config["prediction"]
    regs = config["regs"]
    frames = config["frames"]
    by_seq = {f["seq"]: f for f in new}
    lines = []
    groups = {}
    total_hits = total = 0
    for segment in config["segments"]:
        start, end, ratio, off, required = segment[:5]
        setting = segment[5] if len(segment) > 5 else {}
        lookahead = setting.get("lookahead", pred["lookahead"])
        misses = []
        hits = count = 0
        error_sum = 0.0
        for k in range(start + pred["window"], end - lookahead):
            expected = frames[k]
            seen = by_seq.get(expected["seq"])
            if seen is None or seen["flags"] & FLG_SAFE:
                continue
            # invert mA = mA_ref * exp(p - p_ref) with gamma 1
            p = regs["P_REF"] / 4096.0 + math.log(max(seen["setpoint"], 1) / regs["MA_REF"])
            measured = frames[k + lookahead]["metric"] / 4096.0
            count += 1
            error_sum += abs(p - measured)
            if abs(p - measured) <= pred["limit"]:
                hits += 1
            else:
                misses.append((expected["view"], round(p - measured, 3)))
        share = hits / count if count else 0.0
        label = ""
        if "weight" in setting:
            label = "d %d, OPP_WEIGHT 0x%04x, " % (lookahead, setting["weight"])
            group = groups.setdefault((lookahead, setting["weight"]), [0, 0, 0.0])
            group[0] += hits
            group[1] += count
            group[2] += error_sum
        phantom = setting.get("phantom", "ratio %.1f" % ratio)
        place = setting.get("phantom", "ratio %.1f centre (%g, %g) mm" % (ratio, off[0], off[1]))
        lines.append("%s%s: %d of %d views within %.2f (%.1f %%)%s" % (
            label, place, hits, count, pred["limit"], 100.0 * share,
            "" if required and pred["required"] is not None else ", reported only"))
        if misses and setting.get("list_misses", True):
            lines.append("  misses (view, error): " + " ".join("%d:%+.3f" % m for m in misses))
        elif misses:
            lines.append("  misses not listed: %d" % len(misses))
        if required:
            total_hits += hits
            total += count
        if count == 0:
            fail("no views measured at %s" % phantom)
        if required and pred["required"] is not None and share < pred["required"]:
            fail("prediction target missed at %s%s: %.1f %%" % (label, phantom, 100.0 * share))
    for line in lines:
        print(line)
    for (lookahead, weight), (hits, count, error_sum) in groups.items():
        print("prediction at d %d, OPP_WEIGHT 0x%04x: %d of %d views within %.2f (%.1f %%), "
              "mean absolute error %.4f" % (lookahead, weight, hits, count, pred["limit"],
                                   100.0 * hits / count if count else 0.0,
                                   error_sum / count if count else 0.0))
    if total:
        print("prediction on every ellipse %d of %d views within %.2f (%.1f %%)%s" % (
            total_hits, total, pred["limit"], 100.0 * total_hits / total,
            "" if pred["required"] is not None else ", reported only"))


def main():
    folder = sys.argv[1]
    config = json.load(open(os.path.join(folder, "config.json")))
    frames = load_frames(folder)
    for f in frames:
        if not f["crc_ok"]:
            fail("frame seq %d with a bad CRC" % f["seq"])
        if f["reserved"]:
            fail("frame seq %d with reserved bits %04x" % (f["seq"], f["reserved"]))
    new = [f for f in frames if not f["flags"] & FLG_RESEND]
    resent = [f["seq"] for f in frames if f["flags"] & FLG_RESEND]
    if "resends" in config and sorted(set(resent)) != sorted(config["resends"]):
        fail("resent %s, expected %s" % (sorted(set(resent)), config["resends"]))
    check_limits(config, new)
    if config.get("exact_frames"):
        check_exact(config, new)
    if "prediction" in config:
        check_prediction(config, new)
    if "cap_fault" in config:
        check_cap_fault(config, new)
    if "episodes" in config:
        check_episodes(config, folder, new)
    if "ecg" in config:
        ecg_check.check(folder, config, fail)
    if "stats" in config:
        for text in stats.check(folder, config):
            failures.append(text)
    if "commit_heat" in config:
        heat_check.check(folder, config, fail)
    if "event_log" in config:
        event_log.check(folder, config, fail)
    print("checked %d frames, %d resends" % (len(new), len(resent)))
    if failures:
        print("FAIL %d frame checks" % len(failures))
        return 1
    print("PASS %s %s" % (config["case"], config["build"]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
