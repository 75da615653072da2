"""Signal reads for the monitors that sample every core cycle.

Both read the simulator's bit string and parse it directly: building the
LogicArray of ``handle.value`` and converting it takes most of the Python
time of a monitor that reads several signals in every cycle.
"""


def value(handle):
    """``int(handle.value)``: the value of a signal as an unsigned integer;
    ValueError when a bit is not 0 or 1."""
    return int(handle._handle.get_signal_val_binstr(), 2)


def uint(handle):
    """The same value, 0 while a bit is not 0 or 1."""
    try:
        return value(handle)
    except ValueError:
        return 0
