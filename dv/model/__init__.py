"""Bit-exact transaction model of Itchen-UWB and its stimulus generators."""

from .itc_model import ItcCtl, ItcLed, ItcTop, ItcTx, status_bits, status_names
from .listen import LedConfig
from .timebase import TB_STEP, TIME_MASK, UNITS_PER_NS, signed_time, time_add, time_difference
from .tx import TxConfig

__all__ = [
    "ItcCtl",
    "ItcLed",
    "ItcTop",
    "ItcTx",
    "LedConfig",
    "TB_STEP",
    "TIME_MASK",
    "TxConfig",
    "UNITS_PER_NS",
    "signed_time",
    "status_bits",
    "status_names",
    "time_add",
    "time_difference",
]
