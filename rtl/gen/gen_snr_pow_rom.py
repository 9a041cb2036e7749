#!/usr/bin/env python3
"""Writes rtl/czf_snr_pow_rom.sv, SNR_POW[c] = 10^((22 + c/4)/10), c = -128..127, as 25-bit floats."""
from gen_snr_rom import generate


def main():
    # The six codes whose value is a power of ten are exact, and none is a tie.
    generate(__doc__.splitlines()[0], 1, "SNR_POW", "czf_snr_pow_rom", "rtl/gen/gen_snr_pow_rom.py")


if __name__ == "__main__":
    main()
