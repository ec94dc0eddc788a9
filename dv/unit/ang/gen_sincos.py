#!/usr/bin/python3
# ============================================================================
# gen_sincos.py : model results of every angle for tb_sincos
# ============================================================================
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ang_model as model  # noqa: E402


def main():
    path = os.path.join(sys.argv[1], "sincos.hex")
    with open(path, "w") as handle:
        for angle in range(1 << 20):
            sin2, cos2 = model.sincos(angle)
            handle.write("%04x%04x\n" % (sin2 & 0xFFFF, cos2 & 0xFFFF))


if __name__ == "__main__":
    main()
