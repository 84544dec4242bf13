from .build import DEFAULT_SEED, build, run
from .harness import (
    ANTENNAS,
    CYCLE_STEP,
    TIME_MASK,
    Antenna,
    Testbench,
    Timebase,
    time_add,
    time_difference,
)
from .regmap import REGISTERS, STATUS_BITS, Register, decode, field_value, status_mask

__all__ = [
    "ANTENNAS",
    "CYCLE_STEP",
    "DEFAULT_SEED",
    "REGISTERS",
    "STATUS_BITS",
    "TIME_MASK",
    "Antenna",
    "Register",
    "Testbench",
    "Timebase",
    "build",
    "decode",
    "field_value",
    "run",
    "status_mask",
    "time_add",
    "time_difference",
]
