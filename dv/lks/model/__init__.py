from .core import ArchState, CoreInputs, CoreModel, CoreOutputs, ProtocolError, Timing
from .hart import LISTED_CSRS, Hart, Record
from .isa import IsaResult, Store, run_program

__all__ = ["ArchState", "CoreInputs", "CoreModel", "CoreOutputs", "Hart", "IsaResult", "LISTED_CSRS",
           "ProtocolError", "Record", "Store", "Timing", "run_program"]
