Lagos-EGR architecture
======================

Lagos-EGR is built as twelve units around one clock. Firmware jobs enter
through lg_queue, which admits them into 32 job slots (two per queue) and
shares out their bags among queues in weighted round robin. lg_index stages
each bag's offsets and first indices, frames the bag into one of eight bag
lanes, applies the pad and bounds rules and issues one row lookup per cycle.
lg_track merges a lookup into a fetch of the same row that is already in
flight, or allocates an entry with landing space and sends it to lg_fetch
(through lg_cache when the cache is built). lg_fetch computes the row's
address, splits it at 4 KB and reads it over one of the two read ports.
lg_assemble lands the beats in a 64 KB landing buffer, and after the tracker
has walked the entry's waiters it delivers each row to its lanes in the order
the job asks for. lg_convert turns row elements into 64 FP32 lanes, lg_reduce
pools them into one accumulator per lane, and lg_output writes the result to
memory or the stream port, followed by error and completion records.

.. code-block:: text

    s_axil --> lg_regs <--> lg_reconf (generations, invalidation, abort, hazards)
                  |
    rings --> lg_queue --bags--> lg_index --lookups--> lg_track --> lg_cache --> lg_fetch --> rd0, rd1
                 ^                  | windows              | walk                        |
                 |                  v                      v                             v
                 +--- records <-- lg_output <-- lg_reduce <-- lg_convert <-- lg_assemble <-- R beats
                                  | wr, axis

A row travels as follows. Lookup ``(table, slot, row)`` enters the tracker's
four-stage pipeline. T0 hashes the key and checks the write hazards, T1 reads
the bucket's four keys, T2 compares them (and the two key writes before it)
and reads the entry flops, and T3 writes the key, the entry and the waiter
link. A new entry takes a free entry and a run of landing chunks from a ring
in lookup order. Its fetch goes out, its beats land at fixed places in the
landing buffer, and lg_assemble counts them. The last beat closes the entry,
the tracker walks its waiter list at one waiter per cycle, and each walked
waiter marks its lane window slot ready. Delivery reads two beats per cycle,
realigns the row to its first byte and sends chunks of up to 64 elements down
the arithmetic path. Each delivery or drop is reported back, and the entry and
its chunks are freed when the last one has been.

The tracker searches its 512 entries in four places: a free entry for an
unhashed allocation, the next entry to free, the next woken WAIT_WRITE entry
to fetch and the next landed entry to walk. Each search keeps two picks in
registers. The first is held until it is taken, and the second waits behind
it and moves up in the cycle of the take. The search itself sees only
registered state with both held picks masked out, and it is a balanced tree
of nine levels. A take (T3's commit, or the walk start and with it
``wk_ready``) therefore only moves the held picks and never reaches a
search, and each search still gives one entry per cycle. For example, an
entry freed in cycle ``t`` is free in the flops at ``t + 1``, is picked into
a register at ``t + 2`` and can be allocated unhashed in that cycle. The
unhashed search leaves out the way that T3 would allocate for a hashed
lookup, and a hashed allocation of an entry that is held as an unhashed pick
drops it from the registers. The walk picks round robin, starting above the
last entry it picked.

T3 decides on the write hazards from the hazard table as it stands in its own
cycle. T0 compares the key with all eight hazard keys, and T1 and T2 redo the
compare for a slot that T3 takes while the lookup is in flight, so T3 holds a
ready match vector. In T3 the vector is masked with ``haz_valid`` and with the
release on ``haz_release_*`` of the same cycle, which comes straight from a
register in lg_update. A gather in T3 in the cycle of a release therefore
fetches at once, and a gather in T3 in the cycle after a take waits, whatever
lg_update does next with the slot. A WAIT_WRITE entry watches the same
release, so it is fetched from the cycle of the release on. A take in that
same cycle counts such an entry as unlanded in its allocation-order watermark,
because its read starts after the take. ``lg_track_chk`` asserts both
directions of this rule at every gather commit. The chunk count, T2's key
compare with the key being written, and the entries' invalidate and abort
matches are all formed ahead of the commit, which then only selects a result.

An entry stays open for merges after it lands, until it is freed, unless
it is no-merge or failed. T2 sees that its hit is landed, or lands in that
cycle, and T3 then sends the lookup's ready on ``wk_*`` at once instead of
linking it. These readies wait in a four-deep FIFO and take turns with the
walk, and T3 stalls while the FIFO is full. The merge counts as a waiter of
the entry, with its queue bit, from its T3 cycle on. The walk therefore
takes the length of a landed entry's list from the count at landing (kept in
a small RAM), not from the live count. Two rules keep a free from meeting
such a merge. T2 never merges into an entry that is freeable, and the free
search leaves out the entry that T3 merges into. For example, if the last
delivery report of entry 37 arrives in the cycle that a merge into it is in
T2, T2 still merges, entry 37 becomes freeable in the next cycle, the free
search skips it while the merge is in T3, and from then on the merge's count
holds it. Waiters of draining lanes and of banks a lane has left get their
ready like any other and are dropped by lg_assemble, which reports them on
``dd_*``.

Landing chunks
--------------

The landing buffer holds 1,024 beats in 512 chunks of two beats. An entry
takes a contiguous run of chunks, modulo 512, from a ring in lookup order, so
beat ``k`` of an entry sits at ``(2 * first_chunk + k) mod 1024`` and neither
the landing nor the delivery side follows a chain. Entries free in any order,
and the ring's tail moves over each run as it is freed. A landed entry of a
hot row could keep taking merges and so hold the tail for good. T2 therefore
stops merging into an entry once the ring's head is 256 chunks (half the ring)
past the entry's first chunk, the entry drains and frees, and the next lookup
of the row allocates afresh. A run that is still held stops the tail, and the
space behind it waits. This cannot deadlock. Every entry that holds chunks
already has its read under way, and a window slot waits only for the slots
before it in its lane, whose lookups were all issued before it and so have
their entries. Every held run is therefore delivered and freed in time, and a
stalled lookup waits only for that.

Delivery
--------

lg_assemble keeps a row context for each of the eight lanes and a ninth for
update rows (see Update data path), so up to nine rows are being delivered at
once. Each cycle the issue stage picks a lane
whose next chunk is not flagged by ``acc_busy`` (sampled in the cycle the
chunk is chosen, two pipeline advances before it appears on ``dl_*``), so
chunks of different lanes interleave on ``dl_*`` while a lane's own rows stay
in order. The landing buffer is eight one-read one-write banks selected by the
low beat-address bits. Each read port's beats wait in a short FIFO, and two
port beats that meet on one bank take turns. A cache transfer of two beats
needs two neighbouring banks, and it takes turns with the port beats that
want either of them. When the cache always yielded, the landing rate with all
three sources busy fell by about half a beat per cycle, and the port FIFOs
absorb a cycle of waiting. Delivery
reads three consecutive beats per cycle, so an unaligned two-beat chunk never
costs an extra cycle. The unit tests measure 1.965 beats per cycle delivered
and 3.41 to 3.47 beats per cycle landed in the cycles in which both ports and
the cache offer beats (``landrate``, where the testbench pairs three of four
cache beats).

lg_reduce registers ``acc_busy`` from the stages its chunks will occupy in
the next cycle, so the flag means the same as before but leaves a flop. This
keeps lg_reduce's input stall out of the delivery choice and the landing RAM
read address, which were one combinational path before.

Each lane remembers the waiter bank it was framed on. A walked waiter whose
bank is not its lane's bank belongs to a bag the lane has left, and a walked
waiter of a lane that is draining belongs to a bag that has ended early. We
drop both without touching the window slot, which the new bag may already
use, and queue the entry in a four-deep drop FIFO. The FIFO gives its
``dd`` in any cycle in which delivery releases nothing, and ``wk_ready`` for
lane waiters comes from a register that says the FIFO has room. Per lane and
bank we count the row slots opened and not yet walked, which gives
``lane_bank_idle``. A frame empties the whole window of its lane, so the bit
of the bank the lane is leaving also waits until nothing of the old bag is
ready, in delivery or waiting in the output register. For example, lane 2
aborted on bank 0 with slot 7 waiting for a WAIT_WRITE entry can be framed
on bank 1 at once, and when slot 7's waiter is walked 1,000 cycles later it
is dropped with its ``dd``. Bank 0 shows idle again only after that walk.

A bag that lg_index ends with an error (an out-of-range index under oob
ERROR, a failed index or weight read) needs none of its rows. In RELAXED
order the window offers its end as soon as the end marker is in, and the
lane then drains as after an abort, so the record never waits for a lookup
in a WAIT_WRITE entry or behind a full read port. The job can then complete
and its slot take a job of another table while that lookup still waits,
which is one reason why rows are addressed by table generation. A STRICT bag
must report its first failure in index order, so its end still waits until
every earlier row has been delivered or has failed.

Update unit
-----------

lg_update is split into a control half (lg_update_ctl) and a data half
(lg_update_data). The control half owns jobs, slots, reads, lookups and
writes, and the data half buffers gradients, computes the step factor and
the new row, and streams the row back out in the table format. Inside the
control half, lg_update_slots keeps the slot table and feeds the data half,
and lg_update_ctl holds the front end, the job contexts and the arbiters and
output registers that the slots share.

The index front end takes one UPDATE job at a time from lg_queue. It reads
the index array into a 16-beat reorder ring with stream reads of up to eight
beats that never cross a 512-byte boundary, so they never cross 4 KB either.
Ring space is reserved when a request is made, because stream responses are
not back-pressured. Indices are walked in order at one per cycle through the
pad and bounds rules and a four-stage address pipeline (row times stride in
two stages, then the base add, with the state address added in parallel).
Each index leaves as a row, a skip or an error record, and an end entry
closes the job. The job is followed by one of four job contexts, which count
the indices ended and the error records written and report the job to
lg_queue once every index has ended.

Rows are taken in index order into eight update slots, across jobs as well.
When a slot is allocated, its key (table, generation slot, row) is compared
with the keys of the live slots, and the matches are kept as the slot's
dependency mask. A slot is live until its hazard is released, or until it is
cancelled if it never sent its lookup. A cancelled slot whose lookup is out
stays live until its release, because its take can still reach the hazard
table after the lookup of a younger slot of the same row. A slot with a live dependency may read its gradient row, but it
waits with its state read and its lookup. A row named three times in a row is
therefore applied in index order, and a released hazard always goes to the
oldest waiting index. Slots with different rows run at the same time.

Stream-read tags carry the requester. Bit 7 set marks an index read, and the
low four bits name the request's first ring position. Otherwise bits 6 to 4
name the slot and bits 3 to 0 the request, 0 to 8 for the gradient row (split
at 512-byte boundaries) and 15 for the state word. A counter per slot and
request gives each returned gradient beat its beat number.

A slot goes through these steps:

.. list-table:: Update slot steps
   :header-rows: 1
   :widths: 24 76

   * - Step
     - Condition and action
   * - Start
     - ``sd_start`` to the data half, gradient reads begin at once.
   * - State read
     - Row-wise Adagrad only, once no older live slot holds the key.
   * - Lookup
     - Once no older live slot holds the key, and after ``ds_step`` for SGD or
       once the whole gradient row and the state word are in for row-wise
       Adagrad. One ``ul_*`` transfer takes the hazard and looks up the row in
       the tracker.
   * - Write
     - After ``ds_done``, once the hazard is taken and ``haz_write_ok`` is
       high. One slot streams at a time, the row in one or two bursts split
       at 4 KB, then the state word as a one-beat burst.
   * - Invalidate
     - After the write response of every burst, one ``uinv_*`` transfer.
   * - Release
     - ``haz_release_*``, then the slot ends and is free.

A read error on the gradient, the state or the row, or an abort of the
slot's queue, cancels a slot that has not started its write. The slot sends
``sd_cancel``, releases its hazard if it took one (or as soon as its take
arrives), and stays busy until its stream reads and its row delivery have
come back, so that no late beat can reach a reused slot. A slot cancelled
by a read error hands its error record to the job context after that. A
slot cancelled by an abort hands over its ABORTED record as soon as its
stream reads are back and its hazard is released, and then leaves
``update_q_busy`` while it still waits for its row, because rows find their
slot by number alone and the row may sit behind other queues' traffic in
lg_assemble. A slot whose write has started finishes both writes, and a
failed write response gives a WRITE record after the usual release.

The release of a cancelled slot never waits for its row. This matters when
the slot's own tracker entry is an orphan of the abort: the entry keeps its
read, its waiter is walked only when the data lands, and gathers of the row
from other queues wait behind the hazard in WAIT_WRITE entries. With the
release first, those gathers fetch at once, and only the slot itself waits
for the late delivery before it can be reused.

A queue counts as aborted in the unit while its bit of ``abort_active`` is
set, not only in the ``abort_valid`` cycle. lg_queue holds an UPDATE job on
``ujob_*`` until it is taken, also when its queue is aborted, and its abort
cannot finish before the take. We therefore take a job of an aborting queue
in the cycle it is offered, even while the front end walks another job or
every job context is busy, and report it on ``ujob_done_*`` in the next
cycle with status ABORTED, count 0 and errors 0. Such a job never reaches
the front end or a context. If a context finishes in the same cycle, its
completion waits a cycle behind the cancelled job. The queue stays on
``update_q_busy`` until the completion has been sent. A job whose queue is
aborted after the take is closed by the front end, which then reads no more
indices, and its index read request that the read arbiter has not yet
taken is withdrawn. Rows of the queue that reach the head of the front end
while it aborts are dropped and allocate no slot.

Abort and pause
---------------

An ABORT moves the queue to ABORTING in lg_queue, which withdraws a bag of
the queue that waits in its offer register and then passes the request to
lg_reconf. An update job of the queue that is on offer to lg_update stays on
offer until lg_update takes it, because lg_update may have no free job
context for a long time. lg_update takes a job of an aborting queue and
cancels it, and lg_queue shows the queue on ``queue_q_busy`` while the job is
on offer, so the abort cannot be done before the take. lg_reconf broadcasts
the request in the next cycle as ``abort_valid`` with the queue's bit in
``abort_mask``, and keeps the bit in ``abort_active`` until that queue's abort
is done. It never waits for one abort before sending the next, so aborts
written together run together.
Every unit reacts in the broadcast cycle and reports the queues it still
holds on its ``*_q_busy`` bits, and a queue's abort is done once none of them
shows the queue, whatever the other aborting queues still hold. lg_queue
then writes the ABORTED completion records, and once both job slots of the
queue are free it shows ABORTED and sets IRQ_STATUS bit 19.

In the broadcast cycle lg_index drops the queue's staged bags and stops its
lanes (see Lane banks below), lg_track marks every unlanded entry whose
waiters all belong to queues in ``abort_active`` as an orphan, lg_assemble and
lg_reduce drop the queue's lanes, and lg_output turns every finished bag of
the queue that has not started to leave into an ABORTED record. A result that
still waits for the write port's collector has not started to leave, so
lg_output gives it up when a lane of an aborted queue is ready. An orphan
keeps a read that has been issued or a cache copy, discards the data as it
lands, and is freed then. A row request of an orphan that has not been
issued is dropped wherever it waits: in lg_cache's request FIFOs, in
lg_fetch's address stages and split register (one per cycle, oldest first)
and at the head of a port's burst queue, without a read node or ID. Its
beats are reported on ``drop_*``, and lg_assemble counts them as landed,
so the entry still lands exactly once, also when some bursts of a row
crossing 4 KB were issued before the orphan marking and the rest are dropped.
A WAIT_WRITE orphan has no read to wait for, so its waiters are walked
at once and dropped by their draining lanes. We never let a WAIT_WRITE entry
hold waiters of two queues (a lookup of another queue allocates its own
entry), because the waiters of a shared entry could only be dropped after the
update's write, and a chain of hazards on one row would stretch the abort far
past its bound. Shared FETCHING entries keep their fetch and deliver to the
other queues, and the aborted queue's waiters are dropped by lg_assemble.

Because ``abort_active`` holds every abort still running, an entry shared
by queues 3 and 5 becomes an orphan when queue 5 is aborted while the abort
of queue 3 is still going, and stays shared if queue 3 has finished. A
lookup of an aborting queue that is still in T0 to T3 at the broadcast and
then allocates gets an orphan at once, since the marking has passed it. A
merge in T3 counts in the marking of its own cycle, so an entry that a
running queue has just joined is never made an orphan. ``track_q_busy``
shows a queue for its lookups in T0 to T3 and for its orphans that still
wait for their read or cache copy. Shared entries and landed entries never
hold an abort, because their waiters of the queue are dropped in
lg_assemble.

In lg_assemble a lane of an aborted queue holds the queue's
``assemble_q_busy`` bit only while it still has ready slots to drop or a row
in delivery. Its slots that wait for a walk do not count, because those
waiters are dropped on arrival, so an abort never waits for a shared entry or
a WAIT_WRITE entry behind an update. Aborts of several queues in one cycle, or
of a queue while others still drain, need nothing more, since every lane
checks its own queue against ``abort_mask``.

lg_fetch counts each queue's outstanding stream reads, so the abort also
waits for late descriptor, offset, index, weight and gradient data, which the
clients discard.

The abort bound
~~~~~~~~~~~~~~~

An abort must be done within 1,000 cycles whatever the other queues do, so no
wait of an aborted queue may grow with the other queues' traffic beyond a
fixed share. The waits and what bounds each are listed below, in cycles from
the broadcast, at the rated memory latency of 200 cycles with the memory
serving each port's bursts in the order they fall due and B responses within
40 cycles.

.. list-table:: Waits of an abort
   :header-rows: 1
   :widths: 28 52 20

   * - Wait
     - What bounds it
     - Bound
   * - Reads in flight
     - A port has at most 256 row beats and 128 stream beats outstanding, so
       a read comes back at most 200 + 384 cycles after its AR while RREADY
       stays high.
     - about 590
   * - Stream requests not yet taken
     - lg_fetch takes stream requests of queues in abort ahead of every
       other read, and keeps 16 read nodes and 48 of the 128 stream beats
       for them. lg_update withdraws an aborted job's index request that its
       arbiter has not taken, and lg_queue withdraws a stopped queue's
       descriptor read.
     - a few cycles, then as above
   * - Orphan requests not issued
     - Dropped in place in lg_cache and lg_fetch. An orphan burst already in
       a burst queue has at most three live bursts ahead of it.
     - about 400
   * - Lanes in lg_index
     - The issue pipeline drops a stopped lane's items and withdraws its
       lookup. A lane that waits only for its return bank does not count.
     - the read drain
   * - Lanes in lg_assemble
     - Aborted lanes go first at selection and issue, the rest of a row in
       delivery leaves as one drop, and their items do not wait for
       ``dl_ready``. Only the queue's own items count (at most 64 a lane).
     - 3 a lane's item, at most 518
   * - lg_convert
     - An update row enters only when its slot takes its chunks at once
       (``uslot_ready``), and a lane row is never held by lg_reduce for more
       than a few cycles.
     - tens of cycles
   * - Update slots
     - A cancelled slot gives its ABORTED record once its reads are back and
       its hazard released, and waits for its row off ``update_q_busy``. A
       slot whose write has started finishes it.
     - the read drain, or the write below
   * - Write port
     - Result and update bursts go out as sub-bursts of at most 16 beats,
       each only once all its beats are buffered. While lg_output holds a
       record of an aborting queue no sub-burst starts, and lg_output_rec
       takes such records first.
     - about 25 for the first record, then 5 to 6 each
   * - A result already read out
     - It finishes at the readout's pace of about one beat every four
       cycles, for at most 65 beats, and its sub-bursts then wait only for
       records.
     - about 300
   * - Completion records
     - lg_queue_cmpl takes records and rejects of aborting queues ahead of
       its round robin, and the write port takes them ahead of the next
       sub-burst.
     - about 100 after the rest, B included

The chain that sets the bound is therefore the read drain, about 590
cycles, followed by the completion records and their B responses, about
100, which leaves about 300 cycles of margin. The measured figures are in
the README. Waits that these rules do not bound yet are listed in the known
issues.

A stream bag is read out of its lane only when the 64-beat stream buffer in
lg_output has room for the whole packet, and the lane is freed once the
packet is in the buffer. A stalled sink therefore holds finished stream bags
in their lanes before they start, where an abort can still drop them, and
holds started packets in the buffer, where they hold nothing of the queue.

A PAUSE stops framing for the queue at once. lg_queue then gives back the
queue's staged bags with ``unstage_valid``, so the staging pool never holds
bags of a paused queue, and grants them again after RESUME from each job's
first unframed bag.

Lane banks
----------

Each bag lane owns two banks of 64 waiter numbers, and lg_index moves the
lane to its other bank every time it frames a bag. The bank goes with every
lookup on ``lk_bank`` and with the frame message on ``frm_bank``, and the
waiter number is ``lane * 128 + bank * 64 + slot``. A lane is in bank 0 after
reset, so its first bag uses bank 1.

A lane is framed again once its bag has ended or was stopped, its record has
been taken (``lane_free``), none of its index or weight reads is out, no item
of it is left in the issue pipeline, and the bank it moves to is idle on
``lane_bank_idle``. We do not wait for the bank the lane leaves. Its waiters
may sit in entries that other queues share, such as a WAIT_WRITE entry
behind an update, and lg_assemble drops them when they are walked. For
example, lane 2 aborted in bank 1 with 40 waiters still linked is framed in
bank 0 as soon as its ABORTED record is taken, but it cannot go back to bank
1 before those 40 waiters are dropped.

lg_index sees both bank bits of a lane cleared while lg_convert holds a
chunk or end marker of the lane (``lane_busy``). lg_reduce matches items to
bags by lane alone, and an abort closes a lane there as soon as its own
stages hold nothing of it, so items of the aborted bag can still be in
lg_convert. lg_reduce drops them while the lane is dropped or free, but
after the next frame they would count for the new bag. For example, lane 2
of queue 7 is aborted while the end marker of its bag waits in lg_assemble's
output register. lg_reduce closes the lane at once and its ABORTED record
is taken five cycles later, in the cycle the marker enters lg_convert. Lane
2 is released only after lg_reduce has taken the marker and dropped it,
about ten cycles later. A bag that ends normally or early has passed its
own end marker through lg_convert before its record is taken, so only
aborted lanes wait here.

``index_q_busy`` shows a queue while lg_index holds a staged bag of it, or
a lane of it that is not yet freed, has an index or weight read out or has
an item in the issue pipeline, so each aborting queue clears its bit on its
own. The issue pipeline drops the items of a stopped lane at once, also
behind a lookup that lg_track does not take. A lane that then waits only for
the bank it will return to holds nothing of the queue and no longer counts,
although it is framed again only after that bank is idle.

Row cache
---------

lg_cache sits between the tracker and lg_fetch and holds 256 KB of rows in
128 sets of four ways, one 512-byte line per way. A request from the tracker
uses the cache only when ``rq_fill`` is set, which the tracker does for a
hashed entry that waits on no write, whose table has cache enable set and
whose row spans at most eight beats (the cache also checks the span). Every
other request goes to lg_fetch through a two-entry FIFO, one cycle later.

A key ``(table, slot, row)`` maps to set ``row[6:0] ^ row[13:7] ^ {slot,
table}``, and the tag keeps the table, the slot and ``row[31:7]``. For
example, row 0x1234 of table 5 slot 1 goes to set ``0x34 ^ 0x24 ^ 0x45 =
0x55``. The low row bits then spread neighbouring rows over the sets, and the
sweep can rebuild a line's full row number from its tag and set.

Lookups, sweep steps and update invalidations share a three-stage tag
pipeline. S0 reads the tags of all four ways in one word of a 128 x 128
one-read one-write RAM (two register-file macros), with a write group per
way. S1 compares the tags with the key, or for a sweep step rebuilds the
four rows and subtracts the first row of the range. S2 reads the valid,
fill-pending and pseudo-LRU flops of the set and decides:

.. list-table:: Lookup outcomes in S2
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Action
   * - Valid way with a matching tag, fewer than ``LG_CACHE_COPY_BACKLOG``
       copy records queued
     - Hit. A copy record (entry, first chunk, beats, set, way) is queued,
       and the way becomes most recently used.
   * - Valid way with a matching tag, the copy backlog full
     - The request goes to lg_fetch without a fill. The line stays valid and
       becomes most recently used.
   * - No hit, and a way that is not pending and has no copy queued
     - Miss with a victim. An invalid way is preferred, then the pseudo-LRU
       way. The way becomes invalid and fill-pending, its new tag is written
       in the next cycle, and the request goes to lg_fetch.
   * - No hit and no such way, or the entry is already no-fill, or its table
       is being swept, or a way with the row's tag is still fill-pending
     - Miss without a fill. The request goes to lg_fetch.

Lookups are admitted only with room in the miss FIFO and the copy queue for
everything in the pipeline, so S2 never stalls. The copy engine gives two
beats per cycle, 0.33 to 0.4 INT8 rows of dimension 256 (five or six beats),
where the INT8 target needs 0.225. The copy queue has eight records, but S2
stops queueing copies at a backlog of two (``LG_CACHE_COPY_BACKLOG``) and
sends every further found row to lg_fetch without a fill. The two read ports
then add their two beats per cycle to the cache's two, and the copy credit
never holds a lookup back. Two queued records of five or more beats are
enough to keep the copy engine busy.
In the cache unit test (``hot_rate``), 600 lookups of cached eight-beat rows
at one per cycle pass in 600 cycles, 151 of them as copies at 1.98 copy beats
per cycle. With one beat per cycle the same test copied 76. With the backlog
rule taken out (a backlog of eight) every lookup becomes a copy and the 600
lookups take 2,369 cycles, so we keep the rule. A hot stream of short rows
can still outrun two beats per cycle, and the read ports are idle then.

We chose the backlog by running ``measure_int8_cached`` (``make test-long``,
seed 80) with each value, when the copy engine still read one beat per cycle.
The same jobs on a table with the cache off are ``measure_int8_uncached``. No
value reaches the 90 % target, and the cache-off run misses it too, so the
shortfall is not in the copy path alone. With the two-beat copy engine and a
backlog of two (the last row of the table below), more rows are copied. The
same tree gives 86.64 % with the cache off, so the two-beat copies cost no
rate there. Other backlog values have not been run with it.

.. list-table:: INT8 rate with hot rows against the copy backlog
   :header-rows: 1
   :widths: 30 35 35

   * - Copy backlog
     - ``reduction_percent``
     - ``read_saving_percent``
   * - 1
     - 84.10
     - 33.06
   * - 2
     - 87.74
     - 37.65
   * - 3
     - 87.56
     - 39.86
   * - 4
     - 86.91
     - 42.03
   * - cache off
     - 89.36
     - 19.77
   * - 2, two-beat copies
     - 86.74
     - 48.17

A found row is never given a victim, so it cannot end up in two ways of its
set. A miss writes the tag RAM in the cycle after S2, and S0 waits that cycle,
so a lookup costs one parallel tag read and at most one write. Valid and pending bits are read in S2 only,
so a lookup right behind a miss in the same set sees the victim as pending.

Data is held in eight banks of 512 words by 512 bits (four 8 KB macros each).
Beat ``k`` of the line in set ``s`` and way ``w`` is stored in bank
``k ^ s[2:0]`` at word ``{s, w}``, so beats ``k`` and ``k + 1`` are always in
two different banks. The copy engine reads the head record two beats per cycle
and sends each pair as one transfer on ``lc_*``. Beat ``k`` goes to landing
address ``(2 * chunk + k) mod 1024`` and beat ``k + 1`` to the next address.
lg_assemble counts these beats like fetched ones and reports the entry landed
on ``ld_*``, so the tracker entry, and with it the queue's busy bit, stays
live until the copy is done. A copy record keeps its way out of victim choice,
and counts toward the backlog, until its last beat has been read, so a later
miss can never overwrite a line that a queued copy still has to read. At most
four read transfers (eight beats) wait in front of ``lc_*``, so with
``lc_ready`` low a record of up to eight beats can still finish its reads and
leave the queue.

Fill writes take precedence over copy reads in the data banks. The bank
conflict rule for a copy is as follows:

* Neither bank is being written: both beats are read, or the last beat alone
  when one is left.
* Only the bank of the second beat is being written: the first beat is read
  alone, and the pair continues from the next beat in the next cycle.
* The bank of the first beat is being written: nothing is read in that cycle.

For example, a five-beat row in set 3 has its beats in banks 3, 2, 1, 0 and 7.
With no fill writes it is read as (3, 2), (1, 0) and (7) in three cycles. If
a fill write holds bank 2 in the first cycle, it is read as (3), (2, 1), (0, 7).

Fill beats are picked off ``l0_*`` and ``l1_*`` as they land. A per-entry
record written at the miss gives the line, and each port has an eight-deep
write queue into the banks. Port writes take precedence over copy reads, and
two port writes to one bank take turns, so each queue drains at least every
other cycle. A beat with an error response, or one that finds its queue full,
marks the line bad. When ``ld_*`` reports the entry's last beat, a validate
record waits until both queues have written every beat queued before it, then
clears the pending bit. The line becomes valid only if the entry was neither
orphaned nor no-fill at ``ld_*``, ``ld_error`` was clear, the line is not
bad, and no invalidation touched the set in between.

INVALIDATE and DEFINE reach the cache on ``cinv_*`` in the same cycle as
lg_reconf marks the tracker entries of the table. The sweep then visits the
128 sets in order, one tag read each, taking turns with lookups, and clears
every valid line of the table and slots whose row lies in
``[first, first + count)``. ``cinv_done`` is a one-cycle pulse at the last
set. From ``cinv_valid`` to ``cinv_done``, lookups of the table neither hit
nor fill, and every validate record is failed, because its data may have
been read before the memory changed. An update invalidation on ``uinv_*``
runs one tag read of its set, clears a matching line, fails the validate
records of that set and answers with ``uinv_ready`` in the same cycle.

.. list-table:: Cache state
   :header-rows: 1
   :widths: 26 20 54

   * - State
     - Size
     - Held in
   * - Line data
     - 256 KB
     - eight single-port banks, 32 fakeram7_256x256 macros
   * - Tags
     - 4 x 128 x 32 bits
     - one single-port RAM wrapper per way (4,096 bits each, so flops)
   * - Valid, fill-pending
     - 2 x 512 bits
     - flops
   * - Pseudo-LRU
     - 128 x 3 bits
     - flops
   * - Fill line per entry
     - 3 x 512 x 9 to 11 bits
     - one-read one-write RAMs, one per port and one for ``ld_*``
   * - Copy queue
     - 8 records
     - flops
   * - Port write queues
     - 2 x 8 beats
     - flops
   * - Validate queue
     - 32 records
     - flops

Job contexts
------------

Every unit that needs fields of a job keeps its own copy of them, one entry
per job slot, in an ``lg_job_ctx`` register file. Admission composes the
whole record once (job descriptor and the captured table descriptor) and sends
it with the slot number on ``jctx_*``. The top level cuts out each unit's
slice, so a unit has input pins only for the fields it reads, and every
context is written on the same clock edge as lg_queue sets the slot's valid
bit. There is no register stage on the way, so no unit can see a valid job
before its own fields are written, and lg_queue's free-slot, FENCE, drain and
abort decisions see the new job in the next cycle like everything else.

.. list-table:: Job context of each unit
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Fields kept per job slot
   * - lg_queue
     - operation, bag count, tag, table, generation and generation slot
   * - lg_index
     - index, offset and weight bases, index count, index width, pooling,
       bounds mode, pad, table rows, dimension, format, the low six bits of
       table base and stride, table and generation slot (``LG_XI_*``)
   * - lg_track
     - cache enable
   * - lg_assemble
     - low base and stride bits, dimension, format, STRICT or RELAXED
       (``LG_XA_*``)
   * - lg_reduce
     - pooling and dimension (``LG_XR_*``)
   * - lg_output
     - output base and stride, error base, tag, dimension, BF16 output,
       stream output (``LG_XO_*``)
   * - lg_update
     - index, gradient and state bases, table base and stride, pad, index
       count, index width, learning rate, epsilon, optimizer, bounds mode,
       rows, dimension, format, table and generation slot (``LG_XU_*``)

A context is read only for work of a live job: a bag in a lane, an update
slot, a record being written. Work that can outlive its job never names the
job slot. A tracker entry is the case to watch: a WAIT_WRITE entry or a
request queued behind a full read port can still be waiting after every bag
that wanted it has ended, its job has completed and the slot holds a new job
of another table. Fetch requests therefore carry the key (table, generation
slot, row) and the exact beat count, and lg_fetch reads base and stride from
its own 128-entry copy per (table, generation slot), written by the DEFINE
that wrote the descriptor store. A DEFINE is refused while its slot is
referenced and marks that slot's tracker entries no-merge and no-fill, so a
late fetch that reads the newer geometry lands in an entry that no lookup can
reach. The mark also covers lookups of the slot that are still in T0 to T3
when the invalidation comes: each stage keeps a sticky bit set by a matching
invalidation, and the entry such a lookup allocates is no-merge and no-fill
from the start. lg_cache and lg_convert read no job field (the format rides on the
chunk tag), so they have no context.

``lg_job_ctx_chk`` is bound to every context and asserts that a write lands
only on a free slot and that a read used for work names a valid slot.

Unit interfaces
---------------

Every unit has the clock ``clk`` and the synchronous active-low reset
``rst_n``. Signal widths and field positions are named in
``rtl/lg_defines.vh`` and every connection is made by name in ``lg_top``. A
pair ``x_valid``/``x_ready`` moves one transfer in each cycle in which both
are high, and the payload is held stable while ``x_valid`` is high and
``x_ready`` is low. A bus without a ready signal must be taken by its receiver
in every cycle in which its valid is high.

Job slots are numbered ``queue * 2 + k`` with ``k`` in 0 and 1, so the queue
of a job slot is its number shifted right by one. A waiter is a window slot of
a bag lane in one of the lane's two banks (``lane * 128 + bank * 64 +
slot``, 0 to 1,023) or an update slot (``1024 + slot``). A lane changes bank
each time it is framed.

.. list-table:: Interfaces between units
   :header-rows: 1
   :widths: 18 14 68

   * - Signals
     - From, to
     - Meaning
   * - ``q_cfg``, ``q_sq_reset``, ``q_cq_reset``
     - regs, queue
     - Ring bases, sizes, the submission tail (doorbell), the completion head
       and the weight of every queue. A reset pulse clears the ring's head
       and tail after a write of its size register.
   * - ``q_cmd_*``
     - regs, queue
     - A queue command (resume, pause, drain, abort) that is legal in the
       queue's present state. Illegal commands are answered by lg_regs and
       never reach lg_queue.
   * - ``q_state``, ``q_sq_head``, ``q_cq_tail``, ``q_err_cause``,
       ``q_quiet``, ``q_job_busy``, ``q_comp_pulse``, ``q_err_pulse``
     - queue, regs
     - Queue status for the registers and the interrupt sources.
   * - ``adm_valid``, ``adm_table``, ``adm_slot``, ``adm_defined``,
       ``adm_desc``
     - queue, regs
     - Admission. In the cycle of ``adm_valid`` lg_regs returns the table's
       live slot and whether it is defined, and raises that slot's reference
       count in the same cycle when it is. The table descriptor of that slot
       follows on ``adm_desc`` one cycle later.
   * - ``rel_*``
     - queue, regs
     - Lowers the reference count of a (table, slot) once the job's
       completion record has its write response.
   * - ``tbl_*``, ``retire_*``
     - regs, reconf
     - Table commands from the staging registers and their results, the
       descriptor-store write, the live flip and the retirement event.
   * - ``jctx_valid``, ``jctx_job``, ``jctx_info``
     - queue, index, track, assemble, reduce, output, update
     - The job-context write of one admission: the job slot and the record
       that admission composes (``LG_JI_*``). Each unit takes only its own
       slice (``LG_XI_*``, ``LG_XA_*``, ``LG_XR_*``, ``LG_XO_*``,
       ``LG_XU_*``, and the cache-enable bit for lg_track) and stores it on
       the same clock edge as lg_queue stores its own fields and sets the
       slot's valid bit. A slot is written only while it is free.
   * - ``job_valid``
     - queue, index, track, assemble, reduce, output, update
     - One bit per job slot, set from the context write until the slot is
       freed after its completion record and its reference-count decrement.
   * - ``geo_wr_*``
     - reconf, fetch
     - The descriptor-store write of an accepted DEFINE, which also writes
       base and stride of that (table, generation slot) into lg_fetch.
   * - ``bag_*``
     - queue, index
     - Bag grants in weighted round robin. A grant is taken when lg_index has
       room to stage the bag. The bags of one job are granted in order. A
       queue may hold at most eight staged bags (``LG_STAGE_PER_QUEUE``).
       lg_queue counts each queue's staged bags and never offers a bag that
       lg_index would refuse, and a queue at the limit keeps its round-robin
       turn. An offered bag of a queue whose abort is pending is withdrawn
       if lg_index has not taken it, an exception to the hold rule above,
       so that the abort never waits for a staging entry. An offered update
       job (``ujob_*``) is never withdrawn.
   * - ``q_frame_en``
     - queue, index
     - Per queue, staged bags may be framed into lanes (cleared by pause).
   * - ``unstage_valid``, ``unstage_queue``
     - queue, index
     - A paused queue gives back its staged bags. lg_index drops every
       staged bag of the queue (each leaves once its reads are back and no
       longer counts against the queue's limit), and lg_queue rewinds the
       queue's jobs to their first unframed bag and clears its staged count
       in the same cycle. It is sent only while the queue is PAUSED and no
       bag of the queue is on offer, so the bags are granted again after
       RESUME in job order and bag order.
   * - ``frm_*``
     - index, assemble, reduce, output
     - A lane starts a bag (lane, job slot, bag number, and in ``frm_bank``
       the waiter bank it moves to). It is sent once, ahead of every window
       message of that bag.
   * - ``sq_req_*``, ``si_req_*``, ``su_req_*``, ``sr_*``
     - queue, index, update, fetch
     - Stream reads. A request names a 64-byte aligned address, 1 to 8 beats
       that do not cross a 4 KB boundary, and a client tag. The beats of one
       request return in order with ``sr_last`` on the last, but requests may
       complete in any order and beats of different requests may interleave.
       ``sr_client`` names the requester, and responses are not
       back-pressured, so a client reserves its buffer before it asks.
       ``*_req_queue`` names the queue a request works for, so that lg_fetch
       can report the queues whose stream reads are outstanding
       (``fetch_q_busy``). A client never reuses a tag while its request is
       outstanding, because lg_fetch finds the queue of a response by its
       client and tag.
   * - ``lk_*``
     - index, track
     - One row lookup per transfer: job slot, lane, the lane's waiter bank
       (``lk_bank``), window slot, table, generation slot, row and the row's
       span in beats. The tracker numbers the waiter ``lane * 128 + bank *
       64 + slot``, and an update slot's waiter is ``1024 + slot``. A
       lookup of a lane that has been stopped is withdrawn if lg_track has
       not taken it, so that a stopped lane never waits for the tracker.
   * - ``win_*``
     - index, assemble
     - Opens a window slot. A row slot is opened in the cycle its lookup is
       taken, with its weight and the row's byte offset in its first beat. An
       end slot (``win_end``) follows the bag's last row and carries the row
       count, or the error cause, AXI response and position.
   * - ``win_retire``, ``lane_stop``, ``lane_bank_idle``
     - assemble, index
     - Per lane: one window slot emptied this cycle (never sent once the
       bag has ended early); the bag ended early at a row error, so the
       lane must issue nothing more for it. ``lane_bank_idle`` has bit
       ``lane * 2 + bank``, set when every row slot opened in that bank has
       had its walk. The bit of the bank the lane is not on also waits
       until the lane's window holds nothing to deliver or drop, because
       the next frame empties the window.
   * - ``lane_free_*``
     - output, index
     - The lane's result or error record has been taken, so lg_index may frame
       it again once it has no stream read outstanding and the bank it moves
       to is idle.
   * - ``lane_busy``
     - convert, index (through lg_top)
     - Per lane, lg_convert holds a chunk or end marker of the lane. lg_top
       clears the lane's two ``lane_bank_idle`` bits on their way to
       lg_index while it is set.
   * - ``ul_*``
     - update, track
     - The update's single lookup that takes the write hazard.
   * - ``rq_*``
     - track, cache
     - Fetch request of a new entry: entry, key (table, generation slot,
       row), first landing chunk, beats, and whether it may fill the cache. Beat ``k`` of the entry lands
       at landing address ``(chunk * 2 + k) mod 1024``.
   * - ``fq_*``
     - cache, fetch
     - Fetch request after a cache miss. In a build without the cache
       ``rq_*`` connects here directly.
   * - ``entry_orphan``, ``entry_nofill``
     - track, fetch, assemble, cache
     - Per tracker entry flags. Data of an orphan is counted and not written.
   * - ``l0_*``, ``l1_*``
     - fetch, cache, assemble
     - One landing beat per cycle from each read port: entry, landing
       address, data, response and the entry's total beats.
   * - ``lc_*``
     - cache, assemble
     - One copy transfer per cycle from the cache, with the same fields.
       ``lc_data`` holds two beats, the one at ``lc_addr`` in the low half.
       When ``lc_pair`` is set the high half is the next beat of the entry,
       for landing address ``lc_addr + 1`` (mod 1024).
   * - ``drop_*``
     - fetch, assemble
     - Beats of an orphan's row burst that were dropped before issue:
       entry, number of beats and the entry's total beats. They are counted
       like landed beats and nothing is written. No ready.
   * - ``ld_*``
     - assemble, track
     - An entry's last beat has been counted. ``ld_error`` is set when any of
       its beats had an error response, and ``ld_resp`` holds the first one.
   * - ``wk_*``
     - track, assemble
     - One transfer per lookup: a waiter of a landed or failed entry, with
       the entry's first chunk, from the walk or, for a lookup that merged
       into a landed entry, straight from T3. The second kind can arrive a
       few cycles after its window slot opened, between other walks, and
       never has an error.
   * - ``dd_*``
     - assemble, track
     - Each waiter sent on ``wk_*`` ends in exactly one ``dd`` for its entry,
       when its row has been read out of the landing buffer or when it
       is dropped. At most one per cycle.
   * - ``dl_*``
     - assemble, convert
     - Delivery of one chunk of at most 64 elements of a row: lane, job slot,
       group (elements ``64 * group`` up), half (FP32 only, elements 32 to 63
       of the group in lanes 32 to 63), lane mask, first row of the bag, last
       chunk of the row, format, raw element bytes packed from bit 0, weight,
       scale and bias. ``dl_end`` closes the bag with its row count or error.
   * - ``cv_*``
     - convert, reduce, update
     - The same chunk as 64 FP32 lanes at lane positions, with the lane mask.
       ``cv_ready`` comes from lg_reduce or lg_update as ``cv_update``
       selects.
   * - ``acc_busy``
     - reduce, assemble (from a register)
     - Per (lane, group, half) at bit ``(lane * 16 + group) * 2 + half``: a
       chunk for it is inside the accumulate loop. Delivery passes over such a
       chunk. lg_reduce still stalls on a hazard it is given.
   * - ``lane_done``, ``lane_cause``, ``lane_resp``, ``lane_pos``
     - reduce, output
     - Per lane, the bag is finished, with its error cause if any.
   * - ``ro_req_*``, ``ro_*``
     - output, reduce
     - Readout of a finished lane. A request with ``ro_req_discard`` frees the
       lane with no data, otherwise the groups follow in order with
       ``ro_last`` on the last, MEAN already scaled.
   * - ``bag_done_*``
     - output, queue
     - A bag's result or error record has its write response, or its stream
       packet is whole in the 64-beat stream buffer. ``bag_done_err`` marks
       an error record.
   * - ``cmp_*``
     - queue, output
     - A 32-byte completion record write. ``cmp_done_*`` returns the write
       responses in request order.
   * - ``ujob_*``, ``upd_present``
     - queue, update
     - An admitted UPDATE job is handed to lg_update by job slot. The job is
       held on offer until ``ujob_ready``, also when its queue is aborting,
       and a checker asserts that valid and job stay stable. When every
       index of the job has ended, ``ujob_done_*`` returns the job slot, the
       status and the counts of indices ended and error records written for
       the completion record. ``upd_present`` is low in a build without
       lg_update.
   * - ``uw_*``, ``uw_done_*``
     - update, output
     - Row and state write bursts with AWID 3, each at most one 4 KB page.
       lg_output arbitrates whole bursts with its own traffic and returns
       the write responses in request order.
   * - ``ue_*``, ``ue_done_*``
     - update, output
     - One UPDATE error record (job slot, index position, cause, AXI
       response), written by lg_output at ``err_base + 16 * position`` with
       AWID 1. ``ue_done_*`` returns its write responses in request order.
   * - ``dl_update``, ``dl_uslot``, ``cv_update``, ``cv_uslot``
     - assemble, convert, update
     - A walked update waiter (``1024 + slot``) has its row delivered on
       ``dl_*`` like a lane's row, with ``dl_update`` set, and lg_convert
       passes it to lg_update instead of lg_reduce. A failed row gives one
       ``dl_end`` transfer with ``dl_update`` set, cause ROW_READ and the
       response instead of the data.
   * - ``uinv_*``
     - update, cache
     - Invalidates the cache line of one (table, slot, row). ``uinv_valid``
       is held until ``uinv_ready``, which is high for one cycle once no
       later lookup can hit the old line.
   * - ``abort_req_*``, ``abort_done_*``, ``abort_valid``, ``abort_mask``,
       ``abort_active``, ``*_q_busy``
     - queue, reconf, all
     - Abort request and completion (one queue per transfer), the one-cycle
       broadcast of the newly aborted queues (``abort_mask``), the queues
       whose abort has been broadcast and is not yet done
       (``abort_active``, which includes the ``abort_mask`` bits in the
       broadcast cycle), and per unit the queues that still hold resources.
       lg_queue's own bits (``queue_q_busy``) show an update job on offer.
   * - ``inv_*``, ``cinv_*``
     - reconf, track, cache
     - Invalidation: every tracker entry of a table's slots becomes no-merge
       and no-fill in one cycle, and so does every entry that a lookup of
       those slots then in T0 to T3 allocates. The cache sweeps a row range.
       ``cinv_valid`` rises in the cycle of ``inv_valid``, and ``cinv_done``
       is a one-cycle pulse after the sweep's last set.
   * - ``haz_*``
     - reconf, track, update
     - The write-hazard table, its take in the tracker, the allocation-order
       watermark per update slot and its release. The tracker sees
       ``haz_release_*`` in the cycle lg_update raises it, one cycle before
       ``haz_valid`` falls.
   * - ``trk_init_done``, ``fetch_init_done``
     - track, fetch
     - Free lists rebuilt after reset. Admission waits for both.

Update data path
----------------

lg_update_data holds what each of the eight update slots knows and does the
arithmetic of an UPDATE. lg_update_ctl starts a slot with ``sd_start``, and
the slot takes the table format, dimension, optimizer, lr and eps from its
job slot's record.

Gradient beats go into a 32 KB gradient buffer, 4 KB per slot, kept as
aligned words of 16 FP32 lanes (word ``w`` holds elements ``16w`` to
``16w+15``). A beat is rotated by its row's offset as it arrives, so an
unaligned beat lands in two neighbouring words and the 65th beat of a row
needs no space of its own. The words sit in four one-read one-write banks by
``w mod 4`` (128 words of 512 bits each, which map to fakeregfile_128x64
macros), so a beat writes its two words in one cycle. Beats take no
back-pressure and always win a bank's write port.

Once every gradient beat is in, the step factor is worked out. For SGD it is
lr. For row-wise Adagrad three units share the work, and a slot moves from
one to the next, so each of them can work on a different slot.

lg_update_sum reads the slot's words in order at one word per cycle, squares
them in a 16-lane multiplier and adds them into four partial sums per lane.
The partial sums circulate in the lane's four-stage adder, which moves only
when a square arrives. Word ``w`` therefore always meets the partial sum of
word ``w - 4`` at the adder output and goes into partial sum ``w mod 4``,
which is the order the specification gives, whatever gaps the buffer's read
port leaves. The first four words add to +0, and lanes past the row's end
square as +0, which leaves the sums unchanged. After the last word we send
pad words through the multiplier as +0 until the word count is a multiple of
four, so the ring always ends holding ``q0`` to ``q3`` in that order.

The four sums leave the ring on the next four moves and are caught in hold
registers. Those moves are normally the next slot's first words, which add to
+0 anyway, so the unit goes from one slot to the next without a gap. When no
slot is waiting, drain moves (+0 plus +0) push the sums out instead. A drain
move is only allowed before the next slot's first move, because an extra move
after it would shift that slot's words into the wrong partial sums. The unit
picks a new slot only while the hold registers are free and at most one
earlier slot still has sums in the ring, so a sum never finds the hold
registers taken.

lg_update_fold takes the hold registers and works on its own bank of 16
adders. It folds each lane as ``(q0 + q1) + (q2 + q3)``, adds the 16 lane sums
in the balanced tree by feeding the adder output back to its input, and
scales by RNE(1/dim) from lg_fp_recip. The reciprocal is kept while the
dimension stays the same, so it is worked out once per job in practice. The
fold of a slot takes about 30 cycles and runs while lg_update_sum reads the
next slot. For a row of dimension 128 (8 words) the sum unit is free again
after about 10 cycles, and for dimension 1,024 (64 words) after about 65.

lg_update_step takes a slot once it has its scaled sum and its state word. It
has two stages with an adder each. The root stage adds the state and the
scaled sum and takes the square root (lg_fp_sqrt), and the divide stage adds
eps and divides lr by the result (lg_fp_div), after which ``ds_step`` is sent.
Each stage takes about 35 cycles, so the root of one slot runs beside the
divide of another. All three units pick slots in round robin and never wait
for a state word while holding another slot's work.

An Adagrad slot looks up its row as soon as its gradient and state word are
in, so the sum and step run while the row is read. The row usually lands
after the step is known. When it does not (a merge into a landed entry or a
cache copy), the data half holds the chunk with ``cv_ready_update`` low until
the step is sent, which stalls lg_convert for that time.

Row chunks arrive from lg_convert with ``cv_update`` set. A chunk is held in
one register and issued as up to four words, one per cycle. Each word reads
its gradient word (chunk word ``k`` of group ``g`` is word ``4g+k``, in bank
``k``), multiplies it by the step factor, subtracts the product from the row
element and writes the result over the gradient word, which is no longer
needed. The multiply and add pipes hold while the result's bank is taken by a
gradient beat. ``ds_done`` follows the write-back of the row's last word.

On ``sd_write`` the row's words are read in order, turned into 64-byte
vectors in the table format (one word per vector for FP32, two for BF16 and
FP16, rounded with RNE), and memory beat ``b`` is formed from vectors ``b-1``
and ``b`` shifted by the row's byte offset. The strobe covers the row's bytes
only. A chunk of a cancelled slot and every ``cv_end`` transfer are taken
and dropped, and a chunk of a live slot that has not sent its step waits.

An update row reaches lg_convert through lg_assemble like a lane's row.
lg_assemble learns each slot's job and row offset from its ``ul_*`` lookup
(only the low six bits of base plus row times stride are needed). Walked
update waiters queue in a FIFO in walk order and take the ninth delivery
context. When an update row and a lane row both wait for a context, they
take turns, so neither starves the other. The ninth context is not held back
by ``acc_busy`` or the spacing rule, because its chunks never enter
lg_reduce. It is held back instead while its slot's bit of ``uslot_ready``
is clear, which lg_update keeps clear from a slot's start until the slot has
its step factor (always set for SGD, whose lookup follows the step). A row
chunk that lg_update could not take at once would stop lg_convert and every
lane behind it for as long as the step takes, a few hundred cycles for an
Adagrad row of dimension 1,024. Its chunks leave with ``dl_update`` and ``dl_uslot`` set, and a
failed row leaves as one ``dl_end`` transfer with cause ROW_READ and the
entry's response. The entry's ``dd`` is given as for a lane.

The unit test (``make -C dv/unit/update test``, seeds 1 to 3) sends the
row chunks of about half of the Adagrad slots as soon as the gradient and
the state word are in, as the control half can, and the rest after
``ds_step``. It fails if a chunk is taken before its step. An early chunk
waited up to 195 cycles for its step, and other chunks see
``cv_ready_update`` low for at most 5 cycles in a row while gradient beats of
other slots arrive in 85 % of cycles. About a third of the Adagrad slots
that the case file does not cancel are cancelled 5 to 150 cycles after both
their gradient and their state word are in, and started again at once (33
slots over the three seeds). Their first run gets a different state word,
so a result left over from the sum, fold or step of that run would show in
the row. An Adagrad row of dimension 1,024 waits at most 380 cycles from the
cycle its last gradient beat is reported to its ``ds_step``, with up to
eight slots of rows between 4 and 1,024 elements working at once. That wait
includes state words, which the testbench sends up to 400 cycles after the
slot starts. With the fold and the step of one
slot holding up the next, the same test measured up to 492 cycles. The
assemble unit test (``make -C dv/unit/assemble test``, test ``update``) sees
an update row wait at most 330 cycles from its walk to its first chunk while
the lanes deliver, most of it for ``uslot_ready``.

Pool state seen by checkers
---------------------------

A checker bound to ``lg_top`` can read the pools by hierarchical name. When
the engine is idle after reset or at the end of a test, every one of them is
back at its reset value.

.. list-table:: Pool state
   :header-rows: 1
   :widths: 40 60

   * - Name under ``lg_top``
     - Idle value
   * - ``u_track.e_live``
     - zero (no tracker entry live)
   * - ``u_track.free_chunks``
     - 512 landing chunks
   * - ``u_fetch.u_port0.node_free_reg``, ``u_fetch.u_port1.node_free_reg``
     - all 256 read nodes free
   * - ``u_fetch.u_port0.id_count_reg``, ``u_fetch.u_port1.id_count_reg``
     - zero bursts on each of the 64 IDs
   * - ``u_index.ifree_reg``, ``u_index.wfree_reg``
     - 16 of the 32 bits set in each (the other 16 blocks belong to the
       lanes)
   * - ``u_index.u_stage.valid_reg``
     - zero (no staged bag)
   * - ``queue_q_busy``, ``track_q_busy``, ``fetch_q_busy``,
       ``index_q_busy``, ``assemble_q_busy``, ``reduce_q_busy``,
       ``output_q_busy``, ``update_q_busy``
     - zero; these are the bits lg_reconf waits on before an abort is done
