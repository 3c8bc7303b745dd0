Map cache ordering protocol
===========================

mdn_mapc takes lookups, updates and conditional updates from one arbiter and
answers each of them as if it had been applied at the moment it was accepted.
The L2P line of a request can be in a cache way, in the write-back buffer, in
DRAM or on its way between them, and the rules below keep every request in
acceptance order while the line moves. Two Murphi models check the rules with
rumur before the RTL is written. The message model (``model/l2p_msg.m``)
covers mdn_front, mdn_alloc, GC relocation and mdn_mapc at the level of
messages. The pipeline model (``model/mapc_pipe.m``) follows the map cache
pipeline cycle by cycle with its tag, MSHR, replay and write-back tables.

Design rules
------------

You must build mdn_mapc to the rules in this table. The first column is the
name of the model constant that switches the rule off, so every rule can be
shown to matter (see `Running the models`_). The rules are listed with the
most damaging failure first.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Rule
     - Design rule
     - Failure without it
   * - ``RULE_MSHR_BEFORE_HIT``
     - The MSHR compare takes priority over the tag compare. A request whose
       line has an active MSHR is appended to its replay list even when the
       line is already installed and its replay list is still running.
     - A newer request hits the freshly filled line and overtakes the
       replayed requests (test T1).
   * - ``RULE_REPLAY_WAY_LOCK``
     - A way whose line has an active MSHR is never chosen as a victim. If no
       way of the set may be chosen, the fill waits.
     - A second fill evicts a line whose replay list has not run, and the
       replayed requests no longer find their line (test T2).
   * - ``RULE_TAG_FORWARD``
     - The tag stage sees the tag and write-back address writes made by the
       data stage in the same cycle (victim choice, hit detection and the
       write-back compare all use the forwarded values).
     - Back-to-back fills in one set pick the same way, because the second
       fill chose its victim from tags that the first fill was overwriting
       (test T3).
   * - ``RULE_MSHR_FREE_LATE``
     - An MSHR frees only at the end of a cycle in which its replay list is
       empty after that cycle's pops and appends.
     - A request appended in the cycle that pops the last replay entry is
       lost with the MSHR and never answered (test T4).
   * - ``RULE_ISSUE_RESERVE``
     - The input stalls when the free MSHRs, or the free replay queue slots,
       are not more than the requests held in the tag stage.
     - Three back-to-back misses to three lines take two MSHRs that each
       looked free at issue (test T5).
   * - ``RULE_WB_STALL``
     - The input and fills also stall when the free write-back entries are
       not more than the operations in the tag and data stages. The stated
       stalls (MSHRs or replay queue full) do not cover this.
     - Two dirty evictions reach the data stage with one free write-back
       entry (test T6).
   * - ``RULE_WB_MERGE``
     - The write-back buffer holds at most one entry per line. A dirty victim
       or a clean-command copy whose line already has an entry overwrites the
       entry's data and sets its again flag. The entry sends one more write
       after the response of the write in flight, and frees on the response
       of its last write.
     - Two entries for one line carry different data, the write-back compare
       cannot tell which is newer, and AXI may land the older write last
       (test T7).
   * - ``RULE_WB_PIN``
     - A write response does not free an entry that a request in the tag
       stage has matched. The entry stays until that request has reinstalled
       the line (or been served from the entry) in the data stage.
     - The entry frees between the compare and the reinstall, and the data
       stage reads a free or reused entry (test T8).
   * - ``RULE_READ_ERROR_RETRY``
     - A DRAM read that returns an error response is issued again by its
       MSHR. The requests on the replay list stay queued and the error is
       logged. The response data is never used.
     - See `A stated rule that does not hold`_ (test T9).
   * - ``RULE_WRITE_ERROR_RETRY``
     - A write-back that returns an error response keeps its entry, which
       stays the owner of the line, and the write is issued again. The error
       is logged.
     - The entry frees on the error response and the newest copy of the line
       is gone (test T10).
   * - ``RULE_RETIRE_IN_ORDER``
     - mdn_mapc sends window retire notices (``win_retire_valid_i`` and
       ``win_retire_idx_i`` of mdn_front) in acceptance order, and mdn_front
       applies them in that order. A notice may lag acceptance by any number
       of cycles.
     - The younger of two writes to one LBA retires first, and a read that
       hits the older write is answered with a stale handle (test T11).
   * - ``RULE_WRITE_WAITS_TRIM``
     - mdn_front holds a write that hits an older trim in the window until the
       trim retires, as it holds a trim that hits any older entry. Writes
       still leave for mdn_alloc in host order.
     - The write's update reaches mdn_mapc first and the older trim then
       unmaps the LBA (test T12).

When every way of the set is locked by a running replay, a miss that hits the
write-back buffer cannot reinstall its line. It is then served inside the
entry, and an update sets the entry's again flag so that it is written again.

A stated rule that does not hold
--------------------------------

The rule that AXI error responses are reported to the requester does not hold
for updates, and no cheap change to the error path saves it. The message model
finds this trace (test T9):

#. The host writes LBA 0, and the write enters the window.
#. mdn_alloc sends the update, mdn_mapc accepts it and allocates an MSHR for
   line 0, and the window entry retires.
#. The DRAM read of line 0 returns an error response. mdn_mapc reports the
   error to every request on the replay list and frees the MSHR.
#. At rest LBA 0 still holds its entry from before the write, so every later
   read returns old data although the host write had left the window and
   been accepted.

An update has been accepted, and the front has retired it, before its line is
read, so an error reported at that point loses a host write that the rest of
the design already treats as mapped. The proposed fix is the rule
``RULE_READ_ERROR_RETRY``. An error response is logged, the read is issued
again, and the replay list waits. Note that a DRAM that keeps failing then
stalls the map cache. The models allow one error response in a run and do not
cover a retry limit. If you need one, you must report the failure to firmware
through the error log and hold the replay list, and never answer the queued
updates.

Decisions
---------

These points were open in the plan and were fixed to build the models.

* A request takes effect at acceptance. The reference answer of every request
  (the old entry, and the applied flag of a conditional update) is computed
  when it is accepted and compared with the answer that mdn_mapc gives.
* A host read that misses the window may return a write accepted after the
  read, because its lookup and that write's update can reach the arbiter in
  either order. It never returns an entry older than the last write or trim
  accepted before it.
* GC relocation and its conditional update rely on the erase fence, so that
  an address is never reused while a GC lookup result is in use. The models
  hand out every address at most once.
* A fill waits for both beats of its DRAM read before it takes the pipeline.
* A clean command copies each dirty line into a write-back entry and leaves
  the line in its way, now clean. It does not stall other requests.
* Every applied update sends its pair (old, new) when the line is modified,
  so the valid counts follow the applied map at all times.

Model checks
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Meaning
   * - Ownership
     - At most one way and at most one write-back entry hold a line. The
       owner copy (a way, else the write-back entry, else DRAM) holds every
       applied update. A line being read from DRAM is neither in a way nor in
       the write-back buffer. A clean way equals DRAM or its write-back entry.
   * - Data
     - Every answer equals the acceptance-order reference. A read answered
       from the window gets the youngest write or trim of its LBA. A read that
       misses the window finds every update of its LBA already accepted.
   * - Order and GC race
     - At rest every LBA holds its last host write or trim, which includes a
       host write that raced a relocation of the same LBA.
   * - Valid counts
     - The sum of applied (old, new) pairs matches the number of LBAs mapped
       to each address.
   * - Deadlock
     - No state without an enabled rule, and from every state the model can
       drain to rest (a liveness property). The pipeline model also checks
       that every request has been answered at rest.
   * - Unexpected messages
     - A replay that finds its line gone, a reinstall from a free entry, an
       MSHR, replay queue or write-back overflow, and a retire notice for no
       window entry are errors.

Both models use one set of two ways, three lines of two LBAs each, two MSHRs,
two write-back entries and a replay queue of three. The message model has a
window of two entries. Each model run limits the host commands so that it ends
within five minutes.

Directed tests
--------------

Each counterexample becomes a directed test of the mapc testbench. Lines A, B
and C map to the same set, and each test starts from an empty cache. Unless
stated, DRAM answers in issue order.

.. list-table::
   :header-rows: 1
   :widths: 6 64 30

   * - Test
     - Stimulus
     - Expected outcome
   * - T1
     - Send update A0 := X. When its line has been filled, send lookup A0 in
       the cycle after the fill installs the line, with update A0 := Y
       queued behind it.
     - The lookup returns X, the second update returns old entry X.
   * - T2
     - Miss on A and on B, and return both DRAM reads in consecutive cycles
       while requests wait on the replay list of A.
     - Both lines stay installed until their lists have run. Every request
       gets its reference answer.
   * - T3
     - Lookup A, then update B, return the read of A and one cycle later the
       read of B.
     - The two fills take different ways. The replay of A hits.
   * - T4
     - Update B. After its fill, send lookup B so that it reaches the tag
       stage in the cycle that pops the last replay entry of B.
     - The lookup is answered with the updated entry and the MSHR frees after
       it.
   * - T5
     - Send lookups to A, B and C in three consecutive cycles with DRAM held.
     - The third lookup stalls at the input until an MSHR frees. No MSHR is
       shared by two lines.
   * - T6
     - Dirty A and B, hold every write response, then miss on C and on A
       again so that two dirty victims are chosen back to back.
     - The input stalls until a write-back entry frees. No entry is
       overwritten.
   * - T7
     - Update B, clean while its write-back is held, update B again, then
       miss on A and C so that B is evicted dirty.
     - One write-back entry for B, with a second write after the first
       response. DRAM ends with the second update.
   * - T8
     - Evict A dirty, send lookup A, and return the write response of A in
       the cycle its lookup is in the tag stage.
     - The lookup is served from the entry and returns the newest data. The
       entry frees after the reinstall.
   * - T9
     - Update A0 := X, return the DRAM read of A with an error response,
       then return it without error. Then look up A0.
     - The error is logged, the read is issued again, the update is applied
       and the lookup returns X.
   * - T10
     - Update A0 := X, evict A, return an error response for its write, then
       a good one. Then look up A0.
     - The error is logged, the write is issued again and the lookup returns
       X.
   * - T11
     - At the top level, write LBA 1 twice with the retire notices delayed.
       Read LBA 1 while one notice is outstanding.
     - The read gets the handle of the second write.
   * - T12
     - At the top level, trim LBA 1, then write LBA 1, with the map port of
       mdn_front held so that the write's update could arrive first.
     - The write waits in the window until the trim retires. LBA 1 ends at
       the write's address.

Cases T1 to T10 are directed cases of the map cache's unit test
(``mapc_directed``). The front end's unit test (``front_random``) checks the
rules behind T11 and T12 on every read and write under random traffic with
delayed retire notices: a read that hits the window gets the youngest
write's handle, and a write never passes an older trim of its LBA. No
directed case forces T11 or T12 at the top level.

Running the models
------------------

``make model`` runs ``model/run.sh``. The script needs rumur and a C compiler
and installs nothing. It compiles each model with ``cc -O2 -mcx16``, runs every
stimulus profile of a model within five minutes in all, and then runs each
design rule switched off and expects its counterexample. It prints the states
explored and the verdict per model and exits non-zero on any error, time-out
or missing counterexample. Build files go to ``build/model``.

.. list-table::
   :header-rows: 1
   :widths: 18 52 15 15

   * - Run
     - Host commands
     - States
     - Seconds
   * - msg order
     - two writes, one trim and two reads on LBAs 0 and 1
     - 93,581
     - 3
   * - msg gc
     - two writes, one trim, one read and one relocation on LBAs 0 and 1
     - 392,780
     - 14
   * - msg evict
     - one write, four reads and a clean on LBAs 0, 2 and 4
     - 535,551
     - 25
   * - msg clean
     - two writes, two reads and a clean on LBAs 0, 2 and 4
     - 945,936
     - 54
   * - msg errors
     - one write and three reads on LBAs 0, 2 and 4, one read and one write
       error response
     - 161,410
     - 14
   * - pipe
     - four lookups or updates on LBAs 0, 1, 2 and 4
     - 757,743
     - 114

The times were taken with the checkers held to two cores. The message model
took 167 s in all and the pipeline model 120 s, against the five-minute
limit of each. The whole script, with the counterexample runs, took about
seven and a half minutes.

What the models leave out
-------------------------

The message model leaves out:

* mdn_alloc pages, program descriptors and the pending-program records (an
  update leaves mdn_alloc at any time after its write, in host order);
* buffer handles and their release, so a read answered from the window is
  checked for its value only;
* flush, rebuild, lost entries and the per-superblock valid-count buffer;
* more than one relocation, one trim, and more than one AXI error response of
  each kind in a run, and retry limits;
* runs that combine GC with evictions, or errors with the clean command
  (each profile leaves the others' stimulus out to stay within five
  minutes);
* the pending-program check, which delays a write-back but changes no
  order rule above (map cache unit guide, Pending programs).

The pipeline model leaves out:

* conditional updates and trims, which take the same path as updates;
* the clean command and AXI error responses;
* the two data beats of a fill, the arbiter and response backpressure;
* the pseudo-LRU state, because any unlocked way may be chosen as a victim,
  which covers every pseudo-LRU choice;
* data array timing inside the data stage, whose read-modify-write is taken
  as one cycle.
