"""Transaction-level reference model of the histogram engine."""

from .build import Build
from .model import run_scene
from .scene import HistScene, read_scene, write_scene

__all__ = ["Build", "HistScene", "run_scene", "read_scene", "write_scene"]
