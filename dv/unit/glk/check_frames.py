#!/usr/bin/env python3
# ============================================================================
# check_frames.py : zlib check of every command frame's CRC
# ============================================================================
import sys
import zlib


def main():
    bad = 0
    frames = 0
    with open(sys.argv[1]) as f:
        for number, line in enumerate(f, 1):
            data = bytes.fromhex(line.strip())
            if len(data) != 16:
                print(f"FAIL frame {number}: {len(data)} bytes")
                bad += 1
                continue
            frames += 1
            expected = zlib.crc32(data[:12])
            sent = int.from_bytes(data[12:], "little")
            if sent != expected:
                bad += 1
                if bad <= 10:
                    print(f"FAIL frame {number}: CRC {sent:08x}, zlib {expected:08x}")
    if frames == 0:
        print("FAIL no frames")
        return 1
    if bad:
        return 1
    print(f"PASS zlib crc32 of {frames} frames")
    return 0


if __name__ == "__main__":
    sys.exit(main())
