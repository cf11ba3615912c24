"""MAC control frame rules of the receive path, taken from the interface specification."""

MIN_FRAME = 64
HEAD_BYTES = 14
CTRL_TYPE = b"\x88\x08"
PFC_OPCODE = 0x0101
PFC_GROUP = bytes.fromhex("0180c2000001")
PRIOS = 8


def is_control(frame, beat_bytes):
    """A frame is a control frame when its first beat holds at least 14 bytes and bytes 12 and 13 are 0x88 0x08."""
    first = frame[:beat_bytes]
    return len(first) >= HEAD_BYTES and first[12:14] == CTRL_TYPE


def pause_record(frame):
    """Enable bits 7:0 and the eight pause times of an acted-on frame."""
    vector = int.from_bytes(frame[16:18], "big")
    times = tuple(int.from_bytes(frame[18 + 2 * prio:20 + 2 * prio], "big") for prio in range(PRIOS))
    return vector & 0xFF, times


def control_outcome(frame, tuser, mac_addr):
    """The first matching row of the control frame table, with the pause record when acted on."""
    if len(frame) < MIN_FRAME:
        return "runt", None
    if tuser:
        return "fcs", None
    destination_ok = frame[0:6] in (PFC_GROUP, mac_addr.to_bytes(6, "big"))
    opcode = int.from_bytes(frame[14:16], "big")
    if len(frame) == MIN_FRAME and destination_ok and opcode == PFC_OPCODE:
        return "pause", pause_record(frame)
    return "discard", None


def data_outcome(frame, tuser, max_frame):
    """The runt or FCS event of a data frame received from its start on an enabled port, or None."""
    if len(frame) < MIN_FRAME and len(frame) <= max_frame:
        return "runt"
    if len(frame) > max_frame:
        return None
    return "fcs" if tuser else None
