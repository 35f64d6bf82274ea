"""Transaction-level reference model of the blooming suppressor."""

from .build import Build
from .model import run_scene
from .scene import read_scene, write_scene

__all__ = ["Build", "run_scene", "read_scene", "write_scene"]
