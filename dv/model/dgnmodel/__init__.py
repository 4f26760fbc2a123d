from . import regs
from .block import Dgn
from .lane import ModelError
from .records import Record
from .sequencer import NotBuiltError

__all__ = ["Dgn", "ModelError", "NotBuiltError", "Record", "regs"]
