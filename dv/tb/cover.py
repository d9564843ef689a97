import os
from pathlib import Path

_seen = set()


def _points_file():
    results = os.environ.get("COCOTB_RESULTS_FILE")
    if not results:
        return None
    return Path(results).parent / "cover_points.txt"


def hit(name):
    """Record a named cover point of the test plan as hit in this run.

    Each name is written once per run, beside the run's results.xml, at its
    first hit, so a run that dies later keeps what it reached.
    """
    if name in _seen:
        return
    _seen.add(name)
    path = _points_file()
    if path is not None:
        with path.open("a") as points:
            points.write(name + "\n")
