"""Slots for simulations and builds, shared with make's jobserver when make runs us."""
import contextlib
import errno
import os
import re
import select
import shlex
import threading


class Slots:
    """At most `limit` slots at once, each also a job of make's jobserver when there is one.

    A process that make starts holds one job of its own, which the first slot takes. Every
    further slot reads a token from the jobserver and writes it back when it is freed. A
    waiting thread polls, so that it also sees our own job come free.
    """

    def __init__(self, limit):
        self.limit = max(1, limit)
        self.held = 0
        self.own_free = True
        self.condition = threading.Condition()
        self.read_fd, self.write_fd = self._jobserver()

    @staticmethod
    def _jobserver():
        auth = None
        for word in shlex.split(os.environ.get("MAKEFLAGS", "")):
            match = re.match(r"--jobserver-auth=(.*)", word)
            if match:
                auth = match.group(1)
        if not auth:
            return None, None
        if not auth.startswith("fifo:"):
            # The pipe of an older make is closed to recipes that it does not count as recursive
            print("jobslots: make's jobserver is no named pipe, so only the local limit counts", flush=True)
            return None, None
        fd = os.open(auth[5:], os.O_RDWR | os.O_NONBLOCK)
        return fd, fd

    @property
    def shared(self):
        return self.read_fd is not None

    def acquire(self):
        """Wait for a slot and return its token: None for our own job, else the byte read."""
        while True:
            with self.condition:
                self.condition.wait_for(lambda: self.held < self.limit)
                if self.own_free:
                    self.own_free = False
                    self.held += 1
                    return None
                if not self.shared:
                    # Outside make the limit alone counts, and our own job stands for all slots
                    self.held += 1
                    return b""
                self.held += 1
            token = self._read_token()
            if token is not None:
                return token
            with self.condition:
                self.held -= 1
                self.condition.notify_all()

    def _read_token(self):
        """A token from the jobserver, or None when our own job came free meanwhile."""
        while True:
            with self.condition:
                if self.own_free:
                    return None
            ready, _, _ = select.select([self.read_fd], [], [], 0.5)
            if not ready:
                continue
            try:
                token = os.read(self.read_fd, 1)
            except OSError as err:
                if err.errno in (errno.EAGAIN, errno.EINTR):
                    continue
                raise
            if token:
                return token

    def release(self, token):
        with self.condition:
            if token is None:
                self.own_free = True
            elif self.shared:
                os.write(self.write_fd, token)
            self.held -= 1
            self.condition.notify_all()

    @contextlib.contextmanager
    def slot(self):
        token = self.acquire()
        try:
            yield
        finally:
            self.release(token)
