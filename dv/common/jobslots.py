"""Job slots shared with the calling make.

A runner started by make owns one job slot. It may take more from make's
jobserver, so that the cases of several targets share the cores that make was
given instead of each target starting a fixed number of its own. Without a
jobserver the runner uses the count it was given.
"""

import os
import re
import select
import threading


def make_jobs():
    """The job count given to the calling make, or None."""
    flags = os.environ.get("MAKEFLAGS", "")
    match = re.search(r"(?:^|\s)-j(\d+)", flags)
    return int(match.group(1)) if match else None


class JobSlots:
    def __init__(self, fallback):
        self.fifo = None
        flags = os.environ.get("MAKEFLAGS", "")
        match = re.search(r"--jobserver-auth=fifo:(\S+)", flags)
        if match:
            try:
                self.fifo = os.open(match.group(1), os.O_RDWR | os.O_NONBLOCK)
            except OSError:
                self.fifo = None
        self.width = make_jobs() if self.fifo is not None and make_jobs() else fallback
        self.own = threading.Lock()
        self.spare = threading.Semaphore(max(self.width - 1, 0))

    def acquire(self):
        """Blocks until a slot is free and returns its token, None for the own slot."""
        while True:
            if self.own.acquire(blocking=False):
                return None
            if self.fifo is None:
                if self.spare.acquire(timeout=0.2):
                    return b""
                continue
            ready, _, _ = select.select([self.fifo], [], [], 0.2)
            if not ready:
                continue
            try:
                token = os.read(self.fifo, 1)
            except BlockingIOError:
                continue
            if token:
                return token

    def release(self, token):
        if token is None:
            self.own.release()
        elif token == b"":
            self.spare.release()
        else:
            os.write(self.fifo, token)

    def run(self, function, *args):
        token = self.acquire()
        try:
            return function(*args)
        finally:
            self.release(token)
