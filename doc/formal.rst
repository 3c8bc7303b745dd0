Formal proofs
=============

The proofs run SymbiYosys on the proof build (2 channels of 2 dies, group
width 4, 8 superblocks of 8 pages, 64 cache lines, and 8 lines for the map
cache proof) with 32 LBAs. The whole
block is far too large for a solver at that size, because the map cache
alone holds 16 Kbit of line data and a stripe's XOR reads take thousands of
cycles. Each property is therefore proved on the unit that owns it, inside a
harness in ``formal/`` that models the unit's neighbours. Where a neighbour
has a rule, the harness assumes it, and this guide lists each assumption.
Every proved property also runs as a concurrent assertion in the top-level
tests, where it checks the same rule at full size.

Running the proofs
------------------

.. code-block:: sh

   make formal                                # the proofs of the results table that CI runs
   make formal FORMAL_PROOFS="mapc/mapc"      # one proof by its folder and file
   bash formal/meta/planted.sh                # the valid-count proof against a planted fault

``make formal`` prints one line per proof with its status, run time and
processor time, and exits with 1 unless every proof ends as PASS. A
counterexample, an undecided induction, a time-out or a missing tool is a
failure. The logs and traces are written to ``build/formal/NAME``. The limit
is 15 minutes per proof. CI (``.ci/run``) runs ``make formal`` as a separate
step after the tests. The proofs ``mapc_cover``, ``parity_entry``,
``sched_bound``, ``pools_cover``, ``dispatch_cover``, ``priority_cover``
and ``desc_cover`` stay out of it and run only when you name them.

Harness rules
-------------

Every harness follows the same rules.

- Reset is asserted in the first cycle and never again.
- Inputs from the neighbours are chosen freely by the solver in every cycle.
  A requester loads a new request only when the last one has been taken, so
  valid and payload are held as the handshake requires.
- A tracked value (an LBA, a superblock, a page address) is chosen once by
  the solver and held, so a proof for that value holds for every value.
- The RAM wrappers ``mdn_ram_sp`` and ``mdn_ram_2p`` are used as they are.
  The macros behind them are replaced by the models in ``formal/lib``, whose
  contents start unconstrained, as after power-up. The scheduler part
  harnesses replace the wrappers themselves by models with a free read word
  (see Scheduler core harnesses).
- ``SYNTHESIS`` is defined, so the RTL's own assertion macros are left out.
  The properties are immediate assertions over registered harness state.
- A harness reads internal signals of the unit by hierarchical name only
  for its supporting invariants and the harness state that they use, to
  decide that the valid-count pipeline has settled, and to send a pass to
  the map cache's entry-update stage only while its answer queues have room.
  The scheduler part harnesses also state their properties over the core's
  die flags and pipeline registers, and read the state stage's choice of
  queue (``pick_parity``, ``pick_other``, ``choose_prog``) to tell a parity
  dispatch from another program, because the output kinds do not.

Results
-------

The run times are processor seconds (user and system, the solvers
included) of one run of ``make formal`` on the shared eight-core machine at a
load average of 46 to 61, as ``formal/run.sh`` prints them. The whole run
took 124 s of processor time, against 88 s for the six proofs that it ran
before the replay proof and its cover were added (measured in the same way
at a load average below 15). With ``sched_issue_ext`` added, a later run of
its nine proofs took 131 s, of which ``sched_issue_ext`` took 21 s. The
scheduler part proofs and the parity release proof were added after that. A run of all 14 proofs at a load average
near 7 took 277 s of processor time (204 s of wall time), 186 s of it for
the six new ones, and their rows give the times of that run. The three pool
count proofs take most of it. The cover runs outside ``make formal``
were run once each. The machine is shared, so take the times as a guide
only.

===================== ============================ ========================== ============ ============
Proof                 Unit                         Method                     Result       Processor
                                                                                           time
===================== ============================ ========================== ============ ============
``meta``              ``mdn_meta_vc_buf`` and      k-induction, depth 1,      proved       15 s
                      ``mdn_meta_table`` (with     bitwuzla
                      ``mdn_meta_image``)
``alloc_issue``       ``mdn_alloc_issue``          k-induction, depth 2,      proved       8 s
                                                   bitwuzla
``gc_erase``          ``mdn_gc_scan`` and          k-induction, depth 4,      proved       24 s
                      ``mdn_gc_erase``             bitwuzla
``map_race``          ``mdn_mapc_out``             k-induction, depth 2,      proved       6 s
                                                   bitwuzla
``mapc``              ``mdn_map_arb`` and          BMC, ABC ``bmc3``          bounded at   40 s
                      ``mdn_mapc`` (8 lines,                                  18 cycles
                      2 MSHRs)
``replay``            ``mdn_mapc_mshr`` and        BMC, ABC ``bmc3``          bounded at   22 s
                      ``mdn_mapc_replay``                                     16 cycles
                      (2 MSHRs)
``replay_cover``      as ``replay``                cover, bitwuzla            replayed     1 s
                                                                              record at
                                                                              step 10
``parity_entry``      ``mdn_parity``               k-induction, depth 2,      undecided,   over 1,200 s,
                                                   yices                      not proved   not in
                                                                                           ``make
                                                                                           formal``
``sched_issue``       ``mdn_sched_issue`` and      k-induction, depth 18,     proved       9 s
                      ``mdn_sched_pick``           bitwuzla
``sched_dispatch``    ``mdn_sched_core``, RAMs     k-induction, depth 3,      proved       10 s
                      with free read data          bitwuzla
``sched_priority``    as ``sched_dispatch``        k-induction, depth 3,      proved       10 s
                                                   bitwuzla
``sched_pool_prog``   ``mdn_sched_pools``          k-induction, depth 1,      proved       41 s
                                                   bitwuzla
``sched_pool_erase``  as ``sched_pool_prog``       k-induction, depth 1,      proved       68 s
                                                   bitwuzla
``sched_pool_addr``   as ``sched_pool_prog``       k-induction, depth 1,      proved       54 s
                                                   bitwuzla
``pools_cover``       as ``sched_pool_prog``,      cover, bitwuzla, 8         3 of 3, the  10 s,
                      all three counts             cycles                     last at      not in
                                                                              step 5       ``make
                                                                                           formal``
``priority_cover``    as ``sched_priority``        cover, bitwuzla, 14        4 of 4, the  39 s,
                                                   cycles                     last at      not in
                                                                              step 12      ``make
                                                                                           formal``
``dispatch_cover``    as ``sched_dispatch``        cover, bitwuzla, 10        4 of 4 at    14 s,
                                                   cycles                     step 7       not in
                                                                                           ``make
                                                                                           formal``
``parity_desc``       ``mdn_parity_desc``          k-induction, depth 4,      proved       3 s
                                                   bitwuzla
``desc_cover``        as ``parity_desc``           cover, bitwuzla            program at   5 s,
                                                                              step 7       not in
                                                                                           ``make
                                                                                           formal``
``mapc_cover``        as ``mapc``                  cover, bitwuzla            first answer not in
                                                                              at step 15   ``make
                                                                                           formal``
``sched_issue_ext``   as ``sched_issue``           k-induction, depth 28,     proved       16 s
                                                   bitwuzla
``sched_bound``       ``mdn_sched``                BMC and PDR                not reached  not in
                                                                                           ``make
                                                                                           formal``
===================== ============================ ========================== ============ ============

L2P, P2L and valid counts
-------------------------

The rule that L2P and P2L agree and that each superblock's valid count
equals the number of LBAs mapped into it is split along the path that an
update takes. The allocator's issue stage builds the map update and the
P2L beat of every unit from the same page. The map cache applies the updates
of one LBA in order and sends one valid-count change per applied update that
changes the entry. The metadata unit turns the changes into counts. If each
of the three steps holds, the count of a superblock is the running sum of
the changes into and out of it, which is the number of LBAs whose entry
points into it.

Page issue (``alloc_issue``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For a tracked page address, the proof shows that every real unit of the page
(in the unit mask, not lost, and not in a rewrite left unmapped for want of
its LBAs) gets exactly one map update, whose new entry
is the page address with the unit's sector and whose LBA is the unit's LBA,
that no other unit gets an update to that address, and that the page's one
P2L beat names the LBA of every real unit and all ones in every other
sector. It is proved by induction, so it holds at any depth.

The harness drives both streams with pages that follow the allocator's
placement rules:

- every address is placed at most once, and the two streams never take the
  same address in one cycle;
- a stripe opens with a first page on a slot that is not busy, its pages keep
  that slot, and its final page closes it (a slot is busy from the first page
  until its parity descriptor leaves);
- a unit's handle and LBA, and a data page's sequence number, are functions
  of its page address, so each names one page (the issue stage only copies
  them, so this hides no behaviour of the stage);
- fields that no property reads (tags, window indices, the failed address
  of a rewrite, the parity die, the pool index) are zero.

Program descriptors, map requests, XOR requests, P2L beats and cleared
failures are taken whenever the solver chooses. Rewrites and pages of both
streams are allowed. Supporting invariants (the page held by the stage and
the pages in the streams' XOR registers have the streams' shape, each slot
serves one open stripe or one waiting parity descriptor, the map queue's
pointers and contents, and the counts of the tracked page's requests against
the stage's counters) make the properties inductive. They are proved along
with them.

The proof leaves out what happens after the beat and the updates leave the
stage: the P2L staging and summary copy in ``mdn_meta_dram`` and
``mdn_meta_copy``, and the staging read-back that gives a rewrite its LBAs.

Map cache (``mapc``)
~~~~~~~~~~~~~~~~~~~~

The harness drives the front-end and allocator ports of ``mdn_map_arb``
with any lookups, updates and conditional updates of the 32 LBAs, and keeps
the garbage-collection and rebuild ports idle. Between the arbiter and the
map cache it writes the acceptance number of each request of the tracked LBA
into the context field, which the cache returns unchanged. The entries are
drawn from 1,024 coded values, because the cache never reads an entry except
to compare it. The DRAM model takes two reads at a time, answers them in
either order with any read errors, takes one write burst at a time and
applies it on a good response, and returns the tracked entry from its own
copy.

The harness asserts that the answers of the tracked LBA come in acceptance
order, that each holds the entry left by the request before it (the DRAM
entry for the first), that a conditional update is applied exactly when the
entry matches, that no answer has its error flag set, that the n-th
valid-count change equals the superblocks and mapped flags of the old and
new entry of the n-th answer that changes an entry, and that no line is read
while its write is outstanding.

The proof builds the cache with 8 lines (2 sets of 4 ways) and 2 MSHRs,
fewer than any shipped build, so that the tag clear takes two cycles and the
solver carries less state. The MSHR count is a parameter of ``mdn_mapc``
that defaults to the package value. The 32 LBAs fall in four lines, two to
a set, so no line is evicted for want of a way, and write-backs come only
from clean commands and the clean passes that the solver asks for, as GC
does before an erase. With two MSHRs a third missing line waits for a free
one.

BMC with ABC's ``bmc3`` checks 18 cycles (steps 0 to 17) and finds no
counterexample. The first answer of the tracked LBA, which follows its
miss, the DRAM read, the fill queue and the pipeline, can leave at step 15,
as the cover run ``mapc_cover`` shows, so the bound checks that answer and
the two cycles after it. An answer that leaves through a replay needs more
cycles. A ``bmc3`` run of the same harness with an assertion that no
replayed answer of the tracked LBA leaves found none within 20 cycles
(steps 0 to 19). The bound therefore does not reach a replay, and the
replay order is checked only in simulation by ``mdn_chk_map_order``. Each
further cycle at least doubles the solver time. In that run step 18 took
about 100 s and step 19 about 280 s under heavy load. The SMT solvers of
SymbiYosys (bitwuzla, yices and ``btormc``) reached 17 to 18 cycles in 7 to
11 minutes on the same harness.

The script in ``mapc.sby`` gives every undefined bit of the design a free
value before the AIG flow optimizes the design. In an earlier run the
design was optimized first and its undefined bits were then set to zero,
and ``bmc3`` found a trace at step 15 that bitwuzla and ``btormc`` did not
find in the design as read, so that order is not used.

Replay lists (``replay``)
~~~~~~~~~~~~~~~~~~~~~~~~~

Because the ``mapc`` bound stops short of a replay, the replay order is
also proved on the MSHR table (``mdn_mapc_mshr``) and the replay lists
(``mdn_mapc_replay``) alone, each built with 2 MSHRs, with the harness
acting as the tag and issue stages of the cache under the order rules of
the map-cache protocol guide. A request to a line that has an MSHR joins
that MSHR's list, even once the line is installed (``RULE_MSHR_BEFORE_HIT``),
and any other request opens a free MSHR and starts its list, or waits. A
fill answers the first request of a list in the read state, and a replay
the first request of a list in the replay state. Each is the last of its
list when the list holds one request, as the issue stage decides. The
harness writes each record's place in its list into the record, and for a
tracked MSHR the proof shows that

- records leave the list in the order they joined it, with none skipped or
  repeated;
- a list is popped only while it holds a record, and the MSHR frees with
  exactly its last record (``RULE_MSHR_FREE_LATE``);
- a request joins only a list whose MSHR is still held.

The harness assumes the issue stage's spacing, on which the replay module
relies because it counts a pop a cycle late: a list is popped at most
every fourth cycle, since the set stays busy that long, and never in a
cycle that appends to it (``mdn_mapc_replay_no_pop_race``). A fill comes at the earliest three cycles after its
MSHR opens, for the read address and both beats of the DRAM read. Lines
from the write-back buffer, read errors and parked requests (a miss that
waits for an MSHR in a replay slot) are left out.

ABC's ``bmc3`` checks 16 cycles (steps 0 to 15) and finds no
counterexample. The cover run ``replay_cover`` reaches a replayed record of
the tracked list that joined behind the first one at step 10, so the bound
covers a replay and the pops after it. Each further cycle about doubles the
solver time (step 15 took 50 s on a machine at a load average near 70), so
the bound was not raised. The order rule of the whole cache is therefore
proved to 18 cycles without a replay (``mapc``) and, for the replay lists,
to 16 cycles with one.

Valid counts (``meta``)
~~~~~~~~~~~~~~~~~~~~~~~

The harness models the map cache as a flat L2P of the 32 LBAs, which starts
unmapped. Each change it sends holds the LBA's current entry as the old
entry and any entry (unmapped, lost or one of the 8 superblocks) as the new
one, and the model applies it when the change is taken. Both claim ports and
both flag ports send random requests, which share the table port with the
changes. The table is initialized once after reset. For a tracked
superblock, the proof shows that once the change buffer is empty and the
read-modify-write stages are idle, the count in the table equals the number
of LBAs whose entry lies in the superblock. It is proved by k-induction at
depth 1, so it holds at any depth.

These supporting invariants make the property inductive, and they are
proved along with it:

- The tracked count in the table, plus every delta still on its way to it,
  equals the number of LBAs mapped into the superblock. The deltas are the
  superblock's buffer entry, the change in the buffer's input stage and the
  operations in the table's stages A, L, P1 and P2. The harness carries with
  each table stage the count that its write will leave, so each invariant
  adds one delta to the count of the stage before it.
- Every buffer entry names a superblock of the build, and no two entries
  name the same one. A staged change that moves a count names two different
  superblocks.
- Each table stage holds a superblock of the build with its own word and
  slot. At most one read-modify-write is in flight, the scan has its turn
  after the read, and no read-modify-write starts before the initialization
  has ended.
- The tracked count read at P1 and held at P2 equals the count in the table.
- The table runs its one initialization and then stays idle.
- The mapped LBAs are counted in a tree of partial sums, each node the sum
  of its two children, with the LBAs as leaves. A change moves the nodes on
  one path.

The solver did not finish within ten minutes when the deltas were added in
one sum, or when the mapped LBAs were counted in one sum, because it must
then relate two long sums whose terms have moved. Both forms are kept out
of the harness for that reason.

Erase results are tied off, because only garbage collection sends them, and
no table load or save runs. A reset in mid-traffic is not covered, because
the table and the L2P are expected to disagree after it until firmware loads
the table.

Erase fence (``gc_erase``)
--------------------------

The rule that no superblock is erased while it holds valid data is proved on
the scan module (``mdn_gc_scan``), which registers the table beats for the
erase stage, and on the erase stage (``mdn_gc_erase``). For a tracked
superblock the proof shows that no erase of it is offered to the scheduler
while an LBA is mapped into it, while a host read is outstanding that was
stamped while an LBA was mapped into it, or while the map cache may still
hold a dirty line whose update moved an LBA out of it. It is proved by
k-induction, so it holds at any depth.

The harness assumes these rules of the neighbours:

- The metadata unit streams the table words in order, with gaps, and the
  count of the tracked superblock in a beat is never zero while an LBA is
  mapped into it. This holds because a superblock loses LBAs only once it is
  closed, and a decrement reaches the table only after the map cache has
  applied it. The other counts are free.
- The relocation engine hands a victim to the erase stage only after its
  job has committed, and never one that is already in the stage. The
  tracked superblock gains no LBA from the cycle it reaches the stage until
  the metadata unit takes its erase result (ok), and none in the four
  cycles before it reaches the stage.
- The front end's stamps follow its own rules: ``stamp_next`` rises by at
  most one a cycle, ``stamp_oldest`` rises by one a cycle past completed
  reads, and the span stays below the front end's limit. A tracked read,
  taken while the superblock holds LBAs, holds ``stamp_oldest`` until it
  completes. In the block the erase stage's ``stamp_next`` input is the front
  end's lookup stamp, so a read counts as taken when it reaches its lookup.
- The scheduler completes every erase it has taken exactly once, with any
  status and after any delay, and the metadata unit takes erase results
  whenever the solver chooses.
- The map cache starts a clean pass whenever the solver chooses while none
  runs, asked for or not, and ends it whenever the solver chooses. A pass
  writes back every line that was dirty when it started (the map cache's
  rule, checked in its unit testbench), so the harness takes the tracked
  superblock's dirty lines as written once a pass that started after the
  last LBA left the superblock has ended.

Supporting invariants (the tracked count in the scan and erase stage
registers, the beat offsets of the slots, the slot states and fence stamps,
the erase bookkeeping of the tracked slot and the result queue) make the
property inductive. They are proved along with it. The commit of the
victim's job and the claim to relocating are the relocation engine's and
the metadata unit's rules, assumed here and not proved.

Victims are allowed in every cycle. An earlier run that allowed them found a
fault: when a victim was taken in the cycle in which the first beat of a pass
was registered, the erase stage computed that slot's offset in the beat
(``e1_diff_q``) from the slot's previous superblock, so the new victim read
another superblock's count in its first pass and could reach the fence, and
then the erase, while it still held LBAs. The stage now takes the offset of a
victim taken in that cycle from the victim itself, and the proof holds with
no assumption on when victims arrive. With the old offset restored in a copy,
bounded model checking finds the fault within 16 cycles.

The proof build has 8 superblocks, so the offset of a victim in a beat cannot
wrap in the 12-bit superblock field. The default and wide builds fill that
field with 4,096 superblocks, where a wrapped offset would put superblocks 0
and 1 on the two pad slots of the last word, whose counts read zero. The stage
therefore keeps the borrow of the offset, and only simulation checks this
case (``top_cv_fail_repeat_def``).

Host update racing a relocation (``map_race``)
----------------------------------------------

A relocated sector is mapped by a conditional update that expects the
source address, and a host write or trim of the same LBA is a plain update.
The rule that the entry ends at the host's address, in whichever order the
two meet, is proved on the map cache's entry-update stage
(``mdn_mapc_out``), which compares the entry with the expected address,
builds the new line and queues the answers. For a tracked entry of a line
that starts at a source address, the harness sends one plain update to a
new host address and one conditional update from the source to a
destination, in either order and among other requests, and a lookup once
both have passed. The proof shows that the lookup finds the host's address,
that the conditional update is refused when it comes after the host's, that
it applies when it comes first, and that the host's update then finds the
destination. It is proved by k-induction, so it holds at any depth, and
covers show the lookup's answer after either order.

The harness assumes these rules of the rest of the map cache and of the
allocator:

- Every pass of the line through the stage sees the line left by the pass
  before, and only hits and installs answer and write the line. This is the
  cache's order rule for one line. The ``mapc`` harness checks a
  different form of it (the answers of one LBA in acceptance order) to 18
  cycles only, so the assumption is not proved. ``mdn_chk_map_order``
  checks the rule in simulation and the protocol models check it in
  ``model/``.
- A pass enters the stage only while both answer queues have room, as the
  issue stage ensures.
- A host page is never placed at the relocation's source or destination,
  because both lie in superblocks that the host stream does not hold open.
- Other requests update other entries of the line and only look the tracked
  entry up.

Supporting invariants (the answer queue's pointers, the tracked entry of the
line, and the queued answers of the race with their order) make the
property inductive.

Parity slot entry
-----------------

The rule that each data page enters its parity slot exactly once before the
parity program is proved on the issue stage (``alloc_issue``), which sends
every XOR request and the parity descriptor. For a tracked page that sends
XOR requests, every one of its four units (data, pad or summary) is sent as
exactly one XOR request, in its own sector's quarter, with the page's slot,
stream, first flag and final-member flag, and a pad flag that is set exactly
for pad sectors. All four requests are taken before the parity descriptor
of the page's slot leaves, and none is sent after it. A pad page placed
after its stripe has been sealed sends none, because its zeros leave the
parity as it is, and the harness allows that only for pad pages. The harness and its assumptions are those of the page
issue proof above.

Summing in the parity unit (``parity_entry``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The parity unit's share is written as a proof on ``mdn_parity`` with the
data left out.
The slot macros are replaced by models in ``formal/parity`` that return any
word, and the harness counts units instead of XORing them. For a tracked
slot it keeps per quarter the number of passes still to be summed: each
accepted XOR request that is not a pad adds one, each retry of a failed
read burst adds one, and each pass that finishes in the slot (the XOR
datapath's done signal) takes one away. The harness asserts that

- a pass finishes in a quarter only while one is outstanding, so no request
  is summed twice;
- a quarter's write-through makes its last word only when every accepted
  request has been summed, so none is left out;
- a slot is taken only with nothing outstanding from its last stripe;
- the slot's parity program leaves only after its descriptor has arrived
  and each of the four quarters has made its last write-through word and
  had that write answered.

The proof does not close yet. Its base case covers only the first two
cycles after reset, and k-induction at depth 2 kept finding states outside the supporting invariants below, each
one so far unreachable and closed by a further invariant. The last run,
with one more invariant, gave no answer within 1,200 s of processor time
with yices and was stopped, so the result is undecided. ``make formal``
leaves it out, and you can run it with ``make formal
FORMAL_PROOFS=parity/parity_entry``. Until it closes, the rule is checked
in simulation by ``mdn_chk_parity_entry``. The harness assumes these rules
of the neighbours:

- A stream takes only an offered slot, sends XOR requests only for a taken
  slot and a quarter that its final member has not closed, and sends one
  descriptor per stripe, for a taken slot, before its program has left.
- The scheduler frees a slot only after its parity program has left, and
  never holds one (``slot_free_i.hold`` is clear).
- The buffer answers only the reads it was sent, with a member burst ending
  on its sixteenth beat and a final-page burst at the end of the unit, and
  answers a write only after its last beat. Read and write errors are
  allowed in any cycle, so retries and given-up bursts are covered.
- The reconstruction ports are idle: no quarter is lent and no
  reconstruction XOR arrives.

The supporting invariants, asserted along with the properties, are the
shapes of the queues involved, the outstanding count
of each quarter as the unit's pending counter and as the sum of the units
in the stream queues, the waiting and owed retries and the busy counter,
the busy counter as the bursts that will finish a pass plus the member unit
being split into bursts, the context and retry capacity, the word that ends
a quarter ending its pass, one write-through job or answer per closed
quarter, the job in progress at the head of its queue and behind the
youngest response, the burst ends on their way to the write channel, and
the descriptor state of the slot. Lent quarters and the reconstruction
write-outs are not covered by the proof. The simulation checker counts
their XORs as well.

Parity program release (``parity_desc``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The second half of the rule, that the parity program leaves only after the
descriptor and the slot's four write-throughs, is proved on the descriptor
module (``mdn_parity_desc``) alone. The harness keeps each slot's life from
its take to its release and assumes these rules of the neighbours:

- A stream takes only a slot that is not taken and sends one descriptor for
  it, held until it is taken.
- The write unit answers the write-through of each quarter of a taken slot
  at most once per stripe. The harness names the quarter of each answer,
  because the module counts answers without it.
- The scheduler frees a slot only after its parity program has left.
- Read errors, unprotected write-throughs and every ready are free.

The proof shows that every parity program that leaves belongs to a taken
slot whose descriptor has arrived and whose four quarters have all been
answered, that it leaves once per stripe, and that it carries the
descriptor's address and the parity kind. Supporting invariants tie the
module's answer count, descriptor flag and stored address of each slot,
and the program waiting at its output, to the harness state. It is proved by
k-induction at depth 4, so it holds at any depth, and the cover run
``desc_cover`` reaches a program at step 7 and a program after an earlier
one at step 11.

With this proof, the rule at the parity unit rests on the summing half: that
every accepted XOR request is summed into its quarter once before the
quarter's write-through, which ``parity_entry`` leaves undecided. The answer
count of the descriptor module is shared by all four quarters, so a quarter
answered twice and another not at all would pass it. That rule is assumed
above and is part of the summing half.

Completion bound with a failed die
----------------------------------

Every NAND read, program and erase is answered by the scheduler, and the
commands queued on a failed die are drained there as the scheduler guide
describes, so the scheduler owns the rule that every command completes
within a bound once a die has failed. A command waits in its die's queue
until the die is picked, so a die that is never picked holds its commands
for good, and a failed die that is never picked is never drained.

The bound is composed of parts, each checked by induction on its own
harness:

========================================================== ==================== ======================
Part                                                       Proof                Result
========================================================== ==================== ======================
A ready die is picked within P cycles                      ``sched_issue``,     P = 14 without rewrites
                                                           ``sched_issue_ext``  and selection changes,
                                                                                P = 24 with them
On a pick, the head of one of the die's queues reaches     ``sched_dispatch``   proved, 2 cycles
the output stage as its channel command or drain output
Die priority rule (reads first, a parity program after at  ``sched_priority``   proved
most one read, other programs and erases after at most
``READ_BURST`` reads and parity programs)
Pool admission below the limits, two records per die,      ``sched_dispatch``   proved
room for parked reads and rewrites
Program pool counts equal to their entries and within      ``sched_pool_prog``, proved
their limits                                               ``sched_pool_erase``
Count of GC and rebuild address entries equal to them and  ``sched_pool_addr``  proved
at most 30
A drained die is free again two cycles after its pick, so  ``sched_dispatch``   proved, D = P + 2
a failed die drains one command every D cycles
========================================================== ==================== ======================

The parts give the terms of the worst case B of the interface guide
(Performance, Worst case of the completion time with a failed die) as
follows.

- N(k). Take a read with k reads queued ahead of it on its die, and let each
  die queue be served in order, so that at most k reads are dispatched
  while it waits. By the priority rule each parity program dispatched while
  the read waits needs a read dispatched since the one before, except the
  first, so at most k + 1 pass it. The read and parity dispatches during the
  wait are then at most 2k + 1. One other program or erase may be due when
  the read arrives, and each further one needs ``READ_BURST`` read and
  parity dispatches since the one before, so at most
  1 + floor((2k + 1) / b) pass it. Their sum is N(k).
- W_N and J. A program or erase at the head of its queue waits for at most
  b read and parity dispatches (the priority part). At most 16 erases are
  in the program pool (the admission and pool count parts) and every
  program holds one of the two records of its die (the dispatch part),
  which gives the J = 16 + 1 commands ahead of a data program.
- K. The read pool holds at most its 288 entries, because an entry is taken
  only while one is free, and GC and rebuild reads at most 30 of the 32
  address entries (the admission and pool count parts).
- W_R and W_P. Every dispatch of a die is picked at most P cycles after the
  die is ready and reaches its channel queue 2 cycles later (the pick and
  dispatch parts), so each command counted in W_R(k) or W_P adds P + 2
  cycles of the scheduler to its NAND time.
- A failed die. A drained die is ready again two cycles after the pick of
  its drain while it has work and the drain outputs have room, so its next
  drain comes within D = P + 2 cycles. A command with at most Q commands
  ahead of it on a failed die is answered within (Q + 1) D cycles, where Q
  is bounded by the pools (288 read entries and 96 program entries).

The bound B is still not proved, because these steps are missing:

- The pick bound with rewrites and selection changes (P = 24,
  ``sched_issue_ext``) is proved with selection changes at most every other
  cycle, as the harness assumes.
- That each die queue is served in order is not proved. The queues are
  linked lists in the die state word and the link RAM, and the harnesses
  give every RAM read a free value, so they take the queue flags of the die
  as they are. The scheduler unit bench checks the order against its
  reference model.
- The wait of a channel completion in its completion queue, the room that
  the issue stage reserves in the output queues, and the receivers' ready
  on the drain outputs are not covered.
- T_F and T_C belong to the parity and reconstruction units and are not
  proved (see Summing in the parity unit).

The harness for the whole path from a command's input queue to its answer
is written but does not reach an answer, so B itself is not proved.

Dispatch and drain (``sched_issue``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The proof is on the issue stage (``mdn_sched_issue``), which holds the die
and channel pick (``mdn_sched_pick``). For a tracked die it shows that a
die that becomes ready and stays ready is dispatched, or drained if it has
failed, within 14 cycles. A die is ready as the scheduler guide defines
it: it has a read or a program queued, it is not busy, and its channel queue
has room, or for a failed die the address, program and erase completion
queues have room. It is proved by k-induction, so it holds at any depth.

The harness models the die flags that the core keeps and assumes these
rules of the core and of the channels:

- Work can be queued on any die in any cycle, and a die keeps its work
  until it is dispatched, with or without more work behind it.
- A die is busy from its dispatch until its channel completion is taken,
  and for one cycle after a drain.
- A channel completion is offered only for a busy die whose command went to
  the channel, once per dispatch, and is held until taken.
- One die fails once, at a time the solver picks.
- The room in every output queue and channel queue, the requests at the
  heads of the input queues and the pool counts are chosen freely in every
  cycle.
- No rewrite descriptor arrives and ``die_sel_i`` does not change. The
  extended harness below drops this assumption.

Each rewrite is followed by a cycle in which nothing issues, only a dispatch
can follow a dispatch, and a change of ``die_sel_i`` takes the issue slot of
its cycle. The harness keeps the operation of the state stage, so the proof
covers the rule after a dispatch. A version of the scheduler that left the
cycle after every dispatch empty failed the proof, with the tracked die
passed over for more than 20 cycles, in the same way as the rewrites below.
Before a picked die kept its turn, a run that
allowed a rewrite in every cycle found the tracked die passed over for 17
cycles: a rewrite issued in every other cycle, while a failed die on the
same channel lost its drain room in those cycles, so the tracked die was
picked only in the cycles after a rewrite, in which nothing issues.

With rewrites and selection changes (``sched_issue_ext``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness ``formal/sched/mdn_fv_sched_issue_ext.sv`` adds rewrites and
changes of ``die_sel_i`` to the one above. Both harnesses take their ports,
die flags, completions and property from one include
(``formal/sched/mdn_fv_sched_issue.svh``) and differ only in its
``Extended`` parameter. A rewrite sends again a program that failed, so the
harness lets each completion on a die allow one rewrite on that die, which
is more than the core allows. Selection changes come at least
``SelectGap`` cycles apart, 2 in ``make formal``, which is as often as APB
can write the register.

The tracked die that stays ready is dispatched or drained within 24 cycles,
proved by k-induction at depth 28 in 16 s of processor time. With selection
changes at least 8 cycles apart the bound is 14 cycles, the same as without
rewrites (depth 18, 8 s, run by hand with ``-G SelectGap=8 -G Bound=14`` on
the ``read_slang`` line). The proof rests on the rule that a picked die keeps
its turn: the way registered for a channel stays its candidate while it is
ready, and the channel picked in a cycle that issued nothing is picked again
while its candidate is ready (see the scheduler guide, Pipeline). Before
that rule, every time the pick landed on the tracked die the issue slot
could go to something of higher priority (the completion of a die
dispatched meanwhile, the cycle after the rewrite that this completion
allowed, or a selection change), and in the cycles between the pick named
another die, which was dispatched, so the pattern went on. With the earlier
pick the harness is not proved: with 8-cycle selection gaps, a bound of 28
cycles and depth 32 the induction fails, and an earlier version of the
harness found the tracked die passed over for 29 cycles by BMC.

The assertion ``mdn_sched_issue_pick_wait`` checks the 24-cycle bound for
every die in every test. It fails ``sched_default`` when the bound is
lowered to 3 cycles, but no unit test trips it with the earlier pick.

Scheduler core harnesses
~~~~~~~~~~~~~~~~~~~~~~~~

The harnesses ``sched_dispatch`` and ``sched_priority`` drive the scheduler
core (``mdn_sched_core``, with its issue, state and pool modules) through
the environment ``formal/sched/mdn_fv_sched_env.sv``. Every input of the
core is free in every cycle: the heads of the input queues, channel
completions on any channel and way, the room of every output and channel
queue, die declarations and clears, ``die_sel_i``, held reads and late
frees from the output stage. ``cfg.read_burst`` and ``cfg.fail_threshold``
are constants chosen once. No property reads stored data, so the RAM
wrappers are replaced by the models in ``formal/sched/free``, whose read
register loads a free word in every cycle, and the proofs hold whatever the
RAMs return. This covers rewrites, ``fail_clear``, selection changes and
failures in any order.

Note that Yosys with ``read_slang`` gives an undriven wire a separate free
value at each of its uses. The environment therefore loads every free input
into a register, whose input is the only use of the undriven wire.

Head command to the output stage and drain rate (``sched_dispatch``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For every die, the proof shows that

- a pick of the issue stage is in the state stage in the next cycle, as a
  drain exactly when the die had failed at the pick;
- the state stage takes the head of one queue of the die (read, parity
  record or program queue), never an empty one, and sends it as a channel
  command to the die's channel and way, or as its drain output;
- in the cycle after, the output stage holds that command and uses its
  channel queue, or the address and reconstruction queues of a drained read
  or the program or erase completion queue of a drained program or erase;
- a die sent to its channel is busy in both cycles after its pick, and a
  drained die is free again two cycles after its pick;
- a program, parity program or rewrite takes a record only while its die has
  one free, a parked address read finds a free place, and a failed page is
  pushed into the rewrite queue only while it has room;
- the issue stage allocates pool entries only from free ones and below the
  pool limits (see Pool limits).

It is proved by k-induction at depth 3, so it holds at any depth. The cover
run ``dispatch_cover`` reaches a channel read, a channel program or erase,
a drained read and a drained program with reads still queued, each in the
output stage at step 7. The issue stage reserves the room of the output
queues before the pick, and that reservation is not part of the proof,
because the output queues sit outside the core.

Die priority rule (``sched_priority``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For a tracked die, the harness counts the read and parity dispatches since
the die's last dispatch from the program queue, or since a program or erase
was queued on an empty program queue, and notes whether a read has been
dispatched while a parity program waited, since the last parity dispatch.
At every dispatch of the die, drains included, the proof shows that

- exactly one queue is taken, and it is not empty;
- a program or erase goes ahead of a queued read or a waiting parity
  program only once the count has reached ``cfg.read_burst``;
- no read or parity program is dispatched while a program or erase is
  queued and the count has reached ``cfg.read_burst``;
- a read goes ahead of a waiting parity program only if no read has done so
  since the last parity dispatch;
- a parity program goes ahead of a queued read only if a read has been
  dispatched since the last parity dispatch.

With ``cfg.read_burst`` at 0 the third rule leaves no read or parity
dispatch while a program or erase is queued. The burst counter (with its
holding register) and the parity flag ``read_passed`` equal the harness
state, as supporting invariants. A read or program counts as queued while
the die's queue flag is set. The flag falls when the head of the queue
equals its tail, which the state word decides, and the harness takes it as
it is. The proof is by k-induction at depth 3, so it holds at any depth.

The cover run ``priority_cover`` (BMC to 14 cycles) reaches the drain of a
program while a parity program waits at step 6, a parity program that
passes a queued read at step 9, a read that passes a waiting parity program
while a program waits one dispatch short of ``cfg.read_burst`` = 2 at
step 9, and a program that passes a queued read at ``cfg.read_burst`` = 2
at step 12.

Pool limits (``sched_pool_prog``, ``sched_pool_erase``, ``sched_pool_addr``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pool limits are split between the core and the pools. ``sched_dispatch``
shows on the core that the issue stage takes at most one read entry at a
time, each from a free entry, an address entry for a GC or rebuild read
only while fewer than 30 are held, a program pool entry only while one is
free and a program or erase only while fewer than 91 entries hold them, and
an erase only while fewer than 16 are held. The harness
``formal/sched/mdn_fv_sched_pools.sv`` assumes these rules and checks the
counts on the pools (``mdn_sched_pools``) alone, with the releases of the
state and output stages free under these rules of ``mdn_sched_state`` and
``mdn_sched_out``:

- a read entry is freed or held only while it is in use, a held entry is
  not freed, and no entry is freed twice in one cycle or freed and held
  together;
- a program pool entry is freed only while it is in use and not already
  waiting for its late release;
- an address read is parked and a rewrite entry pushed only while there is
  room, which ``sched_dispatch`` shows on the core.

The RTL checks the release rules with its own assertions
(``mdn_sched_pools_rd_free_used`` and those beside it) in simulation. The
harness counts the program pool in groups of 16 entries from the
allocations and releases, so that each group has an invariant of its own,
and it asserts that each free entry that the pools find is free and of its
class. Its parameter ``Part`` picks the counts to check.

- ``sched_pool_prog`` proves that the count of program pool entries that
  are not parity programs equals those entries (an entry stays counted until
  its late release) and stays at 91 or below.
- ``sched_pool_erase`` proves the same for erases, at 16 or below, and that
  no entry is both a parity program and an erase.
- ``sched_pool_addr`` proves that the count of address entries held by GC
  and rebuild reads equals those entries and stays at 30 or below.

Each is k-induction at depth 1, so it holds at any depth. The address
entries are counted in two groups of 16 in the same way. With the counts
kept as one sum over the flags, or with all three counts in one run, the
induction step gave no answer in any of the forms tried, each run for 2 to
15 minutes (bitwuzla, yices, boolector and ABC's PDR, with the issue stage
inside the harness or assumed). The group counters of the harness are what
let the solver close it. The cover run ``pools_cover`` reaches two erases
with a release on its way at step 3, a hold count of 2 with one GC address
entry at step 4 and a full set of parked reads at step 5. The same counts
run in simulation in ``mdn_chk_sched_pools``.

End to end (``sched_bound``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness in ``formal/sched/mdn_fv_sched_bound.sv`` drives the whole
scheduler (``mdn_sched``) with the register file models of ``formal/lib``
and tracks one command that the solver marks when it offers it: a host,
address or reconstruction read, a program, a parity program or an erase. A
marker bit travels in the read context, the program's page sequence number
or the top bit of the erase block, and the harness counts the cycles from
the offer to the answer (``host_cpl_o`` or a host read's ``recon_o``,
``addr_cpl_o``, ``prog_cpl_o`` or ``erase_cpl_o``). It asserts that the
answer comes within 40 cycles, that no answer comes without a command, and
that no way gets a second command before its completion. The harness
assumes these rules:

- At most two commands are offered or queued in the scheduler at a time,
  which keeps the bound short.
- A channel takes a command within 2 cycles and offers its completion, with
  any status, within 4 cycles of the dispatch. Every output port is ready
  within 2 cycles.
- One die is declared failed, once, at a time the solver picks. The failure
  threshold is 0 and ``cfg.read_burst`` is any constant.
- Requests keep the port rules of the scheduler guide (one sector for a
  host read, a sector mask for address reads, no parity kind on the program
  port), use blocks 0 and 1 of page 0, and send no rewrite and no
  ``fail_clear``.

The Yosys script maps the memories to flops and splits the cells, so that
the descriptor bits that no rule reads drop out. Even so, on the shared
machine at a load average of 60 to 100, bounded model checking reached 13
cycles in about five minutes (bitwuzla, and ``abc bmc3`` was no faster),
short of the bound, and PDR gave no answer in a run of ten minutes or in a
later run of 30 minutes. The cover job
``sched_bound_cover`` reached 2 of its 7 cover points (a command answered
on a failed die) by cycle 9 in ten minutes. Neither job is in ``make
formal``, and you can run them with ``FORMAL_PROOFS``. The job
``sched_bound`` runs PDR, so it can pass only with a proof at any depth.

Simulation checker
~~~~~~~~~~~~~~~~~~

``mdn_chk_sched_bound`` checks the per-die counts from which the interface
guide builds the worst case B, in every top-level test, with or without
a failed die. It follows each read, parity program and other program or
erase (counted apart from parity programs) from the pop of its input queue to its channel command, and counts the
commands dispatched to its die meanwhile:

========================== =============================================== ====================
Command                    Counted while it waits                          Limit
========================== =============================================== ====================
Host read, k reads ahead   Programs and erases, parity ones included       N(k) + 1
Parity program, p ahead    Reads                                           p + 2
Program or erase, j ahead  Reads and parity programs                       (j + 1) b + 1
========================== =============================================== ====================

Here N(k) = k + 2 + floor((2k + 1) / b) and b is ``READ_BURST``. The one
added to each limit is a command that the scheduler chose before the pop and
that reached its channel after it. The read limit applies for b of 1 or more.
Every command still queued on a die is checked at each dispatch to that die,
so a command passed over without end fails while it still waits. Address and
reconstruction reads are counted as reads ahead but are not checked, because
a read parked behind the program of its page joins the tail of the queue
later. A host read must also complete, counted from its pop to its channel
completion, within W_R(k) of the interface guide with the slowest read and
slowest program or erase seen so far, plus 64 cycles per command counted in
the bound for the pipeline and the channel handshake, plus every cycle in
which a completion or reconstruction output of the scheduler was held by its
receiver, because the die stays busy until its completion can leave. At
each read's pop the checker also counts the reads that the term K of B
covers: at most 30 GC and rebuild reads queued on all dies
together, because 2 of the 32 address entries are kept for reconstruction,
and at most 4 reconstruction member reads on one die, one for each context.
At the end of a run the checker prints the largest count of each kind, the
longest host read wait with its bound and the largest read counts of K. Run against the scheduler that put a parity program
ahead of every read, ``top_rb_slot_pressure`` seed 1 fails it with 4
programs and erases past a host read that had no read ahead, against a
limit of 3.

The top-level tests that fail a die do not check B. They hold every
command of one to eight units to the completion bound of the interface
guide (Performance), scaled with the slowest read time of the channel model
while the command was in flight.

Simulation checkers
-------------------

Each property is also written as concurrent assertions in ``dv/formal``.
The checkers are bound into the units by ``bind``, and
``dv/tests/top/top.f`` lists them, so every top-level test in every build
runs them. The parity and map cache unit tests also run their own unit's
checker.

========================= ====================== ===============================================
Checker                   Bound into             Assertions
========================= ====================== ===============================================
``mdn_chk_map_order``     ``mdn_mapc``           Answers of one LBA in acceptance order, each
                                                 holding the entry of the last applied update;
                                                 valid-count changes in the order of their
                                                 answers
``mdn_chk_valid_count``   ``mdn_ftl``            Every scanned count equals the LBAs mapped by
                                                 the applied updates since the first table
                                                 initialization, once nothing has changed for
                                                 eight cycles. The invariants of the ``meta``
                                                 proof, for every superblock in the change
                                                 buffer or the table stages: one entry per
                                                 superblock, stage words and slots, one
                                                 read-modify-write at a time, each count read
                                                 back as last written, and the count plus the
                                                 deltas on their way equal to the changes taken
``mdn_chk_stripe_xor``    ``mdn_alloc_issue``    Per slot and sector, no more XOR requests than
                                                 pages and as many at the parity descriptor; map
                                                 update and P2L beat of a unit name one LBA
``mdn_chk_map_race``      ``mdn_mapc``           A conditional update applies exactly when the
                                                 entry holds the expected address, and a plain
                                                 update always applies
``mdn_chk_erase_fence``   ``mdn_ftl``            No erase taken by the scheduler while an LBA
                                                 is mapped into its superblock, or before every
                                                 host read stamped while one was mapped has
                                                 completed
``mdn_chk_sched_bound``   ``mdn_sched``          No read, parity program or other program or
                                                 erase is passed on its die by more commands
                                                 than the dispatch rules allow, every host
                                                 read completes within its die wait, and no
                                                 more reads queue than the term K of B
                                                 counts (30 GC and rebuild reads in all, 4
                                                 reconstruction member reads on one die)
``mdn_chk_parity_entry``  ``mdn_parity``         For every slot and quarter, reconstruction
                                                 XORs included: no pass summed without one
                                                 outstanding, none outstanding at the last word
                                                 of a write-through or at a take, and the parity
                                                 program only after the descriptor and four
                                                 answered write-throughs
``mdn_chk_replay_order``  ``mdn_mapc``           Every MSHR's list pops its slots in the order
                                                 they joined it, each replayed record as stored,
                                                 and the last flag exactly on the last record
``mdn_chk_sched_parts``   ``mdn_sched_core``     The ``sched_dispatch`` and ``sched_priority``
                                                 rules for every die: a pick in the state stage
                                                 and the output stage two cycles later, the die
                                                 free two cycles after a drain, one queue per
                                                 dispatch and the priority counts, records,
                                                 parked reads and rewrite queue room
``mdn_chk_sched_pools``   ``mdn_sched_pools``    Pool counts equal to their entries and within
                                                 their limits, held reads in use
========================= ====================== ===============================================

The two scheduler part checkers are also listed in the scheduler unit
bench (``dv/tests/sched/sched_tb.f``), so ``sched_proof`` and the other
scheduler runs check them. A full ``make test`` with them gave 417 passed
and the 5 known failures, none of them from these checkers.

The valid-count and erase fence checkers learn an LBA's entry from the
answers of the map cache, so they rely on the L2P being unmapped when the
table is first initialized, as in the top-level testbench. They stop
checking at a later reset or table load. The erase fence checker notes for
each superblock the stamp after the last host read looked up (its first unit
leaving stage C of the front end) while an LBA was mapped into it, and an
erase needs ``stamp_oldest`` at or past that stamp.

Planted faults
--------------

Each fault below was applied to a copy of the RTL to show that the checks
can fail. ``bash formal/meta/planted.sh`` does this for the combined
increment. It copies the sources, raises the increment in the copy, and
fails unless the proof fails and a 20-cycle BMC of the copy finds a trace.

=============================================== ===================== =============================
Fault                                           Proof                 Simulation (``seq_write_read``
                                                                      or ``rand_rw`` unless named,
                                                                      proof build)
=============================================== ===================== =============================
Parity descriptor after three XOR requests      ``alloc_issue`` not   ``mdn_chk_stripe_xor`` fails
(``mdn_alloc_issue``)                           proved (induction
                                                fails)
P2L beat sectors reversed (``mdn_alloc_issue``) ``alloc_issue`` not   not run
                                                proved
Valid-count change carries the old entry as     not run               ``mdn_chk_map_order`` fails
new (``mdn_mapc``)
Combined increment of 2 in the change buffer    ``meta`` not proved   ``mdn_chk_valid_count`` fails
(``mdn_meta_vc_buf``)                           (induction fails),    (``top_rand_rw`` seed 1, its
                                                and BMC finds the     count of superblock 1 at
                                                deltas on their way   195,460 ns)
                                                one above the mapped
                                                LBAs at step 5
Fence compare always true, so a victim leaves   ``gc_erase`` not      ``mdn_chk_erase_fence`` fails
the fence at once (``mdn_gc_erase``)            proved, and BMC       (``gc_fill`` seed 3)
                                                finds an erase with
                                                the tracked read
                                                outstanding in 11
                                                cycles
Conditional update applied whatever the entry   ``map_race`` not      ``mdn_chk_map_race`` fails
(``mdn_mapc_out``)                              proved, and BMC       (``gc_fill`` seed 1)
                                                finds the host's
                                                entry replaced in 4
                                                cycles
Zero check dropped, so a victim passes its      ``gc_erase`` not      not run
first pass whatever its count                   proved, and BMC
(``mdn_gc_erase``)                              finds a victim at the
                                                fence holding data in
                                                10 cycles
Way arbiters of the pick never advance, so a    ``sched_issue``       not run
lower way always wins its channel               proved, so the fault
(``mdn_sched_pick``)                            is not caught. With
                                                two ways a dispatched
                                                way stays busy until
                                                its completion, and
                                                the other way keeps
                                                its candidacy
                                                meanwhile. Before the
                                                kept turn, BMC found
                                                the tracked die
                                                passed over for 15
                                                cycles at cycle 17
Picked die keeps no turn (the pick before the   ``sched_issue_ext``   not run
kept turn, ``mdn_sched_pick``)                  not proved
                                                (induction fails at
                                                depth 32 with a bound
                                                of 28 and 8-cycle
                                                selection gaps)
A failed die is never ready, so its commands    ``sched_issue`` not   ``top_rb_degraded_read``
are never drained (``mdn_sched_issue``)         proved, and BMC       seeds 1 and 2 fail: a host
                                                finds the failed      read never completes, found
                                                tracked die ready and by the test at 50,000 cycles
                                                not drained for 15    before the checker's bound
                                                cycles at cycle 17
Parity program sent after three answered        ``parity_entry`` not  ``mdn_chk_parity_entry`` fails
write-throughs (``mdn_parity_desc``)            proved (induction     (parity test in random mode,
                                                fails at the          default build, seed 1, at
                                                descriptor            2,555 ns)
                                                invariant), and a
                                                12-cycle BMC of
                                                ``parity_desc`` finds
                                                the program loaded
                                                with three quarters
                                                answered at step 6
Replay list head not advanced by a pop          ``replay`` fails:     ``mdn_chk_replay_order`` fails
(``mdn_mapc_replay``)                           BMC finds a record    (``mapc_random`` seed 1)
                                                of the tracked list
                                                leaving out of order
                                                at step 10
Burst count compared with ``>`` instead of      ``sched_priority``    not run
``>=`` (``mdn_sched_state``)                    fails: BMC finds a
                                                read dispatched while
                                                a due program waits,
                                                at step 6
Parity program ahead of every read, the         ``sched_priority``    not run
``read_passed`` test dropped                    fails: BMC finds a
(``mdn_sched_state``)                           parity program
                                                passing a queued read
                                                with no read since
                                                the last, at step 6
A drain does not free its die                   ``sched_dispatch``    not run
(``mdn_sched_state``)                           fails: BMC finds a
                                                drain that leaves its
                                                die busy, at step 6
Erase count lowered at the release of a parity  ``sched_pool_erase``  not run
entry instead of an erase (``mdn_sched_pools``) fails: BMC finds the
                                                erase count apart
                                                from the erase
                                                entries at step 4
=============================================== ===================== =============================

``bash formal/sched/planted.sh`` applies the last four faults to copies of
the RTL and fails unless a 10-cycle BMC of the named harness finds a trace
for each.

Properties still to add
-----------------------

These rules of the specification have no finished proof yet:

- The map cache's order rule for one line, which the race proof assumes.
  The ``mapc`` harness checks it for the whole cache to 18 cycles, short of
  a replayed answer, and the ``replay`` harness checks the replay lists
  alone to 16 cycles, with a replay. Neither is unbounded.
- With a failed die, every command completes within a stated bound. The
  pick, dispatch, drain, priority and pool parts are proved (``sched_issue``,
  ``sched_issue_ext``, ``sched_dispatch``, ``sched_priority`` and the
  ``sched_pool`` proofs). The order of each die queue, the completion queue
  wait and the output room are not proved (see Completion bound with a
  failed die). The end-to-end harness (``sched_bound``) reaches no answer, so
  the bound from a command's input queue to its answer is checked in
  simulation only.
- The parity unit's summing (``parity_entry``) is written, but its
  induction does not close yet. It covers only the slots
  taken by the streams, with the reconstruction ports idle. The release of
  the parity program after the descriptor and four answered write-throughs
  is proved on its own module (``parity_desc``).

To add a proof, put its harness and ``.sby`` file in a folder under
``formal``, add the folder and file to the default list in
``formal/run.sh``, write the same rule as a checker in ``dv/formal`` and
list it in ``dv/tests/top/top.f``, and add a row to the results table.
