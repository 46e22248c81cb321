# Shared job slots

import fcntl
import os
import random
import time

# A slot is one core's worth of work, held as an flock on one file of the
# folder that CI_SLOTS names. The kernel drops the lock when its holder exits,
# so a killed build never leaks a slot. Without CI_SLOTS every call is free.
FOLDER = os.environ.get("CI_SLOTS", "")
POLL = 0.3


class Slot:
    """One held slot, or nothing when no folder is set."""

    def __init__(self, handle=None):
        self.handle = handle

    def release(self):
        if self.handle is not None:
            fcntl.flock(self.handle, fcntl.LOCK_UN)
            self.handle.close()
            self.handle = None


def _names():
    return sorted(name for name in os.listdir(FOLDER) if name.startswith("slot"))


def _try_one():
    names = _names()
    random.shuffle(names)
    for name in names:
        handle = open(os.path.join(FOLDER, name), "a")
        try:
            fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
            return Slot(handle)
        except OSError:
            handle.close()
    return None


def acquire():
    """Wait for one slot."""
    if not FOLDER:
        return Slot()

    # Wait a random time before every try, the first one too. A thread that has
    # just freed a slot and asks again would otherwise always win it, and the
    # lanes that were already waiting would starve until the others ran dry.
    while True:
        time.sleep(POLL * random.random())
        slot = _try_one()
        if slot:
            return slot


def acquire_more(limit):
    """Take up to limit further slots that are free now, without waiting."""
    slots = []
    if not FOLDER:
        return slots
    while len(slots) < limit:
        slot = _try_one()
        if not slot:
            break
        slots.append(slot)
    return slots

