"""Build parameters"""

from dataclasses import dataclass

LEVEL_A = (1448, 648, 316, 157, 78, 39)

IN_W = 14
SMP_W = 16
TAP_W = 18
TAP_FRAC = 15
TAP_ACC_W = 30
LLR_W = 6
LLR_MAX = 31
CNT_W = 32
NLLR = 12
FOLD = 4
D_ADAPT = 12
D_CAR = 8

PATH_HH, PATH_HV, PATH_VH, PATH_VV = 0, 1, 2, 3
POL_H, POL_V = 0, 1

TUSER_ORDER_LSB = 32
TUSER_LOCK_BIT = 35
TUSER_GAP_BIT = 36


@dataclass(frozen=True)
class Build:
    name: str
    npol: int
    ntaps: int
    max_order: int

    @property
    def npath(self):
        return self.npol * self.npol

    @property
    def nbank(self):
        return self.ntaps // FOLD

    @property
    def small(self):
        return self.name == "small"


LARGE = Build("large", 2, 64, 5)
SMALL = Build("small", 1, 32, 4)


def get_build(build):
    """Return the Build for 'large', 'small' or a Build instance."""
    if isinstance(build, Build):
        return build
    return {"large": LARGE, "small": SMALL}[build]


def path_source(path):
    """Input polarization that feeds a butterfly path (HH, VH take H; HV, VV take V)."""
    return path % 2


def path_output(path):
    """Output polarization that a butterfly path adds into."""
    return path // 2
