#!/usr/bin/env python3
"""Regenerate the register header, compare it with the committed one and with the reset reads."""
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "include" / "bvr_regs.h"


def main():
    outdir = Path(sys.argv[1])
    failures = []

    with tempfile.TemporaryDirectory() as scratch:
        fresh = Path(scratch) / "bvr_regs.h"
        subprocess.run([sys.executable, str(ROOT / "dv" / "scripts" / "gen_reg_header.py"),
                        str(fresh)], check=True)
        if fresh.read_text() != HEADER.read_text():
            failures.append("include/bvr_regs.h differs from the one generated from rtl/bvr_pkg.sv")

    # Every register with a reset value in the header must read it after reset
    defines = dict(re.findall(r"#define (BVR_\w+) (0x[0-9A-F]+|\d+)u", HEADER.read_text()))
    image = {}
    for line in (outdir / "reset_image.txt").read_text().split("\n"):
        if line.strip():
            address, value = line.split()
            image[int(address, 16)] = int(value, 16)
    checked = 0
    for name, address in defines.items():
        if not name.endswith("_ADDR"):
            continue
        reset = defines.get(name[:-5] + "_RESET")
        if reset is None:
            continue
        address = int(address, 0)
        if image.get(address) != int(reset, 0):
            failures.append(f"{name[:-5]} reads {image.get(address)} after reset, header says {reset}")
        checked += 1
    if checked == 0:
        failures.append("no reset value found in the header")

    for failure in failures:
        print(failure)
    print(f"{checked} reset values checked")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
