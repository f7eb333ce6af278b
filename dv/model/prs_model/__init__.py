from . import build, job, numerics, packing, reference, stream
from .job import Config, Descriptor, Engine, Faults, ModelMemory, run_job

__all__ = [
    "build", "job", "numerics", "packing", "reference", "stream",
    "Config", "Descriptor", "Engine", "Faults", "ModelMemory", "run_job",
]
