from dataclasses import dataclass

from .hist import Start

KIND_TABLE_BIT = 3
CREDIT_EXTRA = 29

RUN = "run"
SPARE_WAIT = "spare wait"
PROGRAM = "program"
READY = "ready"


def table_bound(code_width):
    return (1 << (code_width + 6)) + (1 << (code_width - 1)) + 8


def eligibility_count(code_width, window_log2):
    """E for a constant W, by the credit rule: d1 is the first decision point after d0 and
    every later one adds 2^W + 29."""
    bound = table_bound(code_width)
    credit = 0
    count = 1
    while credit < bound:
        count += 1
        credit += (1 << window_log2) + CREDIT_EXTRA
    return count


@dataclass
class Job:
    chan: int
    run_log2: int
    exc_min: int
    ens_min: int
    smooth_shift: int
    armed: int
    state: str = RUN
    d0: int = None
    started: bool = False
    result: str = None
    d1_seen: bool = False
    credit: int = 0
    ready_from: int = None
    span: list = None

    def start(self):
        return Start(chan=self.chan, run_log2=self.run_log2, capture=False)


class TableLoop:
    """Arming, channel choice, RAM ownership, table eligibility, drops and the refresh queue.
    The caller presents the cycle rules' inputs at the cycles they name."""

    def __init__(self, build):
        self.build = build
        self.reset()

    def reset(self):
        self.previous_chan = self.build.channels - 1
        self.queue = 0
        # spans (first, last) in which each channel is served, last None while it lasts
        self.service = {}
        self.rams_free = True
        self.rams_free_from = 0
        self.job = None
        self.waiting = None
        self.verify_faults = []
        self.drops = []
        self.deferred = None

    def free_at(self, cycle):
        return self.rams_free and cycle >= self.rams_free_from

    def free_rams(self, cycle):
        self.rams_free = True
        self.rams_free_from = cycle

    def serve(self, chan, cycle):
        span = [cycle, None]
        self.service.setdefault(chan, []).append(span)
        return span

    @staticmethod
    def release(span, cycle):
        if span is not None and span[1] is None:
            span[1] = cycle

    def served(self, chan, cycle):
        """The RAMs hold a run or a table of the channel in this cycle, or a check of its table
        swap is pending. The cycle that ends it still counts."""
        spans = self.service.get(chan, [])
        spans[:] = [span for span in spans if span[1] is None or span[1] >= cycle - 1]
        return any(first <= cycle and (last is None or last >= cycle) for first, last in spans)

    def choose(self, excluded, queue=None, cycle=None):
        channels = self.build.channels
        queue = self.queue if queue is None else queue
        for chan in range(channels):
            if (queue >> chan) & 1 and not excluded[chan] and not (
                    cycle is not None and self.served(chan, cycle)):
                return chan
        for step in range(1, channels + 1):
            chan = (self.previous_chan + step) % channels
            if not excluded[chan]:
                return chan
        return None

    def arm(self, decision, cfg, running, frozen, excluded, queue=None):
        """Run armed at decision point d from cycle d - 1. cfg is the configuration in effect,
        queue the refresh queue of cycle d - 1 (the present queue when None)."""
        if not running or frozen or not (cfg["kind_en"] >> KIND_TABLE_BIT) & 1:
            return None
        if not self.free_at(decision - 1) or self.job is not None:
            return None
        chan = self.choose(excluded, queue, decision - 1)
        if chan is None:
            return None
        self.job = Job(chan=chan, run_log2=cfg["run_log2"], exc_min=cfg["exc_min"],
                       ens_min=cfg["ens_min"], smooth_shift=cfg["smooth_shift"], armed=decision)
        self.previous_chan = chan
        self.rams_free = False
        self.job.span = self.serve(chan, decision)
        return self.job

    def judged(self, cycle, valid):
        """Judgement of the loop's run in cycle (done + 1)."""
        job = self.job
        if job is None or job.state != RUN:
            return
        if valid:
            job.state = SPARE_WAIT
        else:
            self.job = None
            self.free_rams(cycle + 1)
            self.release(job.span, cycle)

    def abandoned(self, done_cycle):
        job = self.job
        if job is not None and job.state == RUN:
            self.job = None
            self.free_rams(done_cycle + 1)
            self.release(job.span, done_cycle)

    def spare_free(self, cycle, spare_free):
        """Sets d0 when the run waits for the spare and it is free in this cycle. Returns the
        job whose program starts in the next cycle."""
        job = self.job
        if job is None or job.state != SPARE_WAIT or not spare_free or self.waiting is not None:
            return None
        job.d0 = cycle
        job.state = PROGRAM
        return job

    def decision_ahead(self, decision, window_log2):
        """Credit of decision point d, taken in cycle d - 1. Returns the job that becomes
        eligible at d, if any."""
        job = self.job
        if job is None or job.state != PROGRAM or decision <= job.d0:
            return None
        if not job.d1_seen:
            job.d1_seen = True
            return None
        job.credit += (1 << window_log2) + CREDIT_EXTRA
        if job.credit < table_bound(self.build.code_width):
            return None
        self.free_rams(decision - 1)
        return job

    def eligible(self, job, cycle, passed):
        self.job = None
        if passed:
            job.state = READY
            job.ready_from = cycle
            self.waiting = job
        else:
            self.verify_faults.append((cycle, job.chan))
            self.release(job.span, cycle)

    def table_ready(self, cycle):
        waiting = self.waiting
        if waiting is None or cycle < waiting.ready_from:
            return None
        return waiting.chan

    def swapped(self, chan, cycle):
        # the caller serves the channel again while its swap is under check
        if self.waiting is not None and self.waiting.chan == chan:
            self.release(self.waiting.span, cycle)
            self.waiting = None

    def drop_check(self, cycle, excluded, frozen, owner_change, running=True, decision=False):
        """Drops in this cycle. Returns (dropped jobs, whether the spare is to be cleared).

        A waiting table that decision point `cycle` may still swap is not dropped here: settle() drops
        it after the decision unless the decision swapped it.
        """
        dropped = []
        clear = False
        job = self.job
        if job is not None and job.state != RUN:
            if excluded[job.chan] or frozen or owner_change or not running:
                dropped.append(job)
                if job.state in (PROGRAM, READY):
                    clear = True
        waiting = self.waiting
        if waiting is not None and (excluded[waiting.chan] or frozen or owner_change):
            if decision and waiting.ready_from <= cycle - 1:
                self.deferred = (cycle, waiting)
            else:
                dropped.append(waiting)
                clear = True
        for job in dropped:
            if job is self.job:
                self.job = None
                self.free_rams(cycle + 1)
            else:
                self.waiting = None
            self.drops.append((cycle, job.chan))
            self.release(job.span, cycle)
        return dropped, clear

    def settle(self, cycle):
        """After decision point `cycle`: drops a deferred waiting table that it did not swap."""
        if self.deferred is None or self.deferred[0] != cycle:
            return False
        job = self.deferred[1]
        self.deferred = None
        if self.waiting is not job:
            return False
        self.waiting = None
        self.drops.append((cycle, job.chan))
        self.release(job.span, cycle)
        return True

    def retired(self, channels):
        for chan in channels:
            self.queue |= 1 << chan

    def confirmed(self, chan):
        self.queue &= ~(1 << chan)
