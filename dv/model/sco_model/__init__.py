from .build import Build
from .cases import build_case, load_case
from .generation import Generation, GenerationSchedule, StimulusError
from .pipeline import Pipeline
from .plant import BandNoise, Multitone, Plant

__all__ = ["BandNoise", "Build", "Generation", "GenerationSchedule", "Multitone", "Pipeline", "Plant",
           "StimulusError", "build_case", "load_case"]
