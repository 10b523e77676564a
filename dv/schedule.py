import concurrent.futures
import os
import pathlib
import select
import shlex
import sys
import threading

# The runners share make's job slots when make runs with -j, so that every target of one
# make call draws on the same budget. Each runner holds one slot from make for itself and
# takes one more from the jobserver for every further job that runs at once.
HELD = object()


def jobserver_files():
    """Read and write descriptors of make's jobserver, or None without one."""
    for word in shlex.split(os.environ.get("MAKEFLAGS", "")):
        if not word.startswith(("--jobserver-auth=", "--jobserver-fds=")):
            continue
        value = word.split("=", 1)[1]
        try:
            if value.startswith("fifo:"):
                descriptor = os.open(value[5:], os.O_RDWR | os.O_NONBLOCK)
                return descriptor, descriptor
            read, write = (int(part) for part in value.split(","))
            os.fstat(read)
            os.fstat(write)
            return read, write
        except (OSError, ValueError):
            return None
    return None


class JobSlots:
    def __init__(self):
        self.files = jobserver_files()
        self.held_free = True
        self.lock = threading.Lock()

    @property
    def shared(self):
        return self.files is not None

    def take(self):
        # The held slot comes back when this runner's own job ends, so a wait for a token must
        # look at it again. A runner that only waited on the jobserver deadlocked once every
        # slot of make was held by a runner waiting in the same way.
        while True:
            with self.lock:
                if self.held_free:
                    self.held_free = False
                    return HELD
            if self.files is None:
                return HELD
            ready, _, _ = select.select([self.files[0]], [], [], 0.2)
            if not ready:
                continue
            try:
                token = os.read(self.files[0], 1)
            except (BlockingIOError, InterruptedError):
                continue
            if token:
                return token

    def give(self, token):
        if token is HELD:
            with self.lock:
                self.held_free = True
            return
        os.write(self.files[1], token)


def run_in_order(function, items, jobs, slots, done=None):
    """Start function on the items in their order, at most jobs at once, each in a job slot.

    The slot is taken before a job is handed to a thread, so the jobs start in order even when
    several wait for the jobserver. Returns the results in the order of the items.
    """
    limit = threading.Semaphore(max(1, jobs))

    def one(item, token):
        try:
            result = function(item)
            if done:
                done(result)
            return result
        finally:
            slots.give(token)
            limit.release()

    futures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        for item in items:
            limit.acquire()
            futures.append(pool.submit(one, item, slots.take()))
    return [future.result() for future in futures]


# LONGEST FIRST
# dv/times.tsv holds the seconds of each test and proof from earlier runs. Anything it does not
# list starts first, because it may be long, and the rest start longest first.
TIMES_FILE = pathlib.Path(__file__).resolve().parent / "times.tsv"


def read_times(path=TIMES_FILE):
    times = {}
    if not path.exists():
        return times
    for raw in path.read_text().splitlines():
        if not raw.strip() or raw.startswith("#"):
            continue
        suite, name, seconds = raw.split("\t")
        times[(suite, name)] = float(seconds)
    return times


def longest_first(suite, names, times=None):
    times = read_times() if times is None else times
    known = [name for name in names if (suite, name) in times]
    unknown = [name for name in names if (suite, name) not in times]
    return unknown + sorted(known, key=lambda name: -times[(suite, name)])


if __name__ == "__main__":
    print(" ".join(longest_first(sys.argv[1], sys.argv[2:])))
