Reconstruction unit
===================

The reconstruction unit (``mdn_recon``) rebuilds one 4 KiB sector from the
surviving members of its stripe. The scheduler sends it every sector that a
host read, a GC source read or a rebuild read could not get from NAND, and a
read of a failed die without a NAND read. It returns the sector in the
requester's handle, or answers uncorrectable. It never returns wrong data.

================== ===========================================================
Module             Job
================== ===========================================================
``mdn_recon``      Request intake, record reads, contexts and completions
``mdn_recon_ctx``  One reconstruction: member list, member reads and XORs
================== ===========================================================

Ports
-----

===================== ====== ======================== ==================================
Port                  Dir    Type                     Connects to
===================== ====== ======================== ==================================
``clk_i``             in     ``logic``                clock
``rst_ni``            in     ``logic``                reset, active low
``cfg_i``             in     ``cfg_t``                registers (``record_base``,
                                                      ``recon_handle_base``,
                                                      ``parity_handle_base``)
``req_valid_i``       in     ``logic``                scheduler reconstruction requests
``req_ready_o``       out    ``logic``
``req_i``             in     ``recon_req_t``
``cpl_valid_o``       out    ``logic``                completions, routed by ``src``
``cpl_ready_i``       in     ``logic``
``cpl_o``             out    ``rd_cpl_t``
``rd_valid_o``        out    ``logic``                scheduler address reads
``rd_ready_i``        in     ``logic``
``rd_o``              out    ``rd_req_t``
``rd_cpl_valid_i``    in     ``logic``                address read completions of source
``rd_cpl_ready_o``    out    ``logic``                ``RSRC_RECON``
``rd_cpl_i``          in     ``rd_cpl_t``
``qtr_req_valid_o``   out    ``logic``                parity unit quarter lending
``qtr_req_ready_i``   in     ``logic``
``qtr_i``             in     ``quarter_t``
``qtr_ret_valid_o``   out    ``logic``                parity unit quarter return
``qtr_ret_o``         out    ``quarter_t``
``rx_valid_o``        out    ``logic``                parity unit XOR of a handle into a
``rx_ready_i``        in     ``logic``                quarter
``rx_o``              out    ``recon_xor_t``
``rx_done_valid_i``   in     ``logic``                parity unit write-out of a quarter
``rx_done_ready_o``   out    ``logic``
``rx_done_i``         in     ``recon_xor_done_t``
``slot_stripe_i``     in     ``slot_stripe_t``        allocator, stripe of each slot
                             ``[NumSlots]``
``stripe_pad_o``      out    ``logic [1:0]``          allocator, stripe pad pulse per
                                                      stream (bit 0 host, bit 1 GC)
``die_failed_mask_i`` in     ``logic [NumDies-1:0]``  scheduler
``rec_write_busy_i``  in     ``logic``                metadata unit, record writes not
                                                      yet answered
``dram_ar_valid_o``   out    ``logic``                DRAM read port ``DRAM_PORT_RECON``
``dram_ar_ready_i``   in     ``logic``
``dram_ar_o``         out    ``axi_req_t``
``dram_r_valid_i``    in     ``logic``
``dram_r_ready_o``    out    ``logic``
``dram_r_i``          in     ``axi_r_t``
``idle_o``            out    ``logic``                status
``evt_recon_o``       out    ``logic``                event counter, one pulse per
                                                      completion
``err_valid_o``       out    ``logic``                error log
``err_ready_i``       in     ``logic``
``err_o``             out    ``err_entry_t``
===================== ====== ======================== ==================================

Every valid output comes from a register. ``req_ready_o``, ``rd_cpl_ready_o``,
``rx_done_ready_o`` and ``dram_r_ready_o`` are low in reset and in the first
cycle after it. The last three are high at every other time, so the unit
takes every address read completion, write-out answer and record beat as it
comes.

Operation
---------

Up to four reconstructions run at once, one per lent quarter, each in its
own context. Requests enter through a one-entry register, so the port takes
at most one request every second cycle. For each request the unit:

#. Borrows a quarter from the parity unit. ``qtr_req_valid_o`` is raised
   while a request waits and a context is free, and the quarter named on
   ``qtr_i`` in the handshake cycle goes to the lowest free context. The
   request waits while none is lent. The parity unit lends no quarter while
   a stream waits for a slot, except in a read turn, which a stream opens
   by taking a slot while a request waits (see the parity unit guide, Slots
   and quarters).
#. Finds the stripe. The group of ``addr.die`` is found by comparing the
   die against the build's constant group bases, and the group position of
   the die is ``die - group_base``.
#. Checks whether the stripe ``{sb = block, row = page, group_base}`` still
   owns a parity slot (``slot_stripe_i``, whatever its stream), one cycle
   after the start because the compare is registered. If the matching slot
   shows ``unprotected``, the unit answers uncorrectable at once. If a slot
   matches and is not held, the stripe's parity is not on NAND yet. The
   context pulses ``stripe_pad_o`` of that slot's stream for one cycle, once,
   and waits until no slot matches or the matching slot is held. The
   unprotected check goes on during the wait. This keeps a member read from
   finding an erased page.
#. Reads the superblock record of ``addr.block`` (eight beats at
   ``RECORD_BASE + block * 128``, AXI ID = context number) for the member
   bits of the group, the rotation and the list of unprotected stripes
   (``unprot_count`` and ``unprot_list``). Each list entry is compared with
   the row (``addr.page``) and the group of the request in the beat that
   holds it. A burst with
   any error beat is logged and read again, without limit. The read is sent
   only after the slot wait has ended, and never while ``rec_write_busy_i``
   is high, so that it cannot overtake the write of the record at the
   superblock's open or of a retired bit. The allocator releases an
   unprotected stripe's slot only after the record that lists it is in DRAM,
   so the record read then sees the entry.
#. Checks the second-erasure conditions listed below that need no read. If
   one holds, the unit answers uncorrectable without any member read or XOR.
#. Walks the group positions one per cycle, starting at the rotation ``r``
   (at position 0 if ``r`` is past the group's last position) and wrapping.
   The first member met is the parity member. The walk issues one address
   read per other member (sector ``addr.sector`` of page ``addr.page``, into
   its own handle ``RECON_HANDLE + context * 32 + position``) without
   waiting for earlier reads. If the stripe's slot is held, the parity
   member is not read, and its sector is taken from the slot's parity
   handle ``PARITY_HANDLE + slot * 4 + sector`` instead. Address reads wait
   in the scheduler for any pending program of their page.
#. As each member read completes ok, sends an XOR of its handle into the
   quarter to the parity unit, in completion order. The first XOR has
   ``first`` set. The last has ``last`` set and ``dest_handle`` = the
   requester's handle, and it is sent only once the walk has counted every
   source. The parity unit writes the quarter to ``dest_handle`` after the
   last XOR and answers on ``rx_done``.
#. Returns the quarter on ``qtr_ret_o`` and sends the completion in the same
   cycle, one context per cycle.

The four contexts share the DRAM, address read, XOR and completion ports
through round-robin arbiters, one grant per port per cycle. A member
position of the walk that needs a read waits for its grant, and a position
that needs none takes one cycle.

Second erasure
--------------

The result is uncorrectable, and error 7 is logged with the sector's
address, when any of these holds:

* the stripe's slot shows ``unprotected`` during the slot wait,
* the record lists the stripe, that is, an entry below ``unprot_count``
  holds the request's row and group, or ``unprot_count`` is above the 23
  entries of the list, and no held slot matched the stripe at the end of the
  slot wait,
* ``addr.die`` is not in the record's member mask,
* no other die of the group is a member,
* another member die is set in ``die_failed_mask_i`` when the record has
  arrived,
* a member read completes with any status other than ``RD_OK``,
* the held slot that stands for the parity page stops matching the stripe
  before the write-out is answered, because a freed slot can be reused,
* ``rx_done`` reports an error.

The first five are decided before any member read. For the others, the
context stops its walk, lets the reads already issued complete, because their
handles are written by the channel, and sends no further member XOR. If an
XOR of the chain has already gone to the parity unit, the context closes
the chain with one XOR of its scratch handle (the handle of its own
position, which no read uses) into itself, with ``last`` set and
``dest_handle`` = the scratch handle. The requester's handle is then never
written, and the quarter is returned only after its chain has been
answered. A second erasure never yields data.

A held slot stands for the parity page even where the record lists the
stripe, because every held stripe is listed for the time after a reset.
This relies on a held slot holding a complete sum. The allocator never holds
the slot of a stripe whose buffer transfer was given up, and frees it
instead when its parity program fails (see the allocator unit guide,
Failures), so such a stripe is decided by its slot's ``unprotected`` flag
while the slot is taken and by the list once it is freed. Host reads, GC
relocation and the rebuild all reach this unit, so the rule holds for each.

Completions
-----------

A completion carries the request's source and context, ``fwd_handle`` = 0
and ``fwd_gc`` = 0. ``status`` is ``RD_OK`` when the sector was rebuilt
into the requester's handle and ``RD_UNCORR`` otherwise. In both cases
``uncorr_mask`` is the one-hot sector of the request, because the GC unit
keeps several sectors of one page waiting and tells them apart by it. Completions leave in the order the reconstructions finish, and
contexts that finish in the same cycle take turns.

Interface rules
---------------

============================ ==============================================
Signal                       Rule
============================ ==============================================
``rd_o``                     ``src`` = ``RSRC_RECON``, ``ctx`` =
                             ``{context, position}`` in bits [6:0],
                             ``sector_mask`` one-hot, every ``handle`` entry
                             the member's handle. A completion must carry
                             the same ``ctx``.
``rx_o``                     XORs of one quarter are sent in order on one
                             port. The parity unit must XOR them in that
                             order and answer ``rx_done`` only after the
                             XOR marked ``last`` and the write-out.
``qtr_ret_o``                Sent only after the quarter's chain has been
                             answered on ``rx_done``, or when the quarter
                             had no XOR.
``stripe_pad_o``             One-cycle pulse per waiting context. It can
                             follow a slot's release by two cycles, because
                             the slots are compared through a register.
``dram_ar_o``                ``len`` = 7, ID 0 to 3. Beats of one burst
                             must not interleave with another burst's.
============================ ==============================================

Errors
------

The unit holds one error entry. An uncorrectable completion waits until the
entry is free, so error 7 is never dropped. An AXI error of a record read
(code 4) that finds the entry full is dropped and flagged in bit 30 of the
next entry.

===== =========== ========================================================
Code  Bits        Error entry ``info``
===== =========== ========================================================
7     29:0        ``{die, block, page}`` of the request
4     7:4, 1:0    AXI ID of the failed burst and the response of its first
                  failing beat
any   30          1 when an earlier AXI error entry was dropped
===== =========== ========================================================

Storage
-------

The unit holds flops only, about 560 bits of shared port registers and
about 360 bits per context (request, quarter, member and ready masks of up
to 32 positions, the record's list matches and count, counters and slot
compares).

Reset
-----

Reset clears every context, register and arbiter. Work in flight is lost,
and the scheduler, parity unit and DRAM must be reset with the unit so that
no answer to an earlier request arrives afterwards.

Verification
------------

The unit testbench (``dv/tests/recon``) models the scheduler's address
reads from a store of stripes (data pages and parity computed as their
XOR) with random latency, random completion order and uncorrectable
sectors, the parity unit's quarter lending (with periods in which a stream
waits) and XOR port against a bench quarter and buffer, with backpressure
and injected write-out errors, DRAM records with error beats, the slots
(open stripes released, held or given up after the pad pulse, held slots,
decoy slots of other stripes) and failed dies. A given-up stripe shows
``unprotected`` in its slot, and its record lists it only at the release,
in some cases one or two cycles after the slot shows the flag. Every request
of that stripe must then be answered uncorrectable, while requests of the
other stripes of its superblock go on and are rebuilt. A held slot can match
a listed stripe, whose requests are then rebuilt from the slot. One
superblock in eight lists up to 23 stripes, with random entries past the count and a
random ``RecFlagUnprotected`` bit, and half of its requests aim at a listed
stripe or at the next row or group. One in sixteen has a count past the
list, so that every stripe of it is unprotected. Its reference model predicts
every result from the stored stripes and checks the data, the status, the
mask and the error log. It also fails a read of a non-member, of a failed
member, of an open stripe's parity page or of a held slot's parity page,
an XOR of a handle whose read has not completed, and a quarter returned
with its chain open.

=================================== =========================================
Test                                What it runs
=================================== =========================================
``recon_random``                    plain, fault and failed-die phases, 810
                                    requests, every second-erasure case
``recon_random_start``              the same from a random start state
``recon_reset``                     reset in mid-traffic, a request offered in
                                    the first cycle after it
``recon_error_log``                 record reads failing while the error log
                                    is held, and bursts whose only failing
                                    beat is in the middle, whose entries must
                                    carry that beat's response
``recon_proof``, ``recon_wide``     the random run in the proof and wide
                                    builds
``recon_measure``                   latency and rate with fixed latencies
=================================== =========================================

``recon_measure`` uses a 500-cycle address read, a 100-cycle record read,
an XOR port that takes one XOR every 256 cycles (the 16-byte datapath on
4 KiB) and a 64-cycle write-out, in the default build (15 XORs per
reconstruction). The rate is bound by the XOR port.

=================================================== ==============
Figure                                              Measured
=================================================== ==============
Cycles from request to completion, one at a time    4,275
Cycles per reconstruction, 16 requests outstanding  3,846
=================================================== ==============

The drop of an AXI error entry behind a busy log was not reached in these
runs.
