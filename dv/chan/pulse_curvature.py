#!/usr/bin/env python3
import argparse
import sys

import numpy as np

from cuwb_chan import PULSE_ROLLOFF, pulse_shape


# 2*Lb - La - Lc in the units of LG (64 per octave of power) for a path on a
# tap, with the taps half a chip apart
def curvature(rolloff):
    amplitude = np.abs(pulse_shape(np.array([-0.5, 0.0, 0.5]), rolloff))
    log_power = 64.0 * np.log2(amplitude ** 2)
    return 2 * log_power[1] - log_power[0] - log_power[2]


def main(argv=None):
    parser = argparse.ArgumentParser(description="EDGE_CURV of a raised-cosine transmit pulse")
    parser.add_argument("rolloff", type=float, nargs="*", default=[PULSE_ROLLOFF])
    args = parser.parse_args(argv)
    for rolloff in args.rolloff:
        value = curvature(rolloff)
        print(f"rolloff {rolloff:g} curvature {value:.3f} edge_curv {int(round(value))}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
