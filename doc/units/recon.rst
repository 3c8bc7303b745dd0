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

============================================ ======================================
Port group                                   Connects to
============================================ ======================================
``req_*`` (``recon_req_t``)                  scheduler reconstruction requests
``cpl_*`` (``rd_cpl_t``)                     completions, routed by source
``rd_*`` (``rd_req_t``),                     scheduler address reads, source
``rd_cpl_*`` (``rd_cpl_t``)                  ``RSRC_RECON``
``qtr_req_*``, ``qtr_ret_*`` (``quarter_t``) parity unit quarter lending
``rx_*`` (``recon_xor_t``),                  parity unit XOR of a handle into a
``rx_done_*`` (``recon_xor_done_t``)         quarter and write-out
``slot_stripe_i[NumSlots]``                  allocator: stripe of each slot
``stripe_pad_o[2]``                          allocator: stripe pad per stream
``die_failed_mask_i``                        scheduler
``dram_ar_*``, ``dram_r_*``                  DRAM read port ``DRAM_PORT_RECON``
``idle_o``, ``evt_recon_o``                  status and event counter
``err_*``                                    error log
============================================ ======================================

Operation
---------

Up to four reconstructions run at once, one per lent quarter. For each
request the unit:

#. Borrows a quarter from the parity unit. The request waits while none is
   lent, which happens while a stream waits for a slot, so a stream waits
   for at most the reconstructions already running.
#. Reads the superblock record of ``addr.block`` (eight beats at
   ``RECORD_BASE + block * 128``) for the member mask, rotation and flags.
#. Finds the stripe: the group of ``addr.die`` (groups are ``W``
   consecutive dies, found by comparing against the build's constant group
   bases) and its members in the record's member mask.
#. Checks whether the stripe still owns a parity slot
   (``slot_stripe_i``). If it does and the slot is not held, the stripe's
   parity is not on NAND yet: the unit raises ``stripe_pad_o`` of that
   stream and waits until the slot is released or held. This keeps a member
   read from finding an erased page.
#. Issues the member reads together: one address read of sector
   ``addr.sector`` of page ``addr.page`` on every other member, each into its
   own reconstruction handle ``RECON_HANDLE + context * 32 + position``. If
   the stripe's slot is held, the parity member is not read, and its
   sector is taken from the slot's parity handle
   ``PARITY_HANDLE + slot * 4 + sector`` instead. Address reads wait in the
   scheduler for any pending program of their page.
#. As each member read completes ok, sends an XOR of its handle into the
   quarter to the parity unit (the first with ``first`` set, the last with
   ``last`` set and ``dest_handle`` = the requester's handle). The parity
   unit writes the quarter to ``dest_handle`` after the last XOR and
   answers on ``rx_done``.
#. Returns the quarter and sends the completion.

The result is uncorrectable, and error 7 is logged with the sector's
address, when any of these holds: another member die is failed, a member
read is uncorrectable, the record's unprotected flag is set, the stripe has
fewer than two members, or the parity unit reports a buffer error. A second
erasure never yields data.

Completions
-----------

A completion carries the request's source and context. ``status`` is
``RD_OK`` when the sector was rebuilt into the requester's handle and
``RD_UNCORR`` otherwise, and ``uncorr_mask`` is the one-hot sector of the
request. Completions leave in the order the reconstructions finish.
