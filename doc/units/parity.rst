Parity slots
============

The parity unit (``mdn_parity``) accumulates the XOR parity of every open
stripe in one of five 16 KiB slots and writes the result to the slot's four
parity handles in the buffer. Each slot is two ``fakeram7_256x256`` macros.
Quarters 0 and 1 of a slot live in the first macro and quarters 2 and 3 in
the second, so a quarter is 128 words of 32 bytes. The allocator takes a
slot when it opens a stripe, sends one XOR request per placed unit and the
parity page's descriptor after the final page, and frees the slot when the
parity program has reported. Degraded reads borrow single quarters of a free
slot, and the reconstruction unit XORs the surviving members of a stripe into
such a quarter through the unit's reconstruction XOR port.

======================== ==================================================
Module                   Job
======================== ==================================================
``mdn_parity``           Quarter state, lookups and the wiring of the parts
``mdn_parity_dispatch``  Stream queues, recon queue, retire rings, read
                         dispatch, member credit and the read address
``mdn_parity_xor``       Burst contexts, read data, slot macros and the
                         words of each write-through and recon write-out
``mdn_parity_write``     Write-through jobs, recon write-outs, write
                         addresses, responses, recon answers and the
                         pad-handle fill
``mdn_parity_desc``      Parity descriptors and the error log
``mdn_parity_retire``    Retire ring of one stream
``mdn_parity_pool``      Slot states, offer and lending
``mdn_parity_pkg``       Internal types and sizes
======================== ==================================================

Operation
---------

Data units enter two queues of eight entries, one per stream. Pad units never
enter a queue. A first pad marks its quarter as zero, which costs no macro
write, and a data unit that later lands on a zero quarter is written as it is
instead of being XORed. A data unit that is first is also written as it is.
Every other data unit is XORed into the quarter.

Every final member, data or pad, closes its quarter and queues a
write-through job for it as it is accepted. For each quarter the unit counts
the data units accepted and not yet through the slot (pending) and the units
whose reads have been issued and are not yet through (in flight).

The XOR port takes the units of one final page at a time. A slot is being
summed while all four of its quarters are closed and one of them still has
pending units. While a slot of one stream is being summed, every final
member of the other stream is held at the port. A final data member is also
held while a quarter of its own slot that is not yet closed has pending
units, so that a final page is taken only when the datapath can sum it at
once. A final pad is not held for its own slot, because it only closes its
quarter, and the write-through then goes with the quarter's last data unit.
Both holds wait only on units already taken, so they end whatever the port
does. A held request of one stream can be replaced at the port by a request
of the other stream, which the unit takes if no rule holds it. The
allocator keeps each stream's request as offered until it is taken, and
once the first unit of a final page is taken it offers nothing else until
the fourth is taken.

A dispatcher looks at the two queue heads each cycle and issues at most one
read burst.

- A final member is a final-page unit. It is read as one 256-beat burst with
  read ID 1, and up to two are in flight. A final-page unit waits until no
  earlier unit of its quarter is in flight.
- Every other data unit is read as 16 bursts of 16 beats with read ID 0, and
  up to ten are in flight. The unit stays at its queue head until its last
  burst is issued.
- A unit of a closed quarter is urgent. This is the case for the last data
  page before the pad pages of a flush. It keeps read ID 0, so that it cannot
  overtake the units read before it, but it goes ahead of the other members.
- No 16-beat burst is issued while a final-page unit sits at a queue head or
  two final-page bursts are in flight, and no other member burst while an
  urgent unit sits at a queue head.
- Between two final-page units the stream of the oldest write-through job
  wins. Between two units of the same class the streams alternate burst by
  burst.

The 16-beat bursts are paced by a credit of up to 16 beats. The credit rises
by one in each cycle in which the read channel is idle or takes a beat of ID
0, and each burst costs 16. Member reads therefore run at the datapath's rate
and keep about one read latency of beats outstanding, whatever that latency
is. A final page that arrives behind them waits for at most about 16 beats
more than the latency. Final-page beats earn no credit, because bursts
issued behind them would only wait and delay the next final page.

Read data pipeline
------------------

===== =====================================================================
Stage Work
===== =====================================================================
R     Accept a beat. The ID selects the oldest burst context of its class,
      which gives slot, quarter and beat index. An even beat is kept as the
      low half of a word. An odd beat completes the word. The last beat of
      a unit marks its request as read.
A     Read the old word from the slot macro, unless the word is written as
      it is.
B     XOR the word with the macro output and write it back. The last word of
      a unit ends it in its quarter.
===== =====================================================================

A macro is read in stage A and written in stage B of the next cycle, so one
word every two cycles reaches each macro, which is 16 bytes a cycle.
``r_ready_o`` drops for one cycle when beats of the two read IDs interleave,
rather than let two words meet on one macro. It also drops when the
write-through has waited two cycles for a macro that stages A and B keep
busy.

Write-through
-------------

Jobs wait in a queue of eight entries and are worked in order. A job writes
its quarter to the handle ``PARITY_HANDLE_BASE + slot * 4 + quarter`` as one
256-beat burst with write ID 2. The job makes the quarter's words in order,
one at a time, each from one of three sources.

- Zeros, when the quarter is marked zero and no unit is pending, and for the
  pad-handle fill.
- Stage B, when exactly one unit of the quarter is pending and stage B
  writes the next word of it.
- The slot macro, for a word that the quarter's last unit has already
  written, or for any word once no unit is pending. The macro is read in a
  cycle in which stage A reads no macro and stage B does not write the
  job's macro.

A job waits while two or more units of its quarter are pending. The
write-through of a quarter therefore overlaps the XOR of its last unit,
whether that unit is on the final page or comes before the pad pages of a
flush. The words pass through a queue of four words to ``w_o``, two beats a
word. When that queue is full, a word from stage B is skipped and read back
from the macro later.

The write address of a job is sent, and its response awaited in order, when
the job's first word is made rather than when the job is queued, so that a
queued job does not hold the buffer's write channel.

The buffer's write channel carries the data of its bursts in address order,
and the write-through fills it at its full rate. A summary burst of the
metadata unit whose address came between two quarters would therefore send
its eight beats ahead of the next quarter, fill the word queue and make the
job read words back from the macro while the datapath still uses it. To
avoid this, ``aw_lock_o`` is high, one cycle late, while the job at the queue
head is a stream job that can start or is under way (one unit or none
pending in its quarter). The write arbiter of the top level then grants the
buffer's write address to the parity unit alone. ``aw_lock_end_o`` marks the
address of a slot's last write-through, the job whose final member closed
the last open quarter of the slot. A unit that waits is granted right after
the marked address, or after four parity grants in a row if no mark comes
first. A summary burst therefore waits for at most four parity bursts and
never goes between two quarters of one slot, even while the jobs of the
other stream's slot follow at once. A repeated job and the pad-handle fill
take no lock and carry no mark, so a burst of another unit can go before or
after a repeat.

A slot's parity descriptor leaves on ``prog_o`` when its descriptor has
arrived on ``par_desc_i`` and all four write responses of the slot have
returned. The descriptor is sent as received, with ``kind`` set to
``PK_PARITY``, ``slot`` set to the slot and ``handle[q]`` set to
``PARITY_HANDLE_BASE + slot * 4 + q``. Descriptors of one stream leave in the
order in which they arrived on ``par_desc_i``. When both streams have one
ready, the host stream goes first.

When ``cfg_i.enable`` rises, the unit writes 4 KiB of zeros to the pad
handle. ``pad_ready_o`` rises after its write response and falls when
``cfg_i.enable`` falls.

Reconstruction XORs
-------------------

The reconstruction unit sends ``recon_xor_t`` requests on ``rx_i``. Each
request names a lent quarter (``qtr``) and a 4 KiB buffer handle. The unit
reads the handle and XORs it into the quarter, or writes it as it is when
``first`` is set. After the request with ``last`` set, the unit writes the
quarter to ``dest_handle`` and answers on ``rx_done_o`` with the quarter once
the last write response has returned. ``error`` is set when any read or write
of that quarter returned an error response.

The requests wait in a queue of four entries and are read as a third source
beside the two streams, ranked with the ordinary members. They are read in
16-beat bursts with read ID 0, and the bursts of the three sources rotate
when they compete. A final-page unit or an urgent member therefore always goes
first. The write-out waits until every XOR of its quarter has passed the
slot, then reads the quarter from the macro and writes it in 16 bursts of
16 beats with write ID 2. A write-out burst starts only between write-through
jobs and only while no write-through job is queued, and at most four of its
bursts wait for responses. A write-through job that arrives meanwhile
therefore waits for at most one 16-beat burst.

The requests of one quarter must arrive in order, starting with ``first``
and ending with ``last``, and the quarter must stay lent until its answer
has been taken. Requests of different quarters can interleave. At most four
write-outs are in flight, one per lent quarter, so the answer queue of four
entries never overflows.

Retired requests
----------------

The allocator numbers the XOR requests of each stream in ``xor_i.seq``,
counting from 0 after reset and wrapping at 256. ``xor_retired_o[stream]``
is the number of the oldest request of that stream whose buffer read has not
finished, or the next number expected when none is outstanding. A data
unit's read finishes with the last beat of its last burst. A pad finishes as
it is accepted. You can release a unit's buffer handle once
``xor_retired_o`` of its stream has passed the unit's number.

Each stream has a ring of 64 entries. A request takes the next entry when
it is accepted, entries are marked finished in any order, and the head
steps over one finished entry per cycle. The retired number moves forward
only. A stream with 64 requests outstanding gets no ``xor_ready_o`` until its
head moves.

Slots and quarters
------------------

A slot is free, taken (from ``slot_take_i`` until ``slot_free_i`` with
``hold`` clear) or held (after ``slot_free_i`` with ``hold`` set, until a
later ``slot_free_i`` of the same slot with ``hold`` clear). The unit offers
the lowest free slot on ``slot_valid_o`` one cycle after ``slot_want_i`` is
seen high, and holds the offer until ``slot_take_i`` takes it, even if
``slot_want_i`` falls. ``held_valid_o`` and ``held_slot_o`` show the held
slot.

Quarters are lent from one free slot at a time, the lending slot, chosen as
the lowest free slot that is not on offer. ``qtr_req_ready_o`` is high while
``slot_want_i`` is low or a read turn is open, and the lending slot has a
quarter left or a free slot can become the lending slot. ``qtr_o`` names the
slot and its lowest quarter not lent. The slot stops lending, and can be
offered again, in the cycle after its last quarter returns on ``qtr_ret_i``.

A read turn keeps streams that always want a slot from holding off the
degraded reads for good. The pool notes whether the last slot event was a
take by a stream or a lend. A turn opens when ``qtr_req_valid_i`` is high
and either a stream takes a slot in that cycle or the last event was a take.
No event has happened after reset, so a request that waits from the start
opens no turn until the first take.
While a turn is open, or about to open, and no slot lends, no new slot is
offered, so the next free slot becomes the lending slot. Once the turn has
lent a quarter, it closes when a quarter returns or all four are out, and it
closes at once when no request waits and no slot lends. A slot freed while
reconstructions wait therefore becomes the lending slot whenever the slot
before it went to a stream, even when that take came before the request. A
request waits for at most one slot hold, and a stream waits for at most the
reconstructions of one turn. The unit bench fails a take of a slot offered
while a quarter request waits with no quarter out, when the slot before it
also went to a stream.

Interface rules
---------------

================================ =========================================
Signal                           Rule
================================ =========================================
``xor_ready_o``                  Depends on ``xor_i.stream``, ``xor_i.pad``,
                                 ``xor_i.slot`` and
                                 ``xor_i.final_member``. From the second
                                 cycle after reset on, a request is
                                 accepted when its stream has fewer than
                                 64 requests outstanding, a data unit also
                                 needs room in its stream queue, and a
                                 final member also needs room in the job
                                 queue, no pad-handle fill waiting and no
                                 hold (see Operation).
``xor_retired_o``                One number per stream, reset to 0. See
                                 Retired requests.
``par_desc_ready_o``             Depends on ``par_desc_i.stream``. Each
                                 stream can hold five descriptors.
``rx_ready_o``                   Depends on ``rx_i.last``. High from the
                                 second cycle after reset while the recon
                                 queue has room, and for a last request
                                 also the write-out queue.
``rx_done_valid_o``              Answers in the order the write-outs
                                 finish.
``slot_free_ready_o``,           High from the second cycle after reset
``b_ready_o``                    on.
``ar_o``, ``aw_o``               Registered. Read bursts are 16 beats
                                 (ID 0) or 256 beats (ID 1) inside one
                                 handle, and a retry reads from an even
                                 beat to the end of the burst it
                                 repeats. Write bursts are 256 beats (ID 2)
                                 at a handle's start, or 16 beats inside
                                 a recon destination handle.
``w_o``                          Full strobes. Beats of one burst are
                                 consecutive, bursts follow address order.
``aw_lock_o``                    Registered. Asks the write arbiter to
                                 grant the buffer's write address to this
                                 unit alone (see Write-through).
``aw_lock_end_o``                Registered with ``aw_o``. High on the
                                 first attempt of a slot's last
                                 write-through, which ends the slot's
                                 locked bursts.
``unprot_valid_o``               Registered. One report per unprotected
                                 stripe, before its parity program.
``idle_o``                       High when no unit, recon request,
                                 burst, retry, write job, write
                                 response, descriptor, report, recon
                                 answer or unretired request is
                                 pending.
================================ =========================================

The allocator must send a stripe's units in order within its stream, with
every unit of a quarter before that quarter's final member, number each
stream's requests consecutively, and send ``par_desc_i`` after the stripe's
final members. At most one slot may be held at a time. The unit asserts that
no unit arrives for a closed quarter, that the numbers follow each other and
that at most one slot is held.

Errors and retries
------------------

A failed buffer transfer is sent again up to three times, so a transfer has
at most four attempts. This holds for member read bursts of either read ID,
recon reads, write-throughs, the pad-handle fill and recon write-outs.

A read burst is checked beat by beat. From the first beat with an error
response to the end of the burst, every word adds zeros to the slot: a word
that is XORed keeps its old value, and a word that would be written as it is
becomes zero. The words before it are XORed as usual. The burst is then read
again from the first failed word (an even beat) to the end of the original
burst, with the same read ID, and the retry XORs each of those words into
the slot. A retry is never written as it is, even for the first unit of a
quarter, because a later unit may already have XORed into the zeros. Each
word of the unit therefore reaches the slot exactly once, whatever the order
of the passes, and nothing has to be undone.

Each retry counts as one more unit pending in its quarter from the first
failed beat on, and as one more unit in flight once its read address is
sent. A write-through or recon write-out therefore waits for every retry of
its quarter, and never reads a word that a retry still owes. The retry
queue holds twelve entries, one per burst context, and a new burst is sent
only while the contexts in use and the retries waiting leave one free, so a
retry never waits for a context and the read data never stalls for one.
Retries go ahead of every other read burst.

A request whose burst failed stays unretired until the last pass of that
burst has finished, so ``xor_retired_o`` does not pass a handle that a retry
still reads. Each entry of the retire ring counts the passes still owed.

A write-through or pad-handle fill with an error response is queued again
and sent whole, ahead of the queued jobs, once the job in progress has made
its last word. The quarter is still in the slot, because the descriptor waits
for its response. A recon write-out with an error on any of its 16 chunks is
sent again whole after the last chunk's response.

A transfer that fails its fourth attempt is given up. Its data stays as
zeros in the slot and the work goes on.

- A member read or write-through given up marks the slot unprotected. When
  the slot's descriptor and write responses are in, the unit reports the
  slot on ``unprot_slot_o`` and sends the parity program only after
  ``unprot_ready_i`` has taken the report. The parity page is still
  programmed, so that the block's pages stay in order. The slot's sum lacks
  the unit, so the allocator frees the slot with ``hold = 0`` also when
  that parity program fails, and the slot is never held.
- A recon read or write-out given up sets ``error`` in the answer of its
  quarter.
- A pad-handle fill given up still raises ``pad_ready_o``.

Every failed attempt of a read burst, and every write response with an
error, pushes one ``ERR_AXI`` entry with source ``ERR_SRC_PARITY``.

===== ====================================================================
Bits  Error entry ``info``
===== ====================================================================
31    1 for a write response, 0 for a read burst
30    1 when an earlier entry was lost because the error port was busy
19:0  Handle of the burst
===== ====================================================================

The unit holds one entry. An error that finds the holding register full is
dropped and flagged in bit 30 of the next entry.

Storage
-------

=================================== ================ =======================
Array                               Size             Default build
=================================== ================ =======================
Slots                               5 x 16 KiB       10 x ``fakeram7_256x256``
Write-word queue                    4 x 256 bits     flops
Parity descriptors                  5 x 179 bits     flops
Low halves of the read classes      2 x 128 bits     flops
Stream queues                       2 x 8 x 37 bits  flops
Recon queue and write-outs          4 x 63 bits,     flops
                                    4 x 29 bits
Burst contexts and read retries     24 x 48 bits     flops
Write-through jobs, responses and   24 x 31 bits     flops
write retries
Retire rings                        2 x 64 x 5 bits  flops
Quarter state and progress          20 x 22 bits     flops
=================================== ================ =======================

The slot storage is 80 KiB in every build. Per quarter the unit keeps a zero
mark, a closed mark, the pending and in-flight counts, and the last word
written by the unit now passing through. No flop array exceeds 1 Kbit.

Rates and measured latency
--------------------------

The XOR datapath takes 16 bytes a cycle. A stripe's parity program latency
is counted from the cycle in which the last data unit is accepted on the XOR
port to the cycle in which the scheduler accepts the descriptor. The unit
tests ``parity_latency`` and ``parity_latency_flush`` measure it with a
buffer of 64-cycle read latency and 64-cycle write-response latency and no
backpressure. ``parity_latency_flush`` also holds both flush cases to the
target. ``parity_xor_rate`` measures the XOR rate while both streams
fill 15-page stripes, with 100-cycle read latency and 28-cycle
write-response latency, over the time from the first data unit accepted to
the last read beat.

=============================================== ============ ============
Case                                            Measured     Target
=============================================== ============ ============
Final page of four units arriving together,     1,172        1,200
other stream's members in flight
16 KiB write closing a stripe, buffer idle      1,159        1,200
Flush after one page (pad pages fill the        1,159        1,200
stripe)
The same flush while the other stream's         1,188        1,200
members stream
XOR rate at 100-cycle read latency              15.80 B      16 B
                                                a cycle      a cycle
=============================================== ============ ============

Ten bursts of 16 beats keep the full rate up to about 140 cycles of read
latency. At 150 cycles the rate falls to 15.2 bytes a cycle. A final page's
data units start their reads only once the earlier units of their stripe are
summed, so a stream that keeps the datapath busy leaves it idle for about
one read latency at the end of each stripe. That costs about 0.1 bytes a
cycle in ``parity_xor_rate``.

The figures hold for stripes whose buffer transfers succeed at the first
attempt. A repeated transfer adds at least a 256-beat burst and a response,
so its stripe misses the target (see the known issues, Targets not met).

When the 128 cycles are split differently between read and write-response
latency, the figures do not change for read latencies from 40 to 120
cycles. With less read latency the flush in this unit test is bounded by the
pad units, which the test sends one a cycle, so that the last final pad
arrives 56 cycles after the last data unit. The allocator does not send them
(it seals a padded stripe at its last page with real units, see the
allocator guide), and at the ports the flush meets the target at 4 cycles of
read latency in the default and the proof build (``top_parity_edge`` and
``top_parity_edge_proof``).

The hold at the XOR port keeps the other stream's final page and the
stripe's own earlier units out of this figure, because they are summed
before the final page is taken. ``parity_final_hold`` sends two-page stripes
on both streams a page at a time, so that final pages meet at the port. The
bench tracks the units of every slot quarter that are taken and not yet
read, and fails a final member taken while that model has units to sum
ahead of it, or taken more than 24 cycles after they were read. On seeds 1
and 2 every one of the 24 final pages was held, each was let in 3 cycles
after the last read that held it, and the slowest parity program took 1,159
cycles (target 1,200).

Reset
-----

Reset clears every queue, count, mark, retry and retire ring, frees every slot and
drops the work in flight. Slot contents are not trusted after reset and need
no clearing, because every quarter of a new stripe starts with a first
member. The pad handle is written again when ``cfg_i.enable`` is seen high
after reset.
