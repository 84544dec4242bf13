from .build import DEFAULT_SEED, build, run
from .harness import (
    ANTENNAS,
    CYCLE_STEP,
    TIME_MASK,
    Antenna,
    Testbench,
    Timebase,
    drive_write_setup,
    release_write,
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
    "drive_write_setup",
    "field_value",
    "release_write",
    "run",
    "status_mask",
    "time_add",
    "time_difference",
]
