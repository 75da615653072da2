"""Parts of a test: independent measurements of one module run as separate
simulator processes, combined after all of them.

A test module that declares ``PARTS`` (a tuple of part names) and a
module-level ``combine(figures)`` runs each part in a simulator process of
its own when the runner names it (``NH_PART``): the part measures and
checks what it can alone and leaves its figures (a JSON object) in the file
``NH_PART_FILE``. When every part has passed, the runner calls
``combine({part: figures})`` of the module outside the simulator; it prints
the module's TARGET lines and returns the list of its failures, empty when
every figure is met. A part that failed, left no figures or is missing
fails the module.

Run without ``NH_PART`` (a cocotb run of the module by other means), the
test runs every part one after the other in one process and applies
``combine`` to the scoreboard itself: the same checks either way.
"""

import json
import os


class NhPartError(Exception):
    """A part's figures are missing or unreadable."""


def current():
    """The part this process runs, or None (every part)."""
    return os.environ.get("NH_PART") or None


def selected(parts):
    """The parts this process runs, in order; an unknown part name is an
    error, not an empty run."""
    part = current()
    if part is None:
        return list(parts)
    if part not in parts:
        raise NhPartError(f"part {part!r} is not one of {list(parts)}")
    return [part]


def finish(test, figures, combine):
    """End of a test body: in a part run, write the part's figures (None for
    a part that could not be measured fails it); in a whole run, apply
    ``combine`` and put its failures on the scoreboard."""
    part = current()
    if part is not None:
        value = figures.get(part)
        test.sb.expect(value is not None, f"part {part}: not measured")
        if value is not None:
            path = os.environ.get("NH_PART_FILE")
            test.sb.expect(bool(path), f"part {part}: NH_PART_FILE not set")
            if path:
                with open(path, "w") as out:
                    json.dump(value, out)
        return
    missing = [p for p, v in figures.items() if v is None]
    test.sb.expect(not missing, f"parts not measured: {missing}")
    if missing:
        return
    for failure in combine(figures):
        test.sb.expect(False, failure)


def read(paths):
    """{part: figures} from {part: JSON file}; raises NhPartError for a
    missing or unreadable file."""
    figures = {}
    for part, path in paths.items():
        try:
            with open(path) as src:
                figures[part] = json.load(src)
        except (OSError, ValueError) as err:
            raise NhPartError(f"part {part}: no figures ({err})") from err
    return figures
