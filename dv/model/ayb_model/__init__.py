from .stream import StreamModel, parse_log, rne, sat16

__all__ = ["StreamModel", "parse_log", "rne", "sat16"]
