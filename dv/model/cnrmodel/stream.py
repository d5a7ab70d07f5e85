"""The soft-symbol stream as windows in command order.

Every window of a carrier in range ends in exactly one tlast on m_axis_soft. A found burst
sends its data symbols, and any other window sends one no-data marker beat. A command for a
carrier out of range has no stream.
"""

from dataclasses import dataclass

from . import receiver

DATA = "data"
MARKER = "marker"
NONE = "none"


@dataclass
class Window:
    carrier: int
    tag: int
    kind: str
    beats: int


def windows(results, num_carriers):
    """One Window per command, in command order."""
    stream = []
    for item in results:
        command = item.command
        if command.carrier >= num_carriers:
            stream.append(Window(command.carrier, command.tag, NONE, 0))
        elif item.outcome == receiver.OUTCOME_FOUND:
            stream.append(Window(command.carrier, command.tag, DATA, command.payload))
        else:
            stream.append(Window(command.carrier, command.tag, MARKER, 1))
    return stream

