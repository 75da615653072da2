"""Signal reads for the monitors that sample every core cycle."""


def uint(handle):
    """Value of a signal as an unsigned integer, 0 while a bit is not 0 or 1.

    The same value as ``int(handle.value)`` (0 where that raises ValueError),
    parsed from the simulator's bit string directly: building the LogicArray
    of ``handle.value`` and converting it takes most of the Python time of a
    monitor that reads a dozen signals in every cycle.
    """
    try:
        return int(handle._handle.get_signal_val_binstr(), 2)
    except ValueError:
        return 0
