# Ring model

from dataclasses import dataclass

from . import job

INDEX_MASK = 0xFFFF
DESC_BURST_MAX = 8
REC_BURST_MAX = 8
COUNTED_STATUSES = range(1, 13)

# Statuses that the job queue decides when the descriptor arrives
FETCH_DECIDED = frozenset({job.ST_BAD_MODE, job.ST_BAD_ORDER, job.ST_BAD_ITER_CAP,
                           job.ST_MISALIGNED, job.ST_WINDOW, job.ST_UNSUPPORTED,
                           job.ST_DESC_ERROR})


@dataclass
class RingConfig:
    sq_base: int
    sq_log2: int
    cq_base: int
    cq_log2: int
    win_base: int
    win_limit: int

    @property
    def sq_size(self):
        return 1 << self.sq_log2

    @property
    def cq_size(self):
        return 1 << self.cq_log2


def record_valid(k, cq_prod, cq_size):
    """Whether record k may be read while the block publishes cq_prod."""
    return 1 <= (cq_prod - k) % (1 << 16) <= cq_size


def status_counts(results):
    """Expected CNT_STATUS[1..12] over final job statuses (ST_OK is not counted)."""
    counts = {status: 0 for status in COUNTED_STATUSES}
    for result in results:
        if result.status in counts:
            counts[result.status] += 1
    return counts


class RingError(AssertionError):
    pass


class RingModel:
    """Expected records of one ring, fed with the descriptor bursts the block issues.

    read(addr, length) is the memory-read callback of the job model; it is used
    for descriptor bursts and for input reads, and raises job.AxiError for an
    error response. Jobs are evaluated when their descriptor burst is fetched.
    """

    def __init__(self, ring, config, read, herm_shift=job.HERM_SHIFT_RESET,
                 rank_shift=job.RANK_SHIFT_RESET, defl_shift=job.DEFL_SHIFT_RESET):
        self.ring = ring
        self.config = config
        self.read = read
        self.herm_shift = herm_shift
        self.rank_shift = rank_shift
        self.defl_shift = defl_shift
        self.enable()

    def enable(self):
        """Accepted enable: clear the indices, the error state and the job list."""
        self.sq_prod = 0
        self.sq_cons = 0
        self.jobs = []
        self.abortable = set()
        self.aborted = False
        self.error_index = None

    # Submission side

    def doorbell(self, sq_prod):
        self.sq_prod = sq_prod & INDEX_MASK

    def pending(self):
        return (self.sq_prod - self.sq_cons) & INDEX_MASK

    def descriptor_address(self, index):
        return self.config.sq_base + (index % self.config.sq_size) * job.DESC_BYTES

    def burst_limit(self):
        """Largest legal descriptor burst now, before the job-table limit."""
        addr = self.descriptor_address(self.sq_cons)
        return min(DESC_BURST_MAX, self.pending(),
                   self.config.sq_size - self.sq_cons % self.config.sq_size,
                   (job.PAGE_BYTES - addr % job.PAGE_BYTES) // job.DESC_BYTES)

    def fetch(self, count, addr=None, error=None):
        """Consume one descriptor burst of count descriptors and return its jobs.

        addr is the observed AR address, checked when given. error is the
        observed response (True for SLVERR or DECERR); when None the read
        callback decides.
        """
        if self.aborted or self.error_index is not None:
            raise RingError(f"ring {self.ring}: descriptor fetch after abort or error")
        if not 1 <= count <= self.burst_limit():
            raise RingError(f"ring {self.ring}: burst of {count} descriptors, limit {self.burst_limit()}")
        expected_addr = self.descriptor_address(self.sq_cons)
        if addr is not None and addr != expected_addr:
            raise RingError(f"ring {self.ring}: descriptor burst at 0x{addr:x}, expected 0x{expected_addr:x}")

        data = None
        if not error:
            try:
                data = bytes(self.read(expected_addr, count * job.DESC_BYTES))
            except job.AxiError:
                if error is None:
                    data = None
                else:
                    raise
        results = []
        for offset in range(count):
            index = (self.sq_cons + offset) & INDEX_MASK
            if data is None:
                result = job.JobResult(None, index, job.ST_DESC_ERROR,
                                       record=job.failed_record(0, index, job.ST_DESC_ERROR))
            else:
                desc = data[offset * job.DESC_BYTES:(offset + 1) * job.DESC_BYTES]
                result = job.run_job(desc, self.read, self.config.win_base, self.config.win_limit,
                                     index, self.herm_shift, self.rank_shift,
                                     self.defl_shift)
            results.append(result)
        self.jobs.extend(results)
        self.sq_cons = (self.sq_cons + count) & INDEX_MASK
        return results

    def fetch_all(self):
        """Fetch every pending descriptor in the largest legal bursts."""
        results = []
        while self.pending():
            results += self.fetch(self.burst_limit())
        return results

    # Abort and error state

    def abort(self, descriptors_arrived=True):
        """Ring abort: every consumed job without a final status may end ST_ABORTED.

        With descriptors_arrived the statuses decided at fetch are kept. Pass
        False when the abort may overlap a descriptor burst in flight.
        """
        self.aborted = True
        for k, result in enumerate(self.jobs):
            if descriptors_arrived and result.status in FETCH_DECIDED:
                continue
            self.abortable.add(k)

    def write_error(self, k):
        """The output write of job k returned an error (injected by the test)."""
        self.jobs[k] = self.jobs[k].with_status(job.ST_WRITE_ERROR)
        self.abortable.discard(k)

    def record_error(self, k):
        """A record burst starting at record k failed: the ring enters its error state."""
        if self.error_index is None:
            self.error_index = k

    # Completion side

    def cq_cons_write(self, cq_cons, value, cq_prod):
        """Register value after a CQ_CONS write of value, and whether it is an index error.

        A write is accepted only when it advances CQ_CONS over published records, that is
        (value - cq_cons) mod 2^16 <= (cq_prod - cq_cons) mod 2^16. A refused write keeps
        the old value and counts once as an index error.
        """
        value &= INDEX_MASK
        cq_cons &= INDEX_MASK
        if (value - cq_cons) & INDEX_MASK <= (cq_prod - cq_cons) & INDEX_MASK:
            return value, False
        return cq_cons, True

    def completion_room(self, cq_prod, cq_cons):
        """Free completion-ring slots as the job queue counts them, and an index error.

        The job queue still counts an occupancy above the ring's size as no free slot, although
        the CQ_CONS write rule keeps the registers from reaching it.
        """
        used = (cq_prod - cq_cons) & INDEX_MASK
        if used > self.config.cq_size:
            return 0, True
        return self.config.cq_size - used, False

    def may_take(self, held, cq_prod, cq_cons):
        """Whether a ring that holds held entries may take one more."""
        free, _ = self.completion_room(cq_prod, cq_cons)
        return held < free

    def room_allows(self, fetched, cq_cons):
        """Whether fetched descriptors of a pass fit the completion ring behind cq_cons.

        A ring takes entries only while it holds fewer than the free slots, so every
        descriptor granted so far is either published (below CQ_PROD) or held, and the
        count never passes cq_cons + cq_size.
        """
        return (fetched - cq_cons) & INDEX_MASK <= self.config.cq_size

    def record_address(self, k):
        return self.config.cq_base + (k % self.config.cq_size) * job.RECORD_BYTES

    def records_due(self):
        """Number of records the ring will publish for the jobs consumed so far."""
        return len(self.jobs) if self.error_index is None else self.error_index

    def allowed(self, k):
        """Job results that record k may report."""
        result = self.jobs[k]
        outcomes = [result]
        if k in self.abortable:
            outcomes.append(result.with_status(job.ST_ABORTED))
        return outcomes

    def expected_records(self):
        """Records in ring order when no abort takes effect."""
        return [result.record for result in self.jobs[:self.records_due()]]

    def match_record(self, k, data):
        """The job result that record bytes data at position k stand for; raises on a mismatch."""
        if k >= self.records_due():
            raise RingError(f"ring {self.ring}: record {k} beyond the {self.records_due()} due")
        record = job.Record.from_bytes(data)
        for outcome in self.allowed(k):
            if outcome.record == record:
                return outcome
        wanted = " or ".join(str(outcome.record) for outcome in self.allowed(k))
        raise RingError(f"ring {self.ring} record {k}: got {record}, expected {wanted}")

    def check_record_burst(self, k, count, addr, cq_cons, strobes=None):
        """Rules of one record burst that starts at record k."""
        size = self.config.cq_size
        if not 1 <= count <= REC_BURST_MAX:
            raise RingError(f"ring {self.ring}: record burst of {count}")
        if addr != self.record_address(k) - self.record_address(k) % job.BEAT_BYTES:
            raise RingError(f"ring {self.ring}: record burst at 0x{addr:x} for record {k}")
        if k % size + count > size:
            raise RingError(f"ring {self.ring}: record burst crosses the completion ring wrap")
        first = self.record_address(k)
        if first // job.PAGE_BYTES != (first + count * job.RECORD_BYTES - 1) // job.PAGE_BYTES:
            raise RingError(f"ring {self.ring}: record burst crosses a 4 KB boundary")
        if (k + count - cq_cons) & INDEX_MASK > size:
            raise RingError(f"ring {self.ring}: record burst without completion-ring space")
        if strobes is not None and strobes != self.record_strobes(k, count):
            raise RingError(f"ring {self.ring}: record burst strobes do not match its records")

    def record_strobes(self, k, count):
        """Per-beat 32-bit strobes of a record burst: exactly the records written."""
        first = self.record_address(k) % job.BEAT_BYTES
        total = first + count * job.RECORD_BYTES
        beats = job.round_up(total) // job.BEAT_BYTES
        strobes = []
        for beat in range(beats):
            mask = 0
            for byte in range(job.BEAT_BYTES):
                position = beat * job.BEAT_BYTES + byte
                if first <= position < total:
                    mask |= 1 << byte
            strobes.append(mask)
        return strobes
