# ============================================================================
# packets.py : preview packets, command frames and CRC-32
# ============================================================================
"""Preview packets and command frames.

A view packet is a list of 32-bit beats: view number, gantry angle (bits
19:0), couch position (signed micrometres), I0 (bits 23:0), then NCH x NRG
samples with the row group outer and the channel inner, then the CRC word.
The CRC is zlib's crc32 over the bytes of every header and sample word, each
word taken least-significant byte first.

A command frame is 16 bytes sent least-significant byte first. Its payload
is three words (sequence in bits 15:0 and flags in bits 31:16 of the first,
the target view in the second, the setpoint in bits 15:0 of the third) and
the zlib crc32 of the 12 payload bytes follows.
"""

import struct
import zlib

MASK32 = 0xFFFFFFFF
HEADER_BEATS = 4
MIN_BEATS = 21
FRAME_BYTES = 16

# Frame flags
FLG_PRED_ONLY = 1 << 0
FLG_REF_ONLY = 1 << 1
FLG_SAFE = 1 << 2
FLG_CAP_CUT = 1 << 3
FLG_SAFE_REDUCED = 1 << 4
FLG_RESEND = 1 << 5
FLG_CRC_BAD = 1 << 6
FLG_FRAME_ERR = 1 << 7
FLG_ROT_START = 1 << 8
FLG_COMMIT = 1 << 9
FLG_OPP_USED = 1 << 10
FLG_FIT_USED = 1 << 11
FLG_ECG_REDUCED = 1 << 15

FLAG_NAMES = ["pred_only", "ref_only", "safe", "cap_cut", "safe_reduced",
              "resend", "crc_bad", "frame_err", "rot_start", "commit",
              "opp_used", "fit_used", "", "", "", "ecg_reduced"]


def words_to_bytes(words):
    return b"".join(struct.pack("<I", w & MASK32) for w in words)


def crc32_words(words):
    return zlib.crc32(words_to_bytes(words)) & MASK32


def build_view(view, angle, couch, i0, samples):
    """Beats of one well-formed view. ``samples`` is (nrg, nch) or flat."""
    flat = [int(s) & 0xFFFFFF for s in list(_flatten(samples))]
    body = [view & MASK32, angle & 0xFFFFF, couch & MASK32, i0 & 0xFFFFFF] + flat
    return body + [crc32_words(body)]


def _flatten(samples):
    try:
        import numpy as np
        return np.asarray(samples).reshape(-1).tolist()
    except ImportError:
        return samples


def check_view(beats):
    """True when the trailer matches the CRC of every earlier beat."""
    return len(beats) >= 2 and crc32_words(beats[:-1]) == (beats[-1] & MASK32)


def corrupt_crc(beats):
    out = list(beats)
    out[-1] ^= 0x00000001
    return out


def encode_frame(seq, flags, target, setpoint):
    payload = struct.pack("<HHIHH", seq & 0xFFFF, flags & 0xFFFF, target & MASK32,
                          setpoint & 0xFFFF, 0)
    return payload + struct.pack("<I", zlib.crc32(payload) & MASK32)


def decode_frame(data):
    """Fields of a 16-byte frame and whether its CRC is right."""
    data = bytes(data)
    if len(data) != FRAME_BYTES:
        raise ValueError("frame of %d bytes" % len(data))
    seq, flags, target, setpoint, reserved = struct.unpack("<HHIHH", data[:12])
    (crc,) = struct.unpack("<I", data[12:])
    return {
        "seq": seq,
        "flags": flags,
        "target": target,
        "setpoint": setpoint,
        "reserved": reserved,
        "crc": crc,
        "crc_ok": crc == (zlib.crc32(data[:12]) & MASK32),
    }


def flag_text(flags):
    return ",".join(n for i, n in enumerate(FLAG_NAMES) if n and flags >> i & 1) or "-"


def crc32_bitwise(data, crc=0):
    """Bit-serial reflected CRC-32, used to cross-check zlib in the self-test."""
    crc ^= MASK32
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ MASK32
