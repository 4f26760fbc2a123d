"""Job slots shared through the jobserver of the make that runs a runner."""

import contextlib
import os
import re
import threading


class JobServer:
    """Without a jobserver in MAKEFLAGS every slot is free, and the runner's
    own --jobs is the only limit."""

    def __init__(self):
        self.reader = None
        self.writer = None
        self.own_slot = threading.Lock()
        flags = os.environ.get("MAKEFLAGS", "")
        match = re.search(r"--jobserver-auth=(\S+)", flags)
        if not match:
            return
        auth = match.group(1)
        try:
            if auth.startswith("fifo:"):
                self.reader = self.writer = os.open(auth[len("fifo:"):], os.O_RDWR)
            else:
                reader, writer = (int(word) for word in auth.split(","))
                os.fstat(reader)
                os.fstat(writer)
                self.reader, self.writer = reader, writer
        except (OSError, ValueError):
            # the descriptors were not handed down, so this recipe has one job
            self.reader = self.writer = None

    @contextlib.contextmanager
    def slot(self):
        """Holds one job while the block runs. The first is the job that make
        gave the runner itself, the others are tokens taken from make."""
        if self.reader is None or self.own_slot.acquire(blocking=False):
            try:
                yield
            finally:
                if self.reader is not None:
                    self.own_slot.release()
            return
        token = os.read(self.reader, 1)
        try:
            yield
        finally:
            os.write(self.writer, token)


JOBS = JobServer()
