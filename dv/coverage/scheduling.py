"""Job sharing of the coverage run"""
import heapq
import threading


class Tokens:
    """Shares the allowed number of concurrent jobs between builds and test runs."""

    def __init__(self, count):
        self.count = count
        self.free = count
        self.condition = threading.Condition()

    def take(self, wanted):
        """Take up to the wanted number of jobs, at least one, without waiting for more than one."""
        with self.condition:
            while self.free < 1:
                self.condition.wait()
            taken = min(wanted, self.free)
            self.free -= taken
        return taken

    def give(self, count):
        with self.condition:
            self.free += count
            self.condition.notify_all()


class Scheduler:
    """Runs builds and tests on a fixed number of threads, longest remaining path first."""

    def __init__(self, workers):
        self.heap = []
        self.order = 0
        self.outstanding = 0
        self.condition = threading.Condition()
        self.results = []
        self.threads = [threading.Thread(target=self.work, daemon=True) for _ in range(workers)]
        for thread in self.threads:
            thread.start()

    def submit(self, priority, function, *args):
        with self.condition:
            heapq.heappush(self.heap, (-priority, self.order, function, args))
            self.order += 1
            self.outstanding += 1
            self.condition.notify_all()

    def work(self):
        while True:
            with self.condition:
                while not self.heap:
                    self.condition.wait()
                _, _, function, args = heapq.heappop(self.heap)
            result = function(*args)
            with self.condition:
                self.results.append(result)
                self.condition.notify_all()

    def next_result(self):
        """Wait for the next finished item; None once nothing is left."""
        with self.condition:
            while not self.results and self.outstanding:
                self.condition.wait()
            if not self.results:
                return None
            self.outstanding -= 1
            return self.results.pop(0)
