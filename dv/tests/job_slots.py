import os
import re
import threading
import time


class JobSlots:
    """Job slots shared with the make that started this process, or a fixed number outside make.

    Under the jobserver of make -jN (fifo style, the default of GNU make 4.4) the process holds one
    slot of its own and takes a token for every further job. No more than `jobs` run at once either way.
    """

    def __init__(self, jobs):
        self.limit = threading.Semaphore(max(1, jobs))
        self.lock = threading.Lock()
        self.own_free = True
        self.fd = None
        auth = re.findall(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if auth:
            try:
                self.fd = os.open(auth[-1], os.O_RDWR | os.O_NONBLOCK)
            except OSError:
                self.fd = None

    @property
    def shared(self):
        return self.fd is not None

    def acquire(self):
        """Waits for a free slot and returns its token for release()."""
        self.limit.acquire()
        while True:
            with self.lock:
                if self.own_free:
                    self.own_free = False
                    return b""
            if not self.shared:
                return b"+"
            # polled, so that the own slot is taken as soon as a job gives it back
            try:
                token = os.read(self.fd, 1)
                if token:
                    return token
            except BlockingIOError:
                pass
            time.sleep(0.2)

    def release(self, token):
        if token == b"":
            with self.lock:
                self.own_free = True
        elif self.shared:
            os.write(self.fd, token)
        self.limit.release()
