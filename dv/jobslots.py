"""Job slots shared with GNU make's jobserver."""
import os
import re
import select
import threading


class Slots:
    """Job slots shared with make and its compilers.

    Under make -jN this takes the slots of make's jobserver, and otherwise it starts a jobserver of
    its own with --jobs slots for the makes it starts. A slot is the one this process holds itself,
    or a token of the jobserver. A build started from here runs in the slot taken for it and takes
    tokens for its further compiles, so builds and runs never hold more slots together than there are.
    """

    def __init__(self, count):
        self.own = threading.Lock()
        match = re.search(r"--jobserver-auth=(?:fifo:(\S+)|(\d+),(\d+))", os.environ.get("MAKEFLAGS", ""))
        self.pass_fds = ()
        self.read_fd = None
        try:
            if match and match.group(1):
                self.read_fd = self.write_fd = os.open(match.group(1), os.O_RDWR | os.O_NONBLOCK)
            elif match:
                read, write = int(match.group(2)), int(match.group(3))
                # A descriptor of our own, so that O_NONBLOCK is not set on make's
                self.read_fd = os.open(f"/proc/self/fd/{read}", os.O_RDONLY | os.O_NONBLOCK)
                self.write_fd = write
                self.pass_fds = (read, write)
        except OSError:
            self.read_fd = None
        self.source = "the make jobserver"
        if self.read_fd is None:
            read, write = os.pipe()
            os.set_inheritable(read, True)
            os.set_inheritable(write, True)
            os.write(write, b"+" * (max(1, count) - 1))
            os.environ["MAKEFLAGS"] = f"-j{max(1, count)} --jobserver-auth={read},{write}"
            self.read_fd = os.open(f"/proc/self/fd/{read}", os.O_RDONLY | os.O_NONBLOCK)
            self.write_fd = write
            self.pass_fds = (read, write)
            self.source = f"{max(1, count)} slots"

    def take(self):
        """Blocks until a slot is free and returns it."""
        while True:
            if self.own.acquire(blocking=False):
                return None
            if select.select([self.read_fd], [], [], 0.2)[0]:
                try:
                    token = os.read(self.read_fd, 1)
                except BlockingIOError:
                    continue
                if token:
                    return token

    def give(self, slot):
        if slot is None:
            self.own.release()
        else:
            os.write(self.write_fd, slot)
