"""Bit-exact transaction model of Itchen-UWB and its stimulus generators."""

import importlib

# names load their module on first use, so that a test importing one submodule does not import the whole model
_SOURCES = {
    "ItcCtl": "itc_model",
    "ItcLed": "itc_model",
    "ItcTop": "itc_model",
    "ItcTx": "itc_model",
    "status_bits": "itc_model",
    "status_names": "itc_model",
    "LedConfig": "listen",
    "TB_STEP": "timebase",
    "TIME_MASK": "timebase",
    "UNITS_PER_NS": "timebase",
    "signed_time": "timebase",
    "time_add": "timebase",
    "time_difference": "timebase",
    "TxConfig": "tx",
}

__all__ = sorted(_SOURCES)


def __getattr__(name):
    if name not in _SOURCES:
        raise AttributeError(f"module {__name__!r} has no attribute {name!r}")
    return getattr(importlib.import_module(f".{_SOURCES[name]}", __name__), name)
