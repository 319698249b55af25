Interface
=========

Urmia-MDP (top level ``um_mdp``) takes jobs from four submission rings in
shared memory, decomposes one complex matrix per job and writes the factors
and a 16-byte completion record back to shared memory. You program it through
a 32-bit AXI4-Lite register port, and it reaches memory through a 256-bit
AXI4 manager with 40-bit addresses. Everything runs on one clock, ``clk_i``
(575 MHz), with one active-low asynchronous reset, ``rst_ni``.

A job is described by a 32-byte descriptor. You write descriptors into a
ring, then write the ring's submission producer index (the doorbell). The
block fetches the descriptors, checks them, reads each input matrix, runs the
decomposition and writes the output region, then writes the job's completion
record into the ring's completion ring and advances the completion producer
index. Every descriptor that the block consumes completes exactly once, and
the records of one ring are published in ring order.

This build runs QRD, sorted QRD, EVD and GMD of every order from 2 to 8.

Ports
-----

All AXI signals follow the AMBA AXI4 and AXI4-Lite protocols. ``rst_ni`` is
also ARESETn of both AXI interfaces.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, rising edge
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low, released synchronously to ``clk_i``
   * - ``m_axi_awid_o``
     - out
     - 5
     - Write ID (see AXI usage)
   * - ``m_axi_awaddr_o``
     - out
     - 40
     - Write address, 32-byte aligned
   * - ``m_axi_awlen_o``
     - out
     - 8
     - Beats minus one, at most 47
   * - ``m_axi_awsize_o``
     - out
     - 3
     - Always 3'b101 (32 bytes)
   * - ``m_axi_awburst_o``
     - out
     - 2
     - Always 2'b01 (INCR)
   * - ``m_axi_awcache_o``
     - out
     - 4
     - Always 4'b0011
   * - ``m_axi_awprot_o``
     - out
     - 3
     - Always 3'b000
   * - ``m_axi_awvalid_o``
     - out
     - 1
     - Write address valid
   * - ``m_axi_awready_i``
     - in
     - 1
     - Write address ready
   * - ``m_axi_wdata_o``
     - out
     - 256
     - Write data
   * - ``m_axi_wstrb_o``
     - out
     - 32
     - Write strobes (all ones except in record bursts)
   * - ``m_axi_wlast_o``
     - out
     - 1
     - Last beat of a burst
   * - ``m_axi_wvalid_o``
     - out
     - 1
     - Write data valid
   * - ``m_axi_wready_i``
     - in
     - 1
     - Write data ready
   * - ``m_axi_bid_i``
     - in
     - 5
     - Response ID
   * - ``m_axi_bresp_i``
     - in
     - 2
     - Write response
   * - ``m_axi_bvalid_i``
     - in
     - 1
     - Write response valid
   * - ``m_axi_bready_o``
     - out
     - 1
     - Write response ready
   * - ``m_axi_arid_o``
     - out
     - 5
     - Read ID (see AXI usage)
   * - ``m_axi_araddr_o``
     - out
     - 40
     - Read address, 32-byte aligned
   * - ``m_axi_arlen_o``
     - out
     - 8
     - Beats minus one, at most 15
   * - ``m_axi_arsize_o``
     - out
     - 3
     - Always 3'b101
   * - ``m_axi_arburst_o``
     - out
     - 2
     - Always 2'b01
   * - ``m_axi_arcache_o``
     - out
     - 4
     - Always 4'b0011
   * - ``m_axi_arprot_o``
     - out
     - 3
     - Always 3'b000
   * - ``m_axi_arvalid_o``
     - out
     - 1
     - Read address valid
   * - ``m_axi_arready_i``
     - in
     - 1
     - Read address ready
   * - ``m_axi_rid_i``
     - in
     - 5
     - Read data ID
   * - ``m_axi_rdata_i``
     - in
     - 256
     - Read data
   * - ``m_axi_rresp_i``
     - in
     - 2
     - Read response
   * - ``m_axi_rlast_i``
     - in
     - 1
     - Last beat of a burst
   * - ``m_axi_rvalid_i``
     - in
     - 1
     - Read data valid
   * - ``m_axi_rready_o``
     - out
     - 1
     - Read data ready
   * - ``s_axil_awaddr_i``
     - in
     - 12
     - Register write address
   * - ``s_axil_awprot_i``
     - in
     - 3
     - Ignored
   * - ``s_axil_awvalid_i``
     - in
     - 1
     - Write address valid
   * - ``s_axil_awready_o``
     - out
     - 1
     - Write address ready
   * - ``s_axil_wdata_i``
     - in
     - 32
     - Write data
   * - ``s_axil_wstrb_i``
     - in
     - 4
     - Byte strobes, honoured
   * - ``s_axil_wvalid_i``
     - in
     - 1
     - Write data valid
   * - ``s_axil_wready_o``
     - out
     - 1
     - Write data ready
   * - ``s_axil_bresp_o``
     - out
     - 2
     - OKAY, or SLVERR for an unmapped or unaligned address
   * - ``s_axil_bvalid_o``
     - out
     - 1
     - Write response valid
   * - ``s_axil_bready_i``
     - in
     - 1
     - Write response ready
   * - ``s_axil_araddr_i``
     - in
     - 12
     - Register read address
   * - ``s_axil_arprot_i``
     - in
     - 3
     - Ignored
   * - ``s_axil_arvalid_i``
     - in
     - 1
     - Read address valid
   * - ``s_axil_arready_o``
     - out
     - 1
     - Read address ready
   * - ``s_axil_rdata_o``
     - out
     - 32
     - Read data
   * - ``s_axil_rresp_o``
     - out
     - 2
     - OKAY, or SLVERR for an unmapped or unaligned address
   * - ``s_axil_rvalid_o``
     - out
     - 1
     - Read data valid
   * - ``s_axil_rready_i``
     - in
     - 1
     - Read data ready
   * - ``irq_o``
     - out
     - 4
     - Level interrupt of each ring, bit r for ring r

Descriptor
----------

A descriptor is 32 bytes, one AXI beat, little-endian. Bits that the table
does not name are reserved. The block ignores them, and you should write them
as zero.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 39:0
     - ``in_addr``
     - Input matrix address, 32-byte aligned
   * - 103:64
     - ``out_addr``
     - Output region address, 32-byte aligned
   * - 159:128
     - ``tag``
     - Copied into the completion record
   * - 163:160
     - ``mode``
     - 0 QRD, 1 sorted QRD, 2 EVD, 3 GMD, others reserved
   * - 167:164
     - ``order``
     - N, 2 to 8
   * - 169:168
     - ``in_fmt``
     - 0 binary16, 1 binary32, 2 fixed I/Q (Q1.15), 3 reserved
   * - 170
     - ``out_fmt``
     - 0 binary16, 1 binary32
   * - 171
     - ``shift_sel``
     - EVD shift, 0 Rayleigh quotient, 1 Wilkinson
   * - 182:176
     - ``iter_cap``
     - EVD iteration cap, 1 to 64, ignored by other modes
   * - 191:184
     - ``block_exp``
     - Signed block exponent B of a fixed I/Q input

Input matrix
------------

The input is an N x N complex matrix in row-major order. Element (r, c) sits
at ``in_addr + (r * N + c) * E``, with E = 4 bytes for binary16 and fixed I/Q
and E = 8 bytes for binary32. The real part is at the lower address. The
block reads the input as whole 32-byte beats from ``in_addr``, so it reads
``in_size`` = N * N * E bytes rounded up to a multiple of 32. Bytes past
N * N * E are read and ignored. The number formats and their conversion are
defined in the arithmetic chapter.

Output region
-------------

The output region at ``out_addr`` holds two or three matrices, each N x N
complex, row-major, real part first, in the output format (E_out = 4 bytes
for binary16, 8 for binary32). Each matrix takes A = N * N * E_out bytes
rounded up to 32. Padding bytes up to each 32-byte boundary are part of the
region and are written as zero.

.. list-table::
   :header-rows: 1

   * - Mode
     - ``out_addr``
     - ``out_addr + A``
     - ``out_addr + 2A``
     - Region size
   * - QRD
     - R
     - Q
     - none
     - 2A
   * - Sorted QRD
     - R, columns in pivot order
     - Q
     - none
     - 2A
   * - EVD
     - Eigenvalues on the diagonal
     - U
     - none
     - 2A
   * - GMD
     - R
     - Q
     - P
     - 3A

The block writes the whole region as one burst per job, split only at 4 KB
boundaries. A job that fails before storing writes nothing but its record.

Completion record
-----------------

A record is 16 bytes, little-endian. Record k of ring r (k counts from 0
after the ring was enabled) is written at ``cq_base + (k mod cq_size) * 16``.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - ``tag``
     - The descriptor's tag, 0 for ``ST_DESC_ERROR``
   * - 47:32
     - ``index``
     - The descriptor's submission index (16-bit, free running)
   * - 55:48
     - ``status``
     - Status code
   * - 63:56
     - ``flags``
     - Flag bits
   * - 87:64
     - ``perm``
     - Sorted QRD and GMD fallback pivot order, 3 bits per position,
       position 0 in bits 66:64, 0 otherwise
   * - 95:88
     - ``iterations``
     - EVD iterations or GMD equalization rounds, 0 otherwise
   * - 127:96
     - reserved
     - Written as zero

Because every consumed descriptor completes once and in ring order, record k
carries submission index k. There is no phase or valid bit. Record k is
valid exactly when ``(CQ_PROD - k) mod 2^16`` lies in 1 to ``cq_size``.
Software must read ``CQ_PROD`` and must never poll record memory for new
records, because memory can hold stale records from before a re-enable and
records of a failed burst.

Status codes
------------

A record that carries a status other than ``ST_OK`` has zero flags, zero
``perm`` and zero ``iterations``, and the job wrote nothing in its output
region, except for ``ST_WRITE_ERROR``, whose region is partly written.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 0
     - ``ST_OK``
     - Job done, factors written
   * - 1
     - ``ST_BAD_MODE``
     - ``mode`` above 3 or ``in_fmt`` equal to 3
   * - 2
     - ``ST_BAD_ORDER``
     - ``order`` outside 2 to 8
   * - 3
     - ``ST_BAD_ITER_CAP``
     - EVD with ``iter_cap`` outside 1 to 64
   * - 4
     - ``ST_MISALIGNED``
     - ``in_addr`` or ``out_addr`` not 32-byte aligned
   * - 5
     - ``ST_WINDOW``
     - Input or output outside the ring's window
   * - 6
     - ``ST_NONFINITE``
     - NaN or infinity in a float input
   * - 7
     - ``ST_NOT_HERMITIAN``
     - EVD input asymmetric beyond the tolerance
   * - 8
     - ``ST_READ_ERROR``
     - SLVERR or DECERR on a beat of the input read
   * - 9
     - ``ST_DESC_ERROR``
     - SLVERR or DECERR on the descriptor burst that carried the job
   * - 10
     - ``ST_WRITE_ERROR``
     - SLVERR or DECERR on the output write
   * - 11
     - ``ST_ABORTED``
     - Ring aborted before the job had a status
   * - 12
     - ``ST_UNSUPPORTED``
     - Valid job of a mode that the build does not run. This build runs
       every mode, so it never reports this status.

Flags
-----

Flags come with ``ST_OK`` only.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Meaning
   * - 0
     - ``FLAG_ZERO_LINE``
     - The input has a zero row or column after conversion and normalization
   * - 1
     - ``FLAG_RANK_FALLBACK``
     - GMD returned sorted QR (zero line or rank deficiency)
   * - 2
     - ``FLAG_ITER_CAP``
     - EVD reached its iteration cap and returned its last iterate
   * - 3
     - ``FLAG_ROUND_CAP``
     - GMD reached its round cap of 2N
   * - 4
     - ``FLAG_SATURATED``
     - An output part saturated to the largest finite value
   * - 5
     - ``FLAG_UNDERFLOW``
     - An output part underflowed to zero
   * - 7:6
     - reserved
     - Zero

Rings and indices
-----------------

Each ring r has a submission ring (SQ) of 2^n descriptors and a completion
ring (CQ) of 2^m records, with n and m from ``SQ_SIZE`` and ``CQ_SIZE`` (1 to
15). The four indices are 16-bit free-running counters, and an index i
addresses slot i mod size.

.. list-table::
   :header-rows: 1

   * - Index
     - Written by
     - Meaning
   * - ``SQ_PROD``
     - software
     - One past the last descriptor written (the doorbell)
   * - ``SQ_CONS``
     - block
     - One past the last descriptor fetched
   * - ``CQ_PROD``
     - block
     - One past the last record published
   * - ``CQ_CONS``
     - software
     - One past the last record software has consumed

Descriptor i is read from ``sq_base + (i mod sq_size) * 32``. The block
fetches while ``SQ_PROD - SQ_CONS`` (modulo 2^16) is nonzero. You must write
the descriptors to memory before the doorbell and must keep
``SQ_PROD - SQ_CONS`` at most ``sq_size``. The block does not check this, and
a larger value makes it fetch slots that you may be rewriting. A slot may be
rewritten once ``SQ_CONS`` has passed it.

The block publishes a record only while the completion ring has space, that
is, while ``CQ_PROD + count - CQ_CONS`` (modulo 2^16) is at most
``cq_size``. It also fetches a descriptor only when the record of that job
has a free slot (see Completion-ring room), so a ring whose completion ring
is full stalls its own fetching, never another ring.

A write of ``CQ_CONS`` is accepted only when it advances the index over
published records. With c the value of ``CQ_CONS``, w the written value and
p the value of ``CQ_PROD`` in the commit cycle, the write is accepted when

  (w - c) mod 2^16 <= (p - c) mod 2^16.

A write of the current value is accepted and changes nothing. Any other
write is an index error. It is refused, ``CQ_CONS`` keeps its value, and the
write counts once in ``CNT_INDEX_ERROR`` (see Counters). An old value written
after a re-enable has cleared the indices is the usual cause, and the ring
runs on with the value it had. Because ``CQ_PROD`` only grows between
enables, a value that you read from ``CQ_PROD`` after the enable, or any
value between it and your last accepted ``CQ_CONS``, is always accepted.

The occupancy of a completion ring, ``(CQ_PROD - CQ_CONS) mod 2^16``,
therefore never exceeds ``cq_size`` while the ring is enabled or busy, and
a wrong ``CQ_CONS`` never stalls the ring or holds a job-table entry.

Fetch arbitration and quotas
----------------------------

The job table has 128 entries. A ring takes one entry for every descriptor
when its descriptor burst is granted, before the read is sent, and holds it
until the job's record is published (or, in the error state, until the job
ends). In this section, h_r is the number of entries that ring r holds,
counted from the cycle after the grant, and q_r is its ``QUOTA``.

A ring with a nonzero quota owns q_r entries. No other ring takes them, and
the ring takes no entry beyond them, so h_r never exceeds q_r (a lowered
quota is described in Quota and weight changes). A ring with
quota 0 has no entries of its own and uses the shared entries, the ones that
no quota covers. Ring r may take an entry when

- q_r > 0 and h_r < q_r, and fewer than 128 entries are held in all, or
- q_r = 0 and the sum over all rings of max(h_s, q_s) is below 128.

Because the four quotas sum to at most 128, the sum over all rings of
max(h_s, q_s) never exceeds 128 while the quotas are unchanged, and the
table is never over-committed. Note that a ring with a quota never uses the
shared entries, even when they are free. Leave ``QUOTA`` at 0 on every ring
for a fully shared table. While the quotas sum to 128, no entry is shared,
so a ring with quota 0 fetches nothing.

A ring is eligible when it is enabled, not in its error state, not
aborting, has descriptors to fetch, has fewer than two descriptor bursts in
flight and room in its dispatch queue for its next burst, and may take an
entry under both the rule above and the completion-ring rule below.

Arbitration is deficit round robin over the rings, counted in descriptors.
Each ring has a credit. A ring may be granted a burst only while its credit
is positive, and a burst of j descriptors takes j from it, so the credit can
fall to -7. When a round starts, the credit of every enabled ring with
descriptors to fetch grows by 8w, where w is its ``WEIGHT`` (0 counts as 1), and is then
limited to 8w + 7. A ring without descriptors to fetch loses any positive
credit. Among the eligible rings with positive credit, grants go round robin.

A new round starts when some ring is eligible and no ring with positive
credit is either eligible or waiting for its own descriptor reads or
internal queues. A round is therefore not ended because the rings with
credit wait for their descriptor reads to return, and no round starts while
no ring is eligible. Grants of all rings are at least five cycles apart. A
ring that waits only for a job-table entry (its quota, or the shared
entries) or only for completion-ring room keeps its credit but does not hold
back a round for the others, so a ring whose completion ring is full never
stalls another ring.

While every ring has descriptors to fetch, no ring waits for completion-ring
room, and either every ring has ``QUOTA`` 0 or no ring waits for a job-table
entry, ring r receives the share
w_r / W of the descriptors fetched, where W is the sum of the four weights, 0
counting as 1. Over any interval within such a period, let D_r be the
descriptors of ring r, counted as the beats of its read bursts (ID 16 + r)
issued in the interval, and D the sum over the rings. Then

  \|D_r - D w_r / W\| <= 16 w_r + 112.

A ring with weight 0 is served like a ring with weight 1. The bound follows
from the credit range (-7 to 8w + 7) and allows for the bursts that are
granted but not yet sent on the read address channel at either end of the
interval. Shares are not kept while rings wait for job-table entries under
different quotas, or while a ring waits for completion-ring room, because
such a ring does not hold back the others. A ring whose completion ring is
small or whose records are consumed slowly can therefore fetch far less than
its share, and the other rings take the rest.

A descriptor burst of ring r fetches at most the minimum of:

- 8;
- ``SQ_PROD - SQ_CONS``;
- the slots up to the submission ring's wrap;
- the slots up to the next 4 KB boundary;
- the entries the ring may take;
- the completion slots not yet promised, ``cq_size - (f_r - CQ_CONS) mod
  2^16`` (see Completion-ring room).

Each ring queues up to 32 checked descriptors for dispatch, counting the
descriptors of its bursts still in flight. A burst is never shortened to fit
this queue. When the queue cannot take the whole burst, the ring waits until
it can, so a ring with a backlog is sent bursts of 8 unless one of the bounds
above is lower. ``SQ_CONS`` moves past a descriptor when its beat has
arrived, and never before.

Completion-ring room
~~~~~~~~~~~~~~~~~~~~

Every job that a ring takes an entry for already has a free slot in the
ring's completion ring, so every held job can publish its record whatever it
ends with (done, rejected, aborted or failed). Let f_r be the index of the
next descriptor that ring r fetches, that is ``SQ_CONS`` plus the
descriptors of granted bursts whose beats have not arrived. In addition to
the quota rule, ring r may take an entry for descriptor f_r only when

  (f_r + 1 - ``CQ_CONS``) mod 2^16 <= ``cq_size``

and the occupancy ``(CQ_PROD - CQ_CONS) mod 2^16`` is at most ``cq_size``.
Record i is written to slot i mod ``cq_size``, so the first condition says
that this slot has been consumed. The second condition always holds, because
the register refuses any ``CQ_CONS`` outside the published records, and the
job queue keeps it only as a guard. Put another way, the jobs of ring r whose
records are not yet published never outnumber the free slots,
``cq_size - (CQ_PROD - CQ_CONS) mod 2^16``. An entry whose record has been
published no longer counts, although the job table frees it later (see
Enable and re-enable). A ring whose completion ring is full therefore holds
no entry once its jobs have ended, and it takes no shared entry that another
ring could use.

The job queue sees a new ``CQ_CONS`` in the second cycle after its commit
cycle and sizes the bursts that it grants from the sixth cycle on with it.
A descriptor burst granted before then, and a record burst assembled before
then, can still be sent with the value before. Because ``CQ_CONS`` only
moves forward over published records, an older value is never ahead of the
register, so the rule holds at the ports: a descriptor read burst of
ring r (ID 16 + r) that covers descriptors a to a + j - 1 meets
(a + j - ``CQ_CONS``) mod 2^16 <= ``cq_size`` with the value ``CQ_CONS``
holds at its AR handshake.

The following cases follow from the rule.

- A completion ring smaller than a descriptor burst (``cq_size`` 2 or 4)
  limits each burst of its ring to the free slots, so with 2 records the
  ring fetches at most 2 descriptors and then waits for ``CQ_CONS`` to move.
- A ring that is disabled while it waits for room takes no further entry.
  Its fetched jobs complete with records as usual, because each has its
  slot, and it loses its credit when the next round starts.
- A ring that is aborted while it waits for room completes every held job
  (as ``ST_ABORTED`` or with its decided status) and writes the records into
  the slots already free. The abort ends without any write of ``CQ_CONS``.
- A ``CQ_CONS`` write behind the register or past ``CQ_PROD`` (an index
  error) is refused and frees no slot. The ring keeps fetching and
  publishing with the value it had, so its held entries are freed as its
  jobs publish and an abort of the ring ends as usual.

Because a job holds its completion slot from the grant of its descriptor
burst until software consumes its record, the completion ring limits how
many jobs of a ring are in flight. At the memory latency of the rate targets
(Memory latency and rate targets), a 4x4 QRD job holds its entry for 750 to
900 cycles from grant to publication, so a ring needs 63 to 75 jobs in
flight to complete one every 12 cycles. A ring reaches that rate when
``cq_size`` less the consumer backlog (records published and not yet
consumed) stays at 75 or more, for example a 256-record completion ring
with a backlog under 128, or a 128-record one with a backlog of at most 53.
A 32-record completion ring holds a ring to 32 jobs in flight, which is no
faster than about 23 cycles per matrix (750 / 32) however fast the consumer
is.

Quota and weight changes
~~~~~~~~~~~~~~~~~~~~~~~~

You can write ``QUOTA`` and ``WEIGHT`` while the ring is enabled and under
traffic. The job queue uses a new quota from the third cycle after the
commit cycle. When the value changes, no burst of any ring is granted from
the second to the sixth cycle after the commit cycle, and every burst
granted later is sized with the new quota. A new weight applies from the
next round that starts two or more cycles after the commit cycle.

A quota lowered below h_r takes no entry back. The ring then takes no entry
until it has drained to fewer than its new quota, and h_r never rises while
it is above the quota. Precisely, with q_r(t) the quota that the job queue
uses in cycle t (the register value of cycle t - 2), every cycle t with
q_r(t) > 0 meets

  h_r(t) <= max(q_r(t), h_r(t - 1)).

A quota raised, or set on a ring that had quota 0, can make the sum over all
rings of max(h_s, q_s) exceed 128 for a while, because the shared entries
that other rings hold are not taken back either. The rings with quota 0 then
take no entry until the sum is below 128 again, and the raised ring takes its
new entries only as the table frees them. At most 128 entries are held in
every cycle.

When you observe the block at its ports, outside the ring's error state, the
descriptors of ring r whose read bursts were issued, less its records whose
burst has had its B response, never exceed h_r. A test at the ports may
therefore check that count against the quota, using the value the register
held two cycles before.

Validation
----------

The job queue checks each descriptor before any memory access for the job.
The first failing check in this order sets the status:

1. ``ST_BAD_MODE``: ``mode`` above 3, or ``in_fmt`` equal to 3.
2. ``ST_BAD_ORDER``: ``order`` outside 2 to 8.
3. ``ST_BAD_ITER_CAP``: ``mode`` EVD and ``iter_cap`` outside 1 to 64.
4. ``ST_MISALIGNED``: ``in_addr`` or ``out_addr`` not a multiple of 32.
5. ``ST_WINDOW``: the input ``[in_addr, in_addr + in_size)`` or the output
   region ``[out_addr, out_addr + region size)`` not inside the ring's
   window ``[WIN_BASE, WIN_LIMIT)``. A range [a, a + s) is inside when
   a >= ``WIN_BASE`` and a + s <= ``WIN_LIMIT``. The sums are formed in 41
   bits, so a range that passes 2^40 is outside every window.

A rejected job completes in ring order like any other, with a record and no
memory access of its own. The window registers reset to zero, so every job
is rejected with ``ST_WINDOW`` until you program the window.

Screening
---------

The load unit screens the input after the whole matrix has arrived and
before a context is claimed. The first matching rule sets the status:

1. ``ST_READ_ERROR``: any beat of the input read returned SLVERR or DECERR.
2. ``ST_NONFINITE``: a binary32 part with exponent 255 or a binary16 part
   with exponent 31.
3. ``ST_NOT_HERMITIAN`` (EVD only): after conversion and block-exponent
   normalization (largest part in [1, 2)), some pair r < c has
   \|Re a(r,c) - Re a(c,r)\| > 2^-h or \|Im a(r,c) + Im a(c,r)\| > 2^-h, or
   some diagonal element has \|Im a(r,r)\| > 2^-h, with h = ``HERM_SHIFT``.
   The comparisons are exact.

A row or column whose parts are all zero after conversion and normalization
sets ``FLAG_ZERO_LINE``. For an EVD job the rule applies to the Hermitian part
that is loaded. A rejected job writes nothing but its record.

A GMD job whose bidiagonal is rank deficient restarts as sorted QRD and
reads its input again, so you must leave the input unchanged until the job's
record is written. The second read is screened by rules 1 and 2. If it fails
them, the job completes with that status, and in an abort of its ring the
rules for an input read in Abort apply to the second read. The job keeps its
context until the last response of the second read, and the context is then
freed as for any other failed job.

AXI manager usage
-----------------

Every burst is INCR with 32-byte beats and never crosses a 4 KB boundary.
Read bursts have at most 16 beats (an 8 x 8 binary32 input) and write bursts
at most 48 (an 8 x 8 GMD region in binary32). Output and descriptor traffic
uses full strobes. A record burst sets the strobes of exactly the 16-byte
records it writes, so a burst that starts or ends in the middle of a beat
leaves the other half of the beat untouched.

.. list-table::
   :header-rows: 1

   * - ID
     - Channel
     - Use
   * - 0 to 15
     - read
     - Input reads, one ID per staging slot of the load unit
   * - 16 + r
     - read
     - Descriptor fetch of ring r
   * - 0 to 15
     - write
     - Output regions, one ID per output slot of the store unit
   * - 16 + r
     - write
     - Completion records of ring r

At most 16 read transactions and 16 write transactions are outstanding in
total, over all IDs. The ID of a staging slot or an output slot is not
reused, and nothing that a transaction refers to (job-table entry, staging
slot, context) is freed, before the transaction's last response. Responses
may return in any order across IDs and must keep their order within an ID.

An input read, and an output region of 2A or 3A bytes, is one burst when it
fits before the next 4 KB boundary and two bursts with the same ID
otherwise. The job reports ``ST_WRITE_ERROR`` if any of its output bursts
returns SLVERR or DECERR.

Output and record bursts share the write channels. The W beats of all
bursts follow the order of their AW handshakes, without gaps between bursts
while data is ready. ``WVALID`` does not wait for ``AWREADY``, so the beats of
a burst can reach the subordinate before its address, by at most two bursts
(the address on the port and the one queued behind it). ``BREADY`` is high
in every cycle from the second clock edge after reset, and B responses of different IDs may return in
any order.

Completion ordering and record bursts
-------------------------------------

Records of one ring are written in ring order. A burst holds 1 to 8
consecutive records of one ring, never crosses the completion ring's wrap or
a 4 KB boundary, and is sent only while the completion ring has space for
all of them, counting the records of the ring's bursts still in flight. How
many records a burst carries is free.

Up to 4 record bursts, of one ring or of several, can be in flight at once,
so the next burst is sent before the B response of the previous one has
returned. The bursts of one ring are sent in ring order and cover disjoint,
consecutive slots of its completion ring. ``CQ_PROD`` advances by a burst's
count when its B response returns with OKAY. The B responses of record
bursts are handled in the order in which the bursts were sent, over all
rings, one burst per cycle, so ``CQ_PROD`` of a ring always moves in ring
order. Let L be the cycle of the later of the burst's B handshake and those
of the record bursts sent before it. The new value holds from cycle L + 3 at
the earliest and from cycle L + 6 at the latest, except that every cycle
after L that carries the last B handshake of a job's output region can
delay it by one more cycle.

A record burst that returns SLVERR or DECERR puts its ring in the error
state (see Ring error state). The error state begins when the failure is
reported, after the B responses of all record bursts sent before the failed
one, of any ring, have returned. It can therefore begin up to one write
round trip after the failed burst's own B response. A later burst of the
same ring that was already in flight does not advance ``CQ_PROD`` even if it
returns OKAY, and its records are not valid. Up to four such bursts of the
ring can appear on the write channel after the failed one, including after
its B response. Bursts of the other rings are not affected.

When two rings have records ready in the same cycle, the order between the
rings is free. Only the order within each ring is specified.

Abort
-----

Writing 1 to a ring's ``CTRL.ABORT`` clears ``CTRL.ENABLE`` and starts an
abort in the commit cycle of the write. The ring stops fetching. Each of its
jobs that has no final status and has not started storing completes with
``ST_ABORTED``. A job whose status is already decided (rejected, screened
out, read error) keeps it, and a job that has started storing writes its
output region and completes with ``ST_OK`` or ``ST_WRITE_ERROR``. A job
starts storing when the sequencer requests space for its output in the store
unit, and no job of the ring starts storing from the third cycle after the
commit cycle on. A job of the ring that issues an output burst therefore
never completes with ``ST_ABORTED``. A descriptor whose beat arrives in the
commit cycle or later is still checked. It completes with ``ST_DESC_ERROR``
if its burst failed, with its validation status if it fails validation, and
with ``ST_ABORTED`` otherwise. Records are written in ring order, or none if
the ring is in its error state.

The load unit decides the screening status of a job (see Screening) in the
eighth cycle after the last beat of its input read. A decision in the third
cycle after the commit cycle or later gives ``ST_ABORTED``, whatever the
read returned, so a job whose last input beat comes in the fifth cycle
before the commit cycle or later completes with ``ST_ABORTED``. An EVD job
that passes these rules waits for its Hermitian test, which the load unit
runs for one job at a time. The job gets ``ST_NOT_HERMITIAN`` only if its test
ends before the third cycle after the commit cycle, and ``ST_ABORTED``
otherwise.

``STATUS.ABORTING`` is set from the cycle after the commit cycle until the
ring has no job-table entry and no AXI transaction left. It reads 0 from
the cycle after ``STATUS.BUSY`` reads 0 (see Enable and re-enable for the
latest cycle), and its fall raises the ``ABORT_DONE`` interrupt cause from
the next cycle. On an idle ring (``BUSY`` 0 and no descriptor to fetch),
``ABORTING`` reads 0 from the third cycle after the commit cycle and
``ABORT_DONE`` is set from the fourth. An abort written while the ring is
already aborting has no further effect, and one ``ABORT_DONE`` is raised. A
write of ``CTRL`` with both ``ENABLE`` and ``ABORT`` set acts as an abort.

Ring error state
----------------

A record burst that returns SLVERR or DECERR puts its ring in the error
state. The ring latches ``ERR_INDEX`` (the ``CQ_PROD`` value at that moment,
the first unreported index), clears ``CTRL.ENABLE``, stops fetching and
raises the ``ERR`` interrupt cause. Its jobs in flight run to the end without
records, and ``CQ_PROD`` no longer moves. Other rings continue. The records
of the failed burst and of every later burst of the ring are not valid, even
if memory holds them. ``STATUS.ERROR`` stays set until the ring is enabled
again.

With L the cycle of the later of the failed burst's B handshake and those of
the record bursts of any ring sent before it, ``STATUS.ERROR`` and
``ERR_INDEX`` take effect from cycle L + 3 at the earliest and from cycle
L + 6 at the latest, with the extra delay described in Completion ordering
and record bursts. ``ENABLE`` reads 0 and the ``ERR`` cause is set from the
cycle after.

Enable and re-enable
--------------------

Writing ``CTRL.ENABLE`` from 0 to 1 is accepted only when ``STATUS.BUSY`` is
0 (no job-table entry and no AXI transaction of the ring),
``STATUS.ABORTING`` is 0 and no record burst of the ring fails in the commit
cycle. An accepted enable clears the four indices, the error state,
``ERR_INDEX`` and the coalescing state (``pending`` and ``elapsed``, see
Interrupts), and the ring starts fetching once ``SQ_PROD`` is written. A
refused enable leaves ``ENABLE`` at 0, sets ``STATUS.REFUSED`` and counts in
``CNT_REFUSED``. You should therefore wait for ``STATUS.BUSY`` to read 0
after an abort, an error or a disable, before enabling again. This keeps
records of old jobs out of a new pass.

Once the ring has stopped fetching, ``BUSY`` reads 0 from the second cycle
after ``CQ_PROD`` takes its last value at the earliest and from the 129th at
the latest, because the job table frees one entry per cycle for all rings
together. In the error state, which publishes no records, these bounds count
instead from the later of the end of the ring's last job and the cycle in
which its last record burst in flight would have moved ``CQ_PROD``. A job
that stores ends in the third cycle after the last B handshake of its output
region.

Writing ``ENABLE`` from 1 to 0 stops fetching. Jobs already fetched complete
with records as usual. Writing 1 while ``ENABLE`` is 1 has no effect.

The ring's base, size and window registers are locked while ``ENABLE`` or
``BUSY`` is 1. A write to them then is refused in the same way and leaves the
register unchanged. A write of 0 to ``SQ_SIZE`` or ``CQ_SIZE`` is always
refused.

Interrupts
----------

Each ring has three interrupt causes in ``INT_STATUS``: ``CPL``, ``ERR`` and
``ABORT_DONE``. A cause bit is set by its event and cleared by writing 1 to
it. ``irq_o[r]`` is high when any bit of ring r's ``INT_STATUS AND
INT_ENABLE`` is set, and follows those registers one cycle later.

``CPL`` is coalesced. The block keeps two registers per ring: ``pending``,
the records published since the last CPL event, and ``elapsed``, the cycles
since the first of them. When ``CQ_PROD`` moves by k in cycle p, ``pending``
holds its old value plus k from cycle p + 1. If ``pending`` was 0,
``elapsed`` is 0 in cycle p + 1 and counts up by one per cycle after it. A
CPL event occurs in every cycle in which

- ``COAL_COUNT`` is nonzero and ``pending >= COAL_COUNT``, or
- ``COAL_TIMER`` is nonzero, ``pending`` is nonzero and
  ``elapsed >= COAL_TIMER``.

The event sets ``INT_STATUS.CPL`` from the next cycle and clears ``pending``
and ``elapsed`` (records published in the event cycle start the next count).
When ``CQ_PROD`` moves in cycle p and brings ``pending`` to the count, CPL
is therefore set from cycle p + 2. A timer of T cycles sets it from cycle
p + T + 2, where p is the cycle in which the first record after the last
event was published. Clearing the status bit does not clear ``pending``. A new value in
``COAL_COUNT`` or ``COAL_TIMER`` applies from the cycle after its commit, so
lowering the count to ``pending`` or below raises CPL at once. With both
registers 0, CPL is never raised. ``COAL_COUNT`` resets to 1, so by default
every published burst raises CPL. ``pending`` stops at ``cq_size`` while no
record is consumed, so a consumer that waits for CPL needs ``COAL_COUNT`` at
most ``cq_size`` or a nonzero ``COAL_TIMER``.

``ERR`` is set by every failed record burst of the ring, and ``ABORT_DONE``
by the end of every abort. An accepted enable clears ``pending`` and
``elapsed`` but keeps ``INT_STATUS`` and ``STATUS.REFUSED``.

Counters
--------

The counters are global, 32 bits wide and saturate at 2^32 - 1. Reading a
counter has no side effect. Writing 1 to bit k of ``CNT_CLEAR`` clears
counter k.

.. list-table::
   :header-rows: 1

   * - k
     - Counter
     - Counts
   * - 1 to 12
     - ``CNT_STATUS[k]``
     - Jobs that completed with status k
   * - 13
     - ``CNT_REC_ERROR``
     - Record bursts that returned SLVERR or DECERR
   * - 14
     - ``CNT_REFUSED``
     - Refused register writes (enable, quota, locked registers, size 0)
   * - 15
     - ``CNT_INDEX_ERROR``
     - Refused ``CQ_CONS`` writes

A refused ``CQ_CONS`` write (see Rings and indices) counts once in
``CNT_INDEX_ERROR``, as an event of the cycle after its commit cycle. It
does not set ``STATUS.REFUSED`` and does not count in ``CNT_REFUSED``. An
accepted write does not count, even after an index error, and neither does
the clearing of ``CQ_CONS`` by an enable.

A job is counted exactly once, at the latest when its job-table entry is
freed, including jobs that end without a record in the error state. The
cycle in which a job is counted is free, so the testbench compares counters
with its own totals only while ``GSTATUS.IDLE`` is 1. Jobs with ``ST_OK``
are not counted.

Register interface
------------------

The register port decodes 12 address bits. Registers are 32 bits wide at
4-byte aligned offsets.

- The write address and write data channels are accepted independently, in
  either order or in the same cycle. One write is handled at a time, so
  ``AWREADY`` stays low from an accepted write address until that write's B
  handshake, and ``WREADY`` likewise from accepted write data.
- A write commits in the cycle after the later of its AW and W handshakes
  (the commit cycle). The register holds the new value from the next cycle,
  in which ``BVALID`` also rises, so a read issued after the B handshake
  returns the new value. With the handshakes in cycle t, the commit cycle is
  t + 1 and ``BVALID`` is high from cycle t + 2.
- One read is handled at a time. With the AR handshake in cycle t,
  ``RVALID`` is high from cycle t + 2, and ``ARREADY`` stays low until the R
  handshake. Reads have no side effects.
- Byte strobes are honoured. A byte whose strobe is low is not written, and
  in a W1C or command register it writes zero.
- An unaligned or unmapped address returns SLVERR. A write to it is ignored
  and a read returns 0. A write to a read-only register is ignored with
  OKAY. A refused write returns OKAY, and the refusal shows in
  ``STATUS.REFUSED`` and ``CNT_REFUSED``. A refused ``CQ_CONS`` write
  counts in ``CNT_INDEX_ERROR`` instead.
- ``AWPROT`` and ``ARPROT`` are ignored.

Register map
------------

Unlisted offsets are unmapped. Unlisted bits read as 0 and ignore writes.
Access types are RW (read and write), RO (read only), W1C (write 1 to clear)
and W1S (write 1 to act, reads 0).

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - 31:16
     - ``MAGIC``
     - RO
     - 0x554D
     - Block identifier ("UM")
   * -
     -
     - 15:8
     - ``MAJOR``
     - RO
     - 0x01
     - Major version
   * -
     -
     - 7:0
     - ``MINOR``
     - RO
     - 0x00
     - Minor version
   * - 0x004
     - ``GSTATUS``
     - 0
     - ``IDLE``
     - RO
     - 1
     - No ring is busy
   * -
     -
     - 7:4
     - ``BUSY``
     - RO
     - 0
     - ``STATUS.BUSY`` of each ring, bit 4 + r
   * -
     -
     - 11:8
     - ``IRQ``
     - RO
     - 0
     - Current ``irq_o``
   * - 0x008
     - ``TOL``
     - 5:0
     - ``HERM_SHIFT``
     - RW
     - 12
     - Hermitian tolerance exponent h
   * -
     -
     - 13:8
     - ``DEFL_SHIFT``
     - RW
     - 18
     - EVD deflation exponent d
   * -
     -
     - 21:16
     - ``RANK_SHIFT``
     - RW
     - 13
     - GMD rank test exponent p (falls back when S + p < M, see the rank
       test in ``doc/decompositions.rst``)
   * - 0x00C
     - ``QUOTA_SUM``
     - 7:0
     - ``SUM``
     - RO
     - 0
     - Sum of the four ``QUOTA`` values
   * - 0x040
     - ``CNT_CLEAR``
     - 15:1
     - ``CLEAR``
     - W1S
     - 0
     - Bit k clears counter k
   * - 0x080 + 4k
     - ``CNT_STATUS[k]``
     - 31:0
     - ``COUNT``
     - RO
     - 0
     - Counter k, k = 1 to 12
   * - 0x0B4
     - ``CNT_REC_ERROR``
     - 31:0
     - ``COUNT``
     - RO
     - 0
     - Counter 13
   * - 0x0B8
     - ``CNT_REFUSED``
     - 31:0
     - ``COUNT``
     - RO
     - 0
     - Counter 14
   * - 0x0BC
     - ``CNT_INDEX_ERROR``
     - 31:0
     - ``COUNT``
     - RO
     - 0
     - Counter 15

A change of ``TOL`` applies to tests made after the commit cycle. Whether a
job in flight sees the old or the new value is free.

Ring registers
~~~~~~~~~~~~~~

The registers of ring r are at 0x100 + 0x80 * r plus the offset below.
"Locked" means refused while ``ENABLE`` or ``BUSY`` is 1. "Range checked"
means refused unless the value lies between ``CQ_CONS`` and ``CQ_PROD``,
modulo 2^16 (see Rings and indices).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x00
     - ``SQ_BASE_LO``
     - 31:5
     - ``ADDR``
     - RW, locked
     - 0
     - SQ base bits 31:5, bits 4:0 read 0
   * - 0x04
     - ``SQ_BASE_HI``
     - 7:0
     - ``ADDR``
     - RW, locked
     - 0
     - SQ base bits 39:32
   * - 0x08
     - ``SQ_SIZE``
     - 3:0
     - ``LOG2``
     - RW, locked
     - 1
     - log2 of SQ entries, 1 to 15, 0 refused
   * - 0x0C
     - ``SQ_PROD``
     - 15:0
     - ``INDEX``
     - RW
     - 0
     - Submission producer index (doorbell)
   * - 0x10
     - ``SQ_CONS``
     - 15:0
     - ``INDEX``
     - RO
     - 0
     - Submission consumer index
   * - 0x14
     - ``CQ_BASE_LO``
     - 31:5
     - ``ADDR``
     - RW, locked
     - 0
     - CQ base bits 31:5, bits 4:0 read 0
   * - 0x18
     - ``CQ_BASE_HI``
     - 7:0
     - ``ADDR``
     - RW, locked
     - 0
     - CQ base bits 39:32
   * - 0x1C
     - ``CQ_SIZE``
     - 3:0
     - ``LOG2``
     - RW, locked
     - 1
     - log2 of CQ entries, 1 to 15, 0 refused
   * - 0x20
     - ``CQ_PROD``
     - 15:0
     - ``INDEX``
     - RO
     - 0
     - Completion producer index
   * - 0x24
     - ``CQ_CONS``
     - 15:0
     - ``INDEX``
     - RW, range checked
     - 0
     - Completion consumer index
   * - 0x28
     - ``WIN_BASE_LO``
     - 31:0
     - ``ADDR``
     - RW, locked
     - 0
     - Window base bits 31:0
   * - 0x2C
     - ``WIN_BASE_HI``
     - 7:0
     - ``ADDR``
     - RW, locked
     - 0
     - Window base bits 39:32
   * - 0x30
     - ``WIN_LIMIT_LO``
     - 31:0
     - ``ADDR``
     - RW, locked
     - 0
     - Window limit bits 31:0 (exclusive)
   * - 0x34
     - ``WIN_LIMIT_HI``
     - 7:0
     - ``ADDR``
     - RW, locked
     - 0
     - Window limit bits 39:32
   * - 0x38
     - ``WEIGHT``
     - 3:0
     - ``WEIGHT``
     - RW
     - 1
     - Arbitration weight, 8 descriptors of credit per round, 0 counts as 1
   * - 0x3C
     - ``QUOTA``
     - 7:0
     - ``QUOTA``
     - RW, sum checked
     - 0
     - Job-table entries owned by the ring, 0 for shared entries
   * - 0x40
     - ``CTRL``
     - 0
     - ``ENABLE``
     - RW
     - 0
     - Ring enable
   * -
     -
     - 1
     - ``ABORT``
     - W1S
     - 0
     - Abort the ring, reads 0
   * - 0x44
     - ``STATUS``
     - 0
     - ``ENABLED``
     - RO
     - 0
     - Copy of ``CTRL.ENABLE``
   * -
     -
     - 1
     - ``BUSY``
     - RO
     - 0
     - The ring holds a job-table entry or an AXI transaction
   * -
     -
     - 2
     - ``ABORTING``
     - RO
     - 0
     - Abort in progress
   * -
     -
     - 3
     - ``ERROR``
     - RO
     - 0
     - Ring in its error state
   * -
     -
     - 4
     - ``REFUSED``
     - W1C
     - 0
     - A write to this ring was refused
   * - 0x48
     - ``ERR_INDEX``
     - 15:0
     - ``INDEX``
     - RO
     - 0
     - First unreported record index
   * - 0x4C
     - ``INT_STATUS``
     - 0
     - ``CPL``
     - W1C
     - 0
     - Coalesced completion
   * -
     -
     - 1
     - ``ERR``
     - W1C
     - 0
     - Record burst failed
   * -
     -
     - 2
     - ``ABORT_DONE``
     - W1C
     - 0
     - Abort finished
   * - 0x50
     - ``INT_ENABLE``
     - 2:0
     - ``MASK``
     - RW
     - 0
     - Enables of the ``INT_STATUS`` bits
   * - 0x54
     - ``COAL_COUNT``
     - 7:0
     - ``COUNT``
     - RW
     - 1
     - Records per CPL event, 0 disables the count path
   * - 0x58
     - ``COAL_TIMER``
     - 23:0
     - ``CYCLES``
     - RW
     - 0
     - CPL timer in cycles, 0 disables the timer path

A ``QUOTA`` write is refused when the new value plus the other three quotas
exceeds 128. A refused quota write keeps the old value. An accepted write
applies as described in Quota and weight changes.

A write of ``SQ_PROD`` or an accepted write of ``CQ_CONS`` reaches the fetch
and record logic in the second cycle after its commit cycle. The check of a
``CQ_CONS`` write adds no cycle. A ``CTRL`` write that clears
``ENABLE`` or aborts the ring stops fetching from that cycle as well. An
accepted enable clears ``SQ_PROD``, so the ring fetches only after a later
``SQ_PROD`` write. The base, size and window registers change only while the
ring is disabled and idle, so their timing cannot be seen.

Requests that meet
------------------

Only one register write commits per cycle, so two writes never meet. The
table gives the outcome wherever a register access meets an event inside the
block, or two events meet.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Doorbell write during a descriptor fetch
     - The burst in progress uses the ``SQ_PROD`` it was granted with. The
       new descriptors are fetched by a later burst. Nothing is lost or
       fetched twice.
   * - Abort in the same cycle as a job's final status
     - Order free, except for a screening decision, whose side is given in
       Abort. The job completes either with its own status or with
       ``ST_ABORTED``, exactly once and in ring order.
   * - Last input beat or descriptor beat in the commit cycle of an abort
     - The beat counts as arriving after the abort started, and the job
       completes as described in Abort.
   * - Records of two rings ready in the same cycle
     - Order between the rings free. Each ring keeps its own order.
   * - Register access in the first cycle after reset
     - Accepted and performed normally (see Reset).
   * - ``QUOTA`` write while the ring holds entries
     - Checked against the sum of quotas only. Held entries stay held, and
       the ring takes no entry while it holds its new quota or more.
   * - ``QUOTA`` write in the cycle a descriptor burst would be granted
     - If the value changes, no burst of any ring is granted from the second
       to the sixth cycle after the commit cycle. Later grants use the new
       value.
   * - ``CTRL.ENABLE`` 0 to 1 while ``BUSY`` or ``ABORTING``
     - Refused, ``ENABLE`` stays 0, ``REFUSED`` set, ``CNT_REFUSED`` + 1.
   * - ``CQ_CONS`` write in the cycle ``CQ_PROD`` advances
     - Checked against the value ``CQ_PROD`` holds in the commit cycle. A
       value that ``CQ_PROD`` reaches only after the commit cycle is refused.
   * - W1C write in the same cycle as a new cause of that bit
     - The new cause wins and the bit stays 1.
   * - Counter event in the commit cycle of its clear
     - The event is counted after the clear, so the counter reads 1 (or the
       number of events of that cycle). An event one cycle or more before
       the commit cycle is cleared.
   * - Record error in the same cycle as an enable write
     - Refused if ``ENABLE`` is 0. If ``ENABLE`` is 1, the write has no
       effect, ``REFUSED`` stays 0, and the ring ends disabled in its error
       state.
   * - Read of a register in its commit cycle
     - Order free. The read returns the old or the new value.
   * - Write to a locked register while ``ENABLE`` or ``BUSY``
     - Refused, register unchanged.
   * - ``TOL`` write while jobs are in flight
     - Order free for jobs in flight.

Reset
-----

There is one clock domain, and ``rst_ni`` resets the whole block together
with both AXI interfaces. Every register and counter takes its reset value,
every ring is disabled, and memory contents inside the block are not
cleared. No transaction survives a reset on either side. ``rst_ni`` may fall
at any time and must rise synchronously to ``clk_i``, for example from the
SoC's reset synchronizer.

While ``rst_ni`` is low, ``s_axil_awready_o``, ``s_axil_wready_o``,
``s_axil_arready_o``, ``s_axil_bvalid_o``, ``s_axil_rvalid_o``,
``m_axi_awvalid_o``, ``m_axi_wvalid_o``, ``m_axi_arvalid_o``,
``m_axi_bready_o``, ``m_axi_rready_o`` and ``irq_o`` are low. The AXI4-Lite
ready signals rise at the first rising clock edge after ``rst_ni`` rises. A
manager that drives a valid signal from that edge, the earliest that AXI
allows, has its transfer accepted at the next edge. The rest of the block
leaves reset one edge later, so ``m_axi_bready_o`` and ``m_axi_rready_o``
rise at the second rising edge after ``rst_ni`` rises, before any job can
issue a read or a write.

Memory latency and rate targets
-------------------------------

The rate targets assume a memory that answers 100 cycles after AR with the
first R beat and 100 cycles after the last W beat with B, and accepts one
beat per cycle otherwise. The testbench measures:

- 4x4 QRD with binary32 output, a batch of 256 jobs on one ring: the cycles
  between the B handshakes of the record bursts that carry the records of
  jobs 64 and 192, divided by 128, at most 12. The 32 contexts turn over
  four times in that window, so jobs that finish in waves are all counted.
- Completion records of one ring, a batch of 512 jobs rejected at
  validation: the cycles between the records of jobs 64 and 448, divided by
  384, at most 12, so that records keep up with the 4x4 QRD rate.
- 8x8 GMD with Q, R and P, a batch of 64 jobs: the cycles from the B
  handshake of the ``SQ_PROD`` write to the B handshake of the record burst
  that completes the batch, divided by 64, at most 250. A batch of 546 jobs
  must complete in at most 136,500 cycles by the same measure.

Each batch runs on one ring with a completion ring of at least 128 records
(256 for 4x4 QRD), and the testbench consumes records as it sees them
published, so that completion-ring room does not limit the rate.

The rates that ``make test`` measured on this build are given under Results
in ``doc/verification.rst``.
