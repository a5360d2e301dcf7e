"""Order of the jobs of every step, longest path first, and the cores make ci shares out."""

import os
import selectors
import socket
import threading
import time
from contextlib import contextmanager

# Socket of the slot server that make ci runs for its steps
POOL_ENV = "CI_POOL"

TABLE = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv",
                                     "job_times.tsv"))

# A job the table does not know yet counts as half its time-out, which starts it among
# the long ones instead of last
UNKNOWN_SHARE = 0.5


def read_table(path=TABLE):
    """Processor seconds of every measured job, as {(step, job): seconds}."""
    times = {}
    if not os.path.exists(path):
        return times
    with open(path) as table:
        for line in table:
            if line.startswith("#") or line.startswith("step\t") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            try:
                times[(fields[0], fields[1])] = float(fields[3])
            except (IndexError, ValueError):
                raise ValueError("%s: cannot parse '%s'" % (path, line.rstrip()))
    return times


def estimate(times, step, job, timeout):
    return times.get((step, job), UNKNOWN_SHARE * timeout)


class Times:
    def __init__(self, name, started, seconds, cpu):
        self.name = name
        self.started = started
        self.seconds = seconds
        self.cpu = cpu


def write_times(path, results, began, after=None):
    """Start, wall and processor seconds of each job in the order they started, and the
    job each one waited for."""
    after = after or {}
    os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    with open(path, "w") as table:
        table.write("job\tstart\twall\tcpu\tafter\n")
        for result in sorted(results, key=lambda result: result.started):
            table.write("%s\t%.1f\t%.1f\t%.1f\t%s\n" % (
                result.name, result.started - began, result.seconds, result.cpu,
                after.get(result.name, "")))


class Job:
    def __init__(self, name, work, seconds, after=None):
        self.name = name
        self.work = work
        self.seconds = seconds
        self.after = after
        self.priority = None
        self.result = None
        self.error = None
        self.done = False


def path_length(job, jobs):
    """Seconds from the start of a job to the end of the longest chain of jobs after it."""
    if job.priority is None:
        followers = [other for other in jobs if other.after is job]
        job.priority = job.seconds + max([path_length(other, jobs) for other in followers] + [0])
    return job.priority


def run_jobs(jobs, workers):
    """Run jobs on a number of threads. A ready job with the longest path ahead of it goes
    first, and a job waits until the one it comes after has ended. Returns the results in
    the order the jobs were given."""
    for job in jobs:
        path_length(job, jobs)
    pending = list(jobs)
    ready = threading.Condition()

    def take():
        with ready:
            while pending:
                free = [job for job in pending if job.after is None or job.after.done]
                if free:
                    job = max(free, key=lambda job: job.priority)
                    pending.remove(job)
                    return job
                ready.wait()
        return None

    def worker():
        job = take()
        while job is not None:
            try:
                with slot(job.priority):
                    job.result = job.work()
            except BaseException as error:
                job.error = error
            with ready:
                job.done = True
                ready.notify_all()
            job = take()

    threads = [threading.Thread(target=worker) for _ in range(max(workers, 1))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    for job in jobs:
        if job.error is not None:
            raise job.error
    return [job.result for job in jobs]


@contextmanager
def slot(priority):
    """Hold one of make ci's cores for the length of a job. Outside make ci it holds
    nothing, and the step's own job count is the limit."""
    address = os.environ.get(POOL_ENV)
    if not address:
        yield
        return
    connection = socket.socket(socket.AF_UNIX, socket.SOCK_STREAM)
    try:
        connection.connect(address)
        connection.sendall(b"%.1f\n" % priority)
        if connection.recv(16) != b"go\n":
            raise RuntimeError("slot server at %s closed the request" % address)
        yield
    finally:
        connection.close()


class Pool:
    """Slot server. A waiting job with the longest path gets the next free slot, and a slot
    comes free when its job closes the connection, even when the job's process dies.
    Nothing is handed out for the first few seconds, until every step has asked for its
    longest jobs, because the first to ask would otherwise take the cores."""

    def __init__(self, path, slots, hold=3.0):
        self.path = path
        self.slots = slots
        self.opens = time.time() + hold
        self.busy = 0
        self.peak = 0
        self.busy_seconds = 0.0
        self.granted = 0
        self.waiting = []
        self.requests = {}
        self.counter = 0
        self.changed = time.time()
        if os.path.exists(path):
            os.unlink(path)
        self.listener = socket.socket(socket.AF_UNIX, socket.SOCK_STREAM)
        self.listener.bind(path)
        self.listener.listen(256)
        self.selector = selectors.DefaultSelector()
        self.selector.register(self.listener, selectors.EVENT_READ)
        self.stopping = False
        self.thread = threading.Thread(target=self.serve, daemon=True)
        self.thread.start()

    def account(self, change):
        now = time.time()
        self.busy_seconds += self.busy * (now - self.changed)
        self.changed = now
        self.busy += change
        self.peak = max(self.peak, self.busy)

    def grant(self):
        if time.time() < self.opens:
            return
        self.waiting.sort(key=lambda request: (-request[0], request[1]))
        while self.waiting and self.busy < self.slots:
            _, _, connection = self.waiting.pop(0)
            try:
                connection.sendall(b"go\n")
            except OSError:
                self.drop(connection)
                continue
            self.requests[connection] = "granted"
            self.granted += 1
            self.account(1)

    def drop(self, connection):
        state = self.requests.pop(connection, None)
        if state == "granted":
            self.account(-1)
        self.waiting = [request for request in self.waiting if request[2] is not connection]
        self.selector.unregister(connection)
        connection.close()

    def serve(self):
        while not self.stopping:
            for key, _ in self.selector.select(timeout=0.5):
                if key.fileobj is self.listener:
                    connection, _ = self.listener.accept()
                    self.requests[connection] = b""
                    self.selector.register(connection, selectors.EVENT_READ)
                    continue
                connection = key.fileobj
                try:
                    data = connection.recv(64)
                except OSError:
                    data = b""
                state = self.requests.get(connection)
                if not data:
                    self.drop(connection)
                elif isinstance(state, bytes):
                    state += data
                    self.requests[connection] = state
                    if b"\n" in state:
                        try:
                            priority = float(state.split(b"\n")[0])
                        except ValueError:
                            self.drop(connection)
                            continue
                        self.requests[connection] = "waiting"
                        self.counter += 1
                        self.waiting.append((priority, self.counter, connection))
            self.grant()

    def close(self):
        self.stopping = True
        self.thread.join()
        self.account(0)
        self.listener.close()
        if os.path.exists(self.path):
            os.unlink(self.path)
