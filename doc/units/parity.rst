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
slot.

The unit is built from four files: ``mdn_parity_pkg`` (internal types),
``mdn_parity_pool`` (slot states, offer and lending), ``mdn_parity_xor``
(read data, slot macros and write data) and ``mdn_parity`` (queues, dispatch,
write jobs and descriptors).

Operation
---------

XOR requests enter two queues of eight entries, one per stream. Pad units
never enter a queue. A pad that is neither first nor final is accepted and
dropped. A first pad marks its quarter as zero, which costs no macro write,
and a data unit that later lands on a zero quarter is written as it is
instead of being XORed. A final pad marks its quarter for a write-through.
A data unit that is first, or that lands on a zero quarter, is written as it
is. Every other data unit is XORed into the quarter.

A dispatcher looks at the two queue heads each cycle and issues at most one
read burst.

- A data unit that is not on the final page is read as 16 bursts of 16 beats
  with read ID 0. Up to five such bursts are in flight. The unit stays at its
  queue head until its last burst is issued, and the two streams alternate
  burst by burst.
- A data unit of the final page is read as one 256-beat burst with read ID 1.
  Up to two are in flight. It waits until no earlier unit of its quarter is
  still in flight, and it creates a write job for its parity handle when it
  issues, so its XOR result goes to the buffer as it is made.
- While a final-page unit sits at a queue head or any final-page write job is
  open, no new non-final burst is issued.
- A final pad creates its write job once nothing of its quarter is queued or
  in flight. The job reads the quarter back from the slot, or sends zeros
  when the quarter is still marked zero.

Non-final units always go out in 16-beat bursts, not only while a final page
waits. A 256-beat burst already issued when the final page arrives would hold
the read channel for up to 512 cycles, which the 1,200-cycle target cannot
absorb. Five bursts of 16 beats keep the read channel busy for read latencies
up to about 60 cycles.

Read data pipeline
------------------

===== =====================================================================
Stage Work
===== =====================================================================
R     Accept a beat. The ID selects the oldest burst context of its class,
      which gives slot, quarter and beat index. An even beat is kept as the
      low half of a word. An odd beat completes the word.
A     Read the old word from the slot macro, unless the word is written as
      it is.
B     XOR the word with the macro output, write it back, and for a final
      unit push it to the write-word queue. The last word of a unit marks
      its quarter idle.
===== =====================================================================

A macro is read in stage A and written in stage B of the next cycle, so one
word every two cycles reaches each macro, which is 16 bytes a cycle. When
beats of the two read IDs interleave, ``r_ready_o`` drops for one cycle
rather than let two words meet on one macro. ``r_ready_o`` also drops while
final-page bursts are in flight and the write-word queue could overflow.

Write-through
-------------

A write job is created for every final member and for the pad-handle fill.
Its address (``BUFFER_BASE + handle * 4096``, 256 beats, write ID 2) is
queued at once, and its 256 data beats follow in job order, so the write
responses come back in job order too. Jobs that take their words from the XOR
pipeline and jobs that read a quarter back or send zeros never wait in the
job queue together. A read-back uses a macro only in cycles when stage A
does not read and stage B does not write that macro.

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
``slot_want_i`` is low and the lending slot has a quarter left, or a free
slot can become the lending slot. ``qtr_o`` names the slot and its lowest
quarter not lent. The slot stops lending, and can be offered again, in the
cycle after its last quarter returns on ``qtr_ret_i``.

Interface rules
---------------

================================ =========================================
Signal                           Rule
================================ =========================================
``xor_ready_o``                  Depends on ``xor_i.pad`` and
                                 ``xor_i.stream``. A pad is always
                                 accepted from the second cycle after
                                 reset on, a data unit when its stream
                                 queue has room.
``par_desc_ready_o``             Depends on ``par_desc_i.stream``. Each
                                 stream can hold five descriptors.
``slot_free_ready_o``,           High from the second cycle after reset
``b_ready_o``                    on.
``ar_o``, ``aw_o``               Registered. Read bursts are 16 beats
                                 (ID 0) or 256 beats (ID 1) inside one
                                 handle. Write bursts are 256 beats (ID 2)
                                 at a handle's start.
``w_o``                          Full strobes. Beats of one burst are
                                 consecutive, bursts follow address order.
``idle_o``                       High when no unit, burst, write job,
                                 write response or descriptor is pending.
================================ =========================================

The allocator must send a stripe's units in order within its stream, with
every unit of a quarter before that quarter's final member, and
``par_desc_i`` after the stripe's final members. At most one slot may be
held at a time (the unit asserts this).

Errors
------

A read burst with any error beat, or a write response with an error, pushes
one ``ERR_AXI`` entry with source ``ERR_SRC_PARITY``. The work goes on with
whatever data came back, so the slot's parity is wrong, and the descriptor is
still sent so that nothing waits forever. The log entry is the only sign
that the stripe's parity cannot be trusted.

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
Stream queues                       2 x 8 x 29 bits  flops
Burst contexts                      7 x 34 bits      flops
=================================== ================ =======================

The slot storage is 80 KiB in every build. Per quarter the unit keeps a zero
mark, a pad-final mark, a count of queued data units and a count of units in
flight. No flop array exceeds 1 Kbit.

Rates and measured latency
--------------------------

The XOR datapath takes 16 bytes a cycle. A stripe's parity program latency
is counted from the cycle in which the last data unit is accepted on the XOR
port to the cycle in which the scheduler accepts the descriptor. The unit
test ``parity_latency`` measures it with a buffer of 64-cycle read latency
and 64-cycle write-response latency and no backpressure.

=============================================== ============ ============
Case                                            Measured     Target
=============================================== ============ ============
Final page of four units arriving together,     1,171        1,200
other stream's members in flight
16 KiB write closing a stripe, buffer idle      1,158        1,200
Flush after one page (pad pages fill the        1,439        1,200
stripe)
=============================================== ============ ============

The flush case misses the target. After one data page, all four quarters are
written through by read-back, and the last read-back can start only after
the last data unit has been XORed in, so the flush takes about one read
latency, 1,024 read beats, 256 write beats and one write-response latency.
The 1,200-cycle figure also assumes that no other final page is ahead of the
stripe's own. Final pages of the two streams share the 16-byte datapath, so
a final page queued behind the other stream's can wait up to 1,024 more
cycles.

Reset
-----

Reset clears every queue, count and mark, frees every slot and drops the
work in flight. Slot contents are not trusted after reset and need no
clearing, because every quarter of a new stripe starts with a first member.
The pad handle is written again when ``cfg_i.enable`` is seen high after
reset.
