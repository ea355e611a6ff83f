"""Reference model of the Metope-DFE transmit path."""

from . import fixed, tables
from .config import (
    UNITY_GAIN,
    CarrierConfig,
    CfrConfig,
    ChainConfig,
    DpdConfig,
    Schedule,
    identity_lut,
    random_lut,
)
from .transmit import LATENCY, ChainResult, run_chain
from . import wide

__all__ = [
    "LATENCY",
    "UNITY_GAIN",
    "CarrierConfig",
    "CfrConfig",
    "ChainConfig",
    "ChainResult",
    "DpdConfig",
    "Schedule",
    "fixed",
    "identity_lut",
    "random_lut",
    "run_chain",
    "tables",
]
