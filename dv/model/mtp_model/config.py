"""Per-chain configuration as the transmit path sees it, and the commit schedule."""

from dataclasses import dataclass, field, replace

import numpy as np

from . import fixed

UNITY_GAIN = 16384
BRANCHES = 8
LUT_ENTRIES = 64


@dataclass(frozen=True)
class CarrierConfig:
    enable: bool = False
    bw_class: int = 0
    nco_fcw: int = 0
    gain: int = UNITY_GAIN


@dataclass(frozen=True)
class CfrConfig:
    # Stage count, thresholds, windows, clipper and pulse bank; the CFR itself is in cfr.py
    stages: int = 0
    thresholds: tuple = (0, 0, 0)
    win_half: tuple = (0, 0, 0)
    clip_enable: bool = False
    clip_threshold: int = 0
    pulse_bank: int = 0
    pulse_half: tuple = (127, 127)


@dataclass(frozen=True)
class DpdConfig:
    bypass: bool = True
    lut_bank: int = 0
    branch_en: int = 0
    cross_d: tuple = (0, 0, 0, 0)
    cross_e: tuple = (0, 0, 0, 0)

    def delays(self):
        """(sample delay, envelope delay) of branches 0 to 7."""
        sample = list(range(4)) + list(self.cross_d)
        envelope = list(range(4)) + list(self.cross_e)
        return sample, envelope


@dataclass(frozen=True)
class ChainConfig:
    enable: bool = False
    carriers: tuple = (CarrierConfig(), CarrierConfig())
    cfr: CfrConfig = field(default_factory=CfrConfig)
    dpd: DpdConfig = field(default_factory=DpdConfig)
    out_gain: int = UNITY_GAIN
    wide: bool = False
    adapt_enable: bool = False

    def carrier_active(self, index):
        return bool(self.enable and self.carriers[index].enable)

    def with_carrier(self, index, **changes):
        carriers = list(self.carriers)
        carriers[index] = replace(carriers[index], **changes)
        return replace(self, carriers=tuple(carriers))


@dataclass
class Schedule:
    """Configurations of one chain by the strobe k0 from which each applies.

    The first entry must start at strobe 0 and holds the configuration in force after
    reset. Each later entry is a commit whose k0 is the COMMIT_STAMP read back.
    """

    entries: list

    def __post_init__(self):
        self.entries = sorted(self.entries, key=lambda entry: entry[0])
        if not self.entries or self.entries[0][0] != 0:
            raise ValueError("the schedule must start at strobe 0")
        starts = [k0 for k0, _ in self.entries]
        if len(set(starts)) != len(starts):
            raise ValueError("two commits at one strobe")

    @classmethod
    def fixed(cls, config):
        return cls([(0, config)])

    @property
    def configs(self):
        return [config for _, config in self.entries]

    def segment_of_strobe(self, strobes):
        starts = np.array([k0 for k0, _ in self.entries], dtype=np.int64)
        return np.searchsorted(starts, np.asarray(strobes, dtype=np.int64), side="right") - 1

    def segment_of_sample(self, samples):
        """Segment of composite sample n (and of pair n)."""
        return self.segment_of_strobe(np.asarray(samples, dtype=np.int64) // 3)

    def field(self, getter, segments):
        values = np.array([getter(config) for config in self.configs], dtype=np.int64)
        return values[segments]


def identity_lut():
    """Both banks of all eight branches at 16384 + 0j, as (bank, branch, entry, rail)."""
    lut = np.zeros((2, BRANCHES, LUT_ENTRIES, 2), dtype=np.int64)
    lut[..., 0] = UNITY_GAIN
    return lut


def random_lut(rng, spread=2000, branches_scale=None):
    """LUT banks near identity on branch 0 and small elsewhere, for random tests."""
    lut = rng.integers(-spread, spread + 1, size=(2, BRANCHES, LUT_ENTRIES, 2)).astype(np.int64)
    lut[:, 0, :, 0] += UNITY_GAIN
    if branches_scale is not None:
        lut = (lut * np.asarray(branches_scale)[None, :, None, None]).astype(np.int64)
    lut, _ = fixed.sat16(lut)
    return lut
