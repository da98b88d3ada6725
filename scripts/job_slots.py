import contextlib
import os
import re
import threading

AUTH = re.compile(r"--jobserver-auth=fifo:(\S+)")


class Slots:
    """Job slots of the jobserver of the make that started the script.

    Under make -jN every simulation, build or proof of the runners takes a
    slot, so targets run side by side share N slots. A runner has one slot
    of its own while make runs it and takes the others from the jobserver's
    pipe. Without a jobserver the runner's --jobs is the only limit. A token
    is taken one at a time, never while another is awaited, so runners that
    wait cannot hold each other up.
    """

    def __init__(self):
        self.lock = threading.Lock()
        self.own_free = True
        self.fd = None
        match = AUTH.search(os.environ.get("MAKEFLAGS", ""))
        if match:
            try:
                self.fd = os.open(match.group(1), os.O_RDWR)
            except OSError:
                self.fd = None

    @contextlib.contextmanager
    def take(self):
        if self.fd is None:
            yield
            return
        with self.lock:
            own, self.own_free = self.own_free, False
        token = None
        try:
            if not own:
                token = os.read(self.fd, 1)
            yield
        finally:
            # every token goes back, or the make above is left with fewer slots
            if token:
                os.write(self.fd, token)
            if own:
                with self.lock:
                    self.own_free = True

    def call(self, function, *args):
        with self.take():
            return function(*args)


SLOTS = Slots()
