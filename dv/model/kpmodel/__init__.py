from . import packets, regs, telem
from .model import KpModel, Meta, Outcome, QpEntry, parse_header, qp_data

__all__ = ["KpModel", "Meta", "Outcome", "QpEntry", "packets", "parse_header", "qp_data", "regs", "telem"]
