"""MAC control frame rules of the receive path, from the transaction-level model."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from kpmodel import pfcrx  # noqa: E402
from kpmodel.pfcrx import PRIOS  # noqa: E402,F401

MIN_FRAME = 64
PFC_GROUP = pfcrx.PFC_DST
OUTCOMES = {pfcrx.RUNT: "runt", pfcrx.FCS: "fcs", pfcrx.CONSUMED: "discard"}


def is_control(frame, beat_bytes):
    """A frame is a control frame when its first beat holds at least 14 bytes and bytes 12 and 13 are 0x88 0x08."""
    return pfcrx.is_control(frame[:beat_bytes])


def control_outcome(frame, tuser, mac_addr):
    """The first matching row of the control frame table, with the pause record when acted on."""
    kind = pfcrx.classify(frame, tuser, mac_addr.to_bytes(6, "big"))
    if kind.kind == pfcrx.ACTED:
        return "pause", (kind.enables, kind.times)
    return OUTCOMES[kind.kind], None


def data_outcome(frame, tuser, max_frame):
    """The runt or FCS event of a data frame received from its start on an enabled port, or None."""
    if len(frame) < MIN_FRAME and len(frame) <= max_frame:
        return "runt"
    if len(frame) > max_frame:
        return None
    return "fcs" if tuser else None
