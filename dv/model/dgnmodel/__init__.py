from . import regs
from .block import Dgn
from .lane import ModelError
from .records import Record
from .sequencer import NotBuiltError
from .stream import Stream

__all__ = ["Dgn", "ModelError", "NotBuiltError", "Record", "Stream", "regs"]
