"""Hoima-DEMOD bit-true model"""

from . import (adapt, carrier, chain, feq, fixed, floatchain, front, maxlog, mon, out, params, qam, registers,
               signal, slicer, timing)

__all__ = ["adapt", "carrier", "chain", "feq", "fixed", "floatchain", "front", "maxlog", "mon", "out", "params", "qam", "registers",
           "signal", "slicer", "timing"]
