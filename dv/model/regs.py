# ============================================================================
# regs.py : register map, commands and status fields
# ============================================================================
"""Register addresses and fields of the APB map.

The addresses are taken from the register map of the specification. When the
software header is present, ``check_header`` compares every address with it,
which the model self-test runs.
"""

import os
import re

REGS = {
    "FEATURE": 0x0000, "CMD": 0x0004, "STATUS": 0x0008, "VAL_RESULT": 0x000C,
    "INT_STATUS": 0x0010, "INT_ENABLE": 0x0014, "SEQ": 0x0018, "HEAT_LIM": 0x001C,
    "HEAT_CHK": 0x0020, "COMMIT_COUNT": 0x0024,
    "ECG_STATUS": 0x0030, "ECG_LAST_RR": 0x0034, "ECG_MEAN": 0x0038, "ECG_R_COUNT": 0x003C,
    "EVT_STATUS": 0x0040, "EVT_HEAD": 0x0044, "EVT_DATA": 0x0048, "EVT_DROPS": 0x004C,
    "GEOMETRY": 0x0100, "NVIEWS": 0x0104, "LOOKAHEAD": 0x0108, "SCAN_MODE": 0x010C,
    "KV_SEL": 0x0110,
    "KV0": 0x0120, "KV0_LIMITS": 0x0124, "KV1": 0x0128, "KV1_LIMITS": 0x012C,
    "KV2": 0x0130, "KV2_LIMITS": 0x0134, "KV3": 0x0138, "KV3_LIMITS": 0x013C,
    "BHC_C1": 0x0140, "BHC_C2": 0x0144, "BHC_C3": 0x0148,
    "HEAT_KCOOL": 0x0150, "HEAT_KHEAT": 0x0154, "HEAT_SHIFT": 0x0158, "HEAT_INIT": 0x015C,
    "ACK_DEADLINE": 0x0160, "LOOP_LATENCY": 0x0164, "VIEW_PERIOD": 0x0168,
    "FIT_DET_FLOOR": 0x016C,
    "ECG_CTRL": 0x0180, "ECG_TOL": 0x0184, "ECG_REFRACT": 0x0188, "ECG_LOSS": 0x018C,
    "MA_REF": 0x0200, "GAMMA": 0x0204, "P_REF": 0x0208, "BLEND": 0x020C,
    "ORGAN_START": 0x0210, "ORGAN_WIDTH": 0x0214, "ORGAN_RAMP": 0x0218,
    "ORGAN_FLOOR": 0x021C, "Z_ORIGIN": 0x0220, "Z_SCALE": 0x0224,
    "SLEW_UP": 0x0228, "SLEW_DOWN": 0x022C, "POWER_CAP": 0x0230, "HEAT_LIMIT": 0x0234,
    "BUDGET": 0x0238, "FALLBACK": 0x023C, "RB_TOL": 0x0240, "RB_COUNT": 0x0244,
    "OPP_WEIGHT": 0x0248,
    "ECG_GATE": 0x0250, "ECG_WINDOW": 0x0254, "ECG_RAMP": 0x0258, "ECG_FLOOR": 0x025C,
    "DRV_PCAP_MA": 0x0300, "DRV_HEAT_RECIP_LO": 0x0304, "DRV_HEAT_RECIP_HI": 0x0308,
    "DRV_NOM_INCR": 0x030C, "DRV_WINDOW": 0x0310, "DRV_ECG_SLOPE": 0x0314,
}

ZTAB_BASE = 0x4000
GTAB_BASE = 0x8000

# Registers removed by a build parameter
FEATURE_OF = {
    "BHC_C1": "BEAM_HARDENING_ON", "BHC_C2": "BEAM_HARDENING_ON", "BHC_C3": "BEAM_HARDENING_ON",
    "LOOP_LATENCY": "READBACK_ON", "RB_TOL": "READBACK_ON", "RB_COUNT": "READBACK_ON",
    "BLEND": "OPPOSITE_ON", "OPP_WEIGHT": "OPPOSITE_ON",
    "ORGAN_START": "ORGAN_WINDOW_ON", "ORGAN_WIDTH": "ORGAN_WINDOW_ON",
    "ORGAN_RAMP": "ORGAN_WINDOW_ON", "ORGAN_FLOOR": "ORGAN_WINDOW_ON",
    "Z_ORIGIN": "ZREF_ON", "Z_SCALE": "ZREF_ON",
}
ECG_REGS = ["ECG_STATUS", "ECG_LAST_RR", "ECG_MEAN", "ECG_R_COUNT", "ECG_CTRL", "ECG_TOL",
            "ECG_REFRACT", "ECG_LOSS", "ECG_GATE", "ECG_WINDOW", "ECG_RAMP", "ECG_FLOOR",
            "DRV_ECG_SLOPE"]
FEATURE_OF.update({name: "ECG_ON" for name in ECG_REGS})
READ_ONLY = {"FEATURE", "STATUS", "VAL_RESULT", "SEQ", "HEAT_LIM", "HEAT_CHK", "COMMIT_COUNT",
             "EVT_STATUS", "EVT_HEAD", "EVT_DROPS", "ECG_STATUS", "ECG_LAST_RR", "ECG_MEAN",
             "ECG_R_COUNT", "DRV_PCAP_MA", "DRV_HEAT_RECIP_LO", "DRV_HEAT_RECIP_HI",
             "DRV_NOM_INCR", "DRV_WINDOW", "DRV_ECG_SLOPE"}

FEATURE_BITS = ["ORGAN_WINDOW_ON", "ZREF_ON", "OPPOSITE_ON", "BEAM_HARDENING_ON", "READBACK_ON",
                "ECG_ON"]

# Release in FEATURE 31:24 (major) and 23:16 (minor)
RELEASE_MAJOR = 1
RELEASE_MINOR = 0
FEATURE_RELEASE = (RELEASE_MAJOR << 24) | (RELEASE_MINOR << 16)

# Commands
CMD_ENABLE = 1 << 0
CMD_DISABLE = 1 << 1
CMD_COMMIT = 1 << 2
CMD_CANCEL = 1 << 3
CMD_HIST_CLEAR = 1 << 4
CMD_SAFE_CLEAR = 1 << 5

# STATUS fields
ST_ENABLED = 1 << 0
ST_ARMED = 1 << 1
ST_ATTACHED = 1 << 2
ST_DRAINED = 1 << 3
ST_VBUSY = 1 << 4
ST_SAFE = 1 << 5
ST_HIST_KEPT = 1 << 6
ST_FIRST = 1 << 7

# INT_STATUS causes
INT_EVT_PENDING = 1 << 0
INT_EVT_OVERFLOW = 1 << 1
INT_SAFE_ENTRY = 1 << 2
INT_COMMIT_DONE = 1 << 3
INT_COMMIT_REF = 1 << 4
INT_ENABLE_REF = 1 << 5

# ECG_STATUS and ECG_CTRL fields
ECG_ST_STATE = 0x3
ECG_ST_ENABLE = 1 << 2
ECG_ST_SET_VALID = 1 << 3
ECG_ST_COUNT_SHIFT = 4
ECG_ST_COUNT = 0xF << ECG_ST_COUNT_SHIFT
ECG_CTRL_ENABLE = 1 << 0
ECG_CTRL_MCODE_SHIFT = 4

# ECG states
ECG_ACQUIRE = 0
ECG_GATING = 1
ECG_SUSPENDED = 2

# APB refusal codes in MBT_EVT_APB_REF data bits 19:17
APB_REF_UNMAPPED = 0
APB_REF_READ_ONLY = 1
APB_REF_STROBE = 2
APB_REF_STATIC = 3
APB_REF_SHADOW = 4
APB_REF_COMMAND = 5
APB_REF_ECG_LOCKED = 6
APB_REF_ECG_INVALID = 7

# Validation refusal reasons
REF_MIN_MAX = 1 << 0
REF_MIN_POWER = 1 << 1
REF_MIN_HEAT = 1 << 2
REF_MIN_BUDGET = 1 << 3
REF_FB_RANGE = 1 << 4
REF_FB_POWER = 1 << 5
REF_FB_HEAT = 1 << 6
REF_FB_BUDGET = 1 << 7
REF_BUDGET_LOWERED = 1 << 9
REF_STATIC_RANGE = 1 << 10
REF_HEAT_BELOW = 1 << 11
REF_NOT_DRAINED = 1 << 12
REF_ECG_FLOOR = 1 << 13
REF_ECG_WINDOW = 1 << 14
REF_ECG_RAMP = 1 << 15

# Event codes
EVT_CRC_FAIL = 0x01
EVT_FRAME_ERR = 0x02
EVT_RUNT = 0x03
EVT_CAP_CUT = 0x04
EVT_SAFE_ENTRY = 0x05
EVT_ACK_UNKNOWN = 0x06
EVT_ACK_LATE = 0x07
EVT_RESEND = 0x08
EVT_COMMIT_REF = 0x09
EVT_APB_REF = 0x0A
EVT_COMMIT_DONE = 0x0B
EVT_ENABLE_REF = 0x0C
EVT_SAFE_CLEAR = 0x0D
EVT_SAFE_REDUCED = 0x0E
EVT_CHK_FAIL = 0x0F
EVT_ROT_CLOSE = 0x10
EVT_ECG_SUSPEND = 0x11
EVT_ECG_CLEAR = 0x12
EVT_ECG_GATING = 0x13
ECG_EVENTS = (EVT_ECG_SUSPEND, EVT_ECG_CLEAR, EVT_ECG_GATING)

# ECG unit constants
ECG_TRIG_LAT = 3
ECG_REC_OFS = 11
ECG_REFRACT_MIN = 64

# Event FIFO entries
EVT_FIFO_DEPTH = 32

# Validation sequencer, decision cycle to result
VAL_LAT = 245


def ecg_enable_refused(tol, refract, loss):
    """Code 7 check of an ECG_CTRL write that sets the ECG enable."""
    return tol == 0 or tol >= 0x10000 or refract < ECG_REFRACT_MIN or refract >= loss


def ecg_window_reasons(gate, start, end, ramp, floor):
    """Validation reasons 13 to 15 of a set with gating on, 0 with it off."""
    if not gate & 1:
        return 0
    reasons = 0
    if floor > 0x8000:
        reasons |= REF_ECG_FLOOR
    if start == end:
        reasons |= REF_ECG_WINDOW
    if 2 * ramp > (1 << 16) - ((end - start) & 0xFFFF):
        reasons |= REF_ECG_RAMP
    return reasons


def ecg_slope(floor, ramp):
    """DRV_ECG_SLOPE, K = floor((2^15 - F) * 2^16 / W), 0 for W = 0 and for
    a floor of 1.0 or more."""
    if ramp == 0 or floor >= 0x8000:
        return 0
    return (((1 << 15) - floor) << 16) // ramp


def header_path():
    return os.path.join(os.path.dirname(__file__), "..", "..", "sw", "mbt_regs.h")


def check_header(path=None):
    """Differences between this map and the software header, or None when
    the header does not exist."""
    path = path or header_path()
    if not os.path.exists(path):
        return None
    found = {}
    for line in open(path):
        m = re.match(r"\s*#define\s+MBT_(?:REG_)?(\w+?)(?:_ADDR|_OFFSET)?\s+\(?(0x[0-9A-Fa-f]+)u?\)?", line)
        if m:
            found[m.group(1)] = int(m.group(2), 16)
    diffs = []
    for name, addr in REGS.items():
        if name in found and found[name] != addr:
            diffs.append("%s at 0x%04x in the header, 0x%04x in the map" % (name, found[name], addr))
    missing = [n for n in REGS if n not in found]
    return diffs, missing


def header_release(path=None):
    """Release fields of the software header: the values of
    ``MBT_RELEASE_MAJOR`` and ``MBT_RELEASE_MINOR``, and the two field macros
    applied to this map's ``FEATURE_RELEASE``. None when the header does not
    exist, and None in place of a value the header does not define."""
    path = path or header_path()
    if not os.path.exists(path):
        return None
    text = open(path).read()
    found = {"MBT_RELEASE_MAJOR": None, "MBT_RELEASE_MINOR": None,
             "MBT_FEATURE_MAJOR": None, "MBT_FEATURE_MINOR": None}
    for name in ("MBT_RELEASE_MAJOR", "MBT_RELEASE_MINOR"):
        m = re.search(r"^\s*#define\s+%s\s+\(?(0x[0-9A-Fa-f]+|[0-9]+)[uU]?\)?\s*$" % name,
                      text, re.M)
        if m:
            digits = m.group(1)
            found[name] = int(digits, 16 if digits.lower().startswith("0x") else 10)

    # The field macros are evaluated on FEATURE_RELEASE, so a header that
    # moves the fields disagrees although its release values match.
    for name in ("MBT_FEATURE_MAJOR", "MBT_FEATURE_MINOR"):
        m = re.search(r"^\s*#define\s+%s\(v\)\s+(.+?)\s*$" % name, text, re.M)
        if not m:
            continue
        body = re.sub(r"\b(0x[0-9A-Fa-f]+|[0-9]+)[uU]\b", r"\1", m.group(1))
        body = body.replace("(v)", "(%d)" % FEATURE_RELEASE)
        if re.fullmatch(r"[0-9A-Fa-fx()<>&|~+\- ]+", body):
            found[name] = eval(body, {"__builtins__": {}})
    return found
