from .controller import (
    AGREED,
    LONE,
    RESYNC,
    ROLLBACK,
    SPLIT,
    STOP_REPLAY,
    STOP_ROLLBACK_LIMIT,
    STOP_TOO_FEW,
    Command,
    Record,
    Event,
    Lockstep,
    ModelUndefined,
    Result,
    Settings,
    classify,
    run,
)
from .faults import Fault, ReplicaStream, Token
from .stream import Beat, Program, from_bus, marker

__all__ = [
    "AGREED", "LONE", "RESYNC", "ROLLBACK", "SPLIT", "STOP_REPLAY", "STOP_ROLLBACK_LIMIT", "STOP_TOO_FEW",
    "Beat", "Command", "Record", "Event", "Fault", "Lockstep", "ModelUndefined", "Program", "ReplicaStream", "Result",
    "Settings", "Token", "classify", "from_bus", "marker", "run",
]
