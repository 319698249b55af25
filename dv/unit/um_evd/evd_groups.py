"""Group records of the EVD model for the case generators"""

import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from um_model import evd  # noqa: E402


class Recorder:
    """Keeps record(context) after every group of a model run.

    The model keeps no per-group values, so its group method is wrapped.
    """

    def __init__(self, record):
        self.groups = []
        self.record = record

    def install(self):
        recorder = self
        add = evd._Context._add

        def record_add(context, *args, **kwargs):
            add(context, *args, **kwargs)
            recorder.groups.append(recorder.record(context))

        evd._Context._add = record_add
