Bollard-SSF specification
=========================

Bollard-SSF is a real-time syndrome decoder for quantum LDPC memories built
from CSS codes. It has two lanes. The X lane reads the Z-check syndrome and
corrects X errors, and the Z lane reads the X-check syndrome and corrects Z
errors. Each lane runs a small-set-flip (SSF) decoder under a per-round
deadline and keeps its part of the Pauli frame. In the full build a
min-sum belief-propagation (BP) pre-decoder runs before SSF and seeds the
frame, and a readout decoder turns a final measurement of the data qubits
into the parities of the code's logical operators. In soft mode the
measurement unit also sends a reliability class for every syndrome bit,
and BP lets a poorly read check pull less on its qubits.

This document states what the block must do as numbered requirements. What
is seen at the ports, the register map and every format are in the
Bollard-SSF interface document, which is part of this specification. Each
requirement is traced to the tests that check it in the verification plan.

Overview
--------

::

                     +------------------------------------------------+
   s_axil ---------->| host registers   (parameters, load, counters)  |--> irq
   s_axi (tables) -->| table loader                                   |
                     |        |                   |                    |
   s_axis_syn ------>| syndrome ingest (2 round buffers)               |
                     |        |                   |                    |
                     |   +----v-----+        +----v-----+              |
                     |   |  X lane  |        |  Z lane  |              |
                     |   | tables   |        | tables   |              |
                     |   | tracker  |        | tracker  |              |
                     |   | collector|        | collector|              |
                     |   | engines  |        | engines  |              |
                     |   | selector |        | selector |              |
                     |   | commit   |        | commit   |              |
                     |   +----+-----+        +----+-----+              |
                     |        |                   |                    |
                     |   readout decoder (walk, parity, toggle queues) |
                     |        +-------+   +-------+                    |
                     |            correction output                   |--> m_axis_cor
                     +------------------------------------------------+

A round arrives as one frame that carries the syndrome of both lanes. Both
lanes start the round together, each decodes its half, and the correction
output returns the flipped qubits of both lanes and then one status beat per
lane.

Code
----

**SPEC-CODE-1.** The block decodes CSS codes of up to ``MAX_QUBITS`` qubits
(2,048 at full size) and up to ``MAX_GENS`` generators of each type (1,024
at full size). A generator has weight 1 to 8 and at most 16 adjacent checks
of the other type. A check lists at most 16 generators, and a qubit lies in
at most 8 checks of each type and in at most 8 of the adjacency masks of one
generator.

**SPEC-CODE-2.** For each lane the code is given as three tables: the
generator table (support qubits in slot order, and each adjacent check with
the mask of the support slots it covers), the check-to-generator table and
the qubit-to-check table. Formats and addresses are given in the interface
document, section "Table port".

**SPEC-CODE-3.** The loader checks every entry against the limits of
SPEC-CODE-1 and against the geometry, records the first violation, and never
writes an entry that breaks a limit.

**SPEC-CODE-4.** A code becomes valid only through an accepted commit. The
commit is refused when a violation is recorded, when a geometry register is
zero or above the build maximum, or when any entry below the geometry was
never written. In a build with BP it is also refused when a lane's BP_BEATS
field is above 256, or when the BP commit checks of SPEC-CODE-7 and
SPEC-CODE-8 find a violation.

**SPEC-CODE-5.** A load request waits until every accepted frame has been
answered with the old code, then clears every table entry, the Pauli frame
and the syndromes of both lanes before load mode begins, and no table write
is accepted while the clear runs. A code loaded after a larger one therefore
reads no stale entry or frame bit.

**SPEC-CODE-6.** The check indices of a generator's adjacency, in the slots
below its count, are strictly ascending. The loader refuses an entry that
breaks this order (ADJ_ORDER), so that no check is listed twice and counted
twice in a gain.

**SPEC-CODE-7.** In a build with BP, the placement of each lane holds every
qubit below ``n`` in exactly one posterior slot. A placement word that names
a qubit at or above ``n`` is refused as it arrives. For a lane whose
BP_BEATS is not zero, the commit is refused when a qubit is placed twice or
not at all, and the first such slot or qubit is recorded.

**SPEC-CODE-8.** In a build with BP, the schedule of each lane lets every
check finish before its first write-back and loses no write. A schedule word
that starts a check outside the lane's checks, or reads a row outside the
posterior store, is refused as it arrives. For a lane whose BP_BEATS ``L`` is
not zero, the commit is refused when, within the first ``L`` beats, two ports
of one beat name one bank, a read falls outside a check or more than 3 beats
after its check's first beat, a check has no edge or more than 8, a
processor starts more checks than the build holds, or the first and last
flags do not pair up. The rules, the checks per processor of each build and
the order in which the first violation is chosen are given in the interface
document, section "BP commit checks".

Decoding algorithm
------------------

**SPEC-ALG-1.** To correct X errors, the X lane reads the Z-check syndrome.
A candidate is any non-empty subset F of one X generator's support. Its gain
is the drop in syndrome weight when F is flipped. The Z lane is the same with
X and Z exchanged.

**SPEC-ALG-2.** The lane keeps flipping the candidate with the largest gain
per flipped qubit. Ties are broken in this order: larger gain, then fewer
qubits, then lower generator index, then lower subset mask. A subset mask has
bit ``i`` set when support slot ``i`` of the generator is in the subset.
Only candidates with positive gain are flipped, so every flip lowers the
syndrome weight and the number of flips never exceeds the starting weight.

**SPEC-ALG-3.** Decoding stops when no candidate has positive gain
(CONVERGED), when FLIP_CAP flips have been made (FLIP_CAP), or at the
deadline (DEADLINE). The checks are made in this order. At round start: a
zero live syndrome gives ZERO, then a FLIP_CAP of zero gives FLIP_CAP, then
an expired deadline gives DEADLINE. After each flip: a zero live syndrome
gives CONVERGED, then FLIP_CAP flips give FLIP_CAP, and otherwise the next
candidate is selected. In a round in which BP runs, the FLIP_CAP and DEADLINE tests of round
start are made after the seed instead (SPEC-BP-8).

**SPEC-ALG-4.** With WINDOW at 1, decoding is single-shot (see Window
decoding for ``W = 2``). Each round decodes the live
syndrome, which is the measured syndrome XOR the syndrome of the current
Pauli frame, and every flip of the round toggles the frame. The frame
persists from round to round until it is cleared by FRAME_CLEAR, by a code
load or at the end of a final readout (SPEC-RO-6).

**SPEC-ALG-5.** The result of a round depends only on the code, the frame,
the measured syndrome and the round's latched parameters, and on the
deadline only through the number of flips made before it. A round cut by the
deadline after ``k`` flips has made exactly the first ``k`` flips of the
uncut round.

Invariants
----------

**SPEC-INV-1.** The live syndrome always equals the measured syndrome XOR
H times the frame, outside the cycles in which a flip is being applied.

**SPEC-INV-2.** Every commit lowers the live syndrome weight by exactly its
gain, and the gain is positive.

**SPEC-INV-3.** Every generator adjacent to a check changed since the last
selection is rescored exactly once before the next selection.

These are checked by bound assertions in every simulation. SPEC-INV-1 is
proved without a bound on the tracker alone, for any code of up to 8 qubits
and 4 checks (``make formal``). SPEC-INV-2 and SPEC-INV-3 are proved on the
lane by parts, on one six-qubit CSS code with weight-4 generators. The
scoring engine, the selector, the commit with the tracker and the hash set
each have a proof of their own rule on the real unit, and the lane is
proved to a depth of 80 cycles, which holds the second commit and the
selection after it, with the engine, the selector and the hash set
replaced by stand-ins that keep their rules. That proof takes one
round from reset, with at most one fill or held-back lane of the hash set
(``make formal``) or one stretch of short output room
(``make formal-full``). With every input free, the lane proof reaches 27
cycles, which hold the first selection (``make formal``).

Window decoding
---------------

Under circuit-level noise a check can be measured wrongly, and a data error
that strikes while the checks are measured shows on some of its checks in
one round and on the rest in the next. A single-shot decode flips qubits on
one round's evidence, and a later round must then undo them. In window
decoding (``W = 2``) a lane keeps two layers of check bits, the syndrome of
the last decoded round and that of the current one, and flips only where the
two rounds agree. ``W = 1`` is the single-shot decoding of SPEC-ALG-1 to
SPEC-ALG-5, bit for bit. The WINDOW register selects ``W``, and a build
without the window logic (FEATURES bit 2 clear) decodes every round with
``W = 1``.

**SPEC-WIN-1.** A value written to WINDOW is held as pending and becomes the
effective ``W`` at the next frame clear: the clear that a load request
makes before load mode begins, the clear of the FRAME_CLEAR command, or the
clear at the end of a decoded final readout. A value written in load mode,
or after FRAME_CLEAR while its clear still waits for the rounds in flight,
is therefore taken by the clear that follows, and a value written while a
clear is running waits for the next one.
Every round is decoded by both lanes with the effective ``W`` at its start.
A final readout is always decoded with ``W = 1``. WINDOW answers SLVERR and
keeps its value for any value but 1 and 2, and for 2 in a build without
the window. Reset sets the pending and the effective ``W`` to 1.

**SPEC-WIN-2.** The newer layer of a lane is its live syndrome. The older
layer is the live syndrome that the lane's last decoded round left, after
all of that round's flips, so both layers are taken under the current
frame. When a round starts its decode, the newer layer moves to the older
slot and the new live syndrome is loaded as in
SPEC-ALG-4. Every commit and every seeded qubit toggles its checks in both
layers. A frame clear zeroes both layers. A frame answered with FRAMING or
NO_CODE, final readout or not, adds no layer, changes neither the frame
nor the layers, and applies no pending ``W``. A frame held off by full
round buffers (SPEC-RND-2) is decoded in its turn like any other.

**SPEC-WIN-3.** At ``W = 2`` a check has score +1 when it is unsatisfied
in both layers, 0 when it is unsatisfied in one, and -1 when it is
satisfied in both. At ``W = 1`` the score is +1 for an unsatisfied and -1
for a satisfied check of the live syndrome. The gain of a candidate is the
sum of the scores of the checks that it toggles, which at ``W = 1`` is the
gain of SPEC-ALG-1. The candidates, the order and the ties of SPEC-ALG-2
apply to this gain unchanged, and the gain lies between -16 and 16 at
either setting.

**SPEC-WIN-4.** The stop rules of SPEC-ALG-3 apply with "no check has score
+1" in place of "the live syndrome is zero": at round start this gives
ZERO, and after a flip or a complete seed it gives CONVERGED. At ``W = 2``
ZERO therefore means that no check is unsatisfied in both layers, and the
live syndrome need not be zero. The first round decoded at ``W = 2`` after
a frame clear finds the older layer zero, so it is answered ZERO and flips
nothing. A flip lowers the number of checks with score +1 by exactly its
gain, so the flips of a round never exceed that number at its start.

**SPEC-WIN-5.** The first epoch of a round walks the checks with score +1
(at ``W = 1`` the set bits of the live syndrome, as in SPEC-COL-2), since
only a generator next to such a check can have a positive gain. Every later
epoch walks the checks that the last commit toggled.

**SPEC-WIN-6.** At ``W = 2`` BP takes the newer layer, the live syndrome,
as its syndrome (the ``y`` of SPEC-BP-2), as at ``W = 1``. In the window
study of the model (README, ``make model-window``) it failed fewer shots at
every noise rate than BP on the checks with score +1. Its seed toggles both
layers, and the zero test after the seed and the first epoch of SSF use the
scores after the seed.

**SPEC-WIN-7.** At ``W = 2`` a data error that shows in one round is
normally flipped in the answer to the next round, one round later than at
``W = 1``. A check whose measurement is wrong in one round alone has score
0 in both rounds that hold it and by itself causes no flip. No epoch takes
a cycle longer at ``W = 2``, and the deadline and the zero-syndrome latency
of SPEC-RND-6 are the same at either setting.

At ``W = 2`` the invariants read as follows, and they hold at ``W = 1``
as stated before. Each layer equals its round's measured syndrome XOR ``H``
times the frame (SPEC-INV-1 for both layers). Every commit lowers the
number of checks with score +1 by exactly its gain, which is positive, so
the sum of the two layers' weights falls by twice the gain (SPEC-INV-2 over
the window). The live weight alone can rise at such a commit, so the form
of SPEC-INV-2 on the live weight holds only for a decode at ``W = 1``. SPEC-INV-3 is unchanged.

Epochs and the candidate collector
----------------------------------

A lane decodes in epochs. An epoch rescores the generators whose score may
have changed, and the selector then names the next flip. The first epoch of
a round walks every set bit of the live syndrome. Each later epoch walks the
checks that the last commit changed, and starts in the cycle in which the
commit names them, while the tracker is still applying the flip. The
engines read no adjacency entry until the cycle after the tracker has
toggled live, so they never score a stale live bit. The next selection
starts only once the last engine result of the epoch has reached the
selector.

The collector reads each walked check's entry of the check-to-generator
table and probes its generators, eight per cycle (four in builds of fewer
than 64 generators), in a hash set of 64 buckets of 4 ways. A generator ``g`` (bits ``g[9:0]``) has two candidate
buckets:

.. code-block:: text

   h1(g) = g[5:0] XOR {g[8:6], g[9:7]}
   h2(g) = g[9:4] XOR {g[1:0], g[3:0]}

A probe finds the generator in either bucket, or adds it to the bucket with
fewer entries (``h1`` on a tie) and queues it for dispatch. Two probes that
would add to one bucket in the same cycle are taken one cycle apart, and a
generator that appears twice in one cycle is probed once. A dispatcher takes
up to one queued generator per scoring engine each cycle, from distinct
adjacency banks, while the walk goes on.

A probe takes two cycles. In the first, both candidate rows of every lane
are read and registered. In the second, the lanes are compared with the
rows, and each new generator is given a bucket and written. The new
generators enter the dispatch queue at the end of the second cycle. The
writes of the second stage are forwarded to the probes behind it, so a
generator probed in two consecutive cycles is added and queued once, and a
bucket filled in one cycle is seen as full in the next. A lane held back by
an earlier lane of the same cycle is probed again in the next cycle from
its forwarded rows, and the walk moves on to its next group of slots only
when every lane of the current one has been taken. The second stage waits
while the dispatch queue is full.

The dispatcher picks from a window that holds the two oldest vectors of
new generators. When the window has a free half that no queued vector
takes, the vector of the second probe stage goes there instead of into the
queue, so a generator added in cycle ``t`` can be picked in cycle ``t + 1``.
A generator picked in cycle ``t`` has its adjacency read in cycle ``t + 1``,
or later while the commit holds the banks, and reaches its engine in the
cycle after the read.

The set fills when a probe finds both candidate buckets full, judged in the
second stage on the same forwarded rows as the grant. The walk then
stops, and a sweep visits every generator of the lane in index order, as
many per cycle as the walk probes, and queues each one that is not in the
set. The queue still
dispatches the generators that were in it, so every generator is scored
exactly once in that epoch.

**SPEC-COL-1.** In an epoch without a full set, every generator listed in
the check-to-generator entry of a walked check is scored exactly once, and
no other generator is scored. In an epoch in which the set fills, every
generator of the lane is scored exactly once.

**SPEC-COL-2.** The walked checks are the set bits of the live syndrome
below the check count at the first epoch of a round, and the checks that
the last commit toggled at every other epoch. A slot of a
check-to-generator entry past its count, or naming a generator at or above
the generator count, is ignored. A count above 16 reads all 16 slots.

**SPEC-COL-3.** The hash set is cleared at the start of every epoch and at
every stop, and it is empty whenever a round starts.

**SPEC-COL-4.** The commit's adjacency read has priority over the
dispatcher's, and no two readers address one adjacency bank in one cycle.

The collector trusts the check-to-generator table to be the transpose of
the adjacency table, which the loader does not verify. If it is not, a
generator that is adjacent to a changed check but missing from that check's
entry keeps a stale score and may be flipped, so the decode result and the
second invariant no longer hold. A generator listed but not adjacent is
only rescored. An epoch still ends, every index read stays below the
geometry, and the round still stops at the flip cap, the deadline or when
no positive gain is left, so the lane never hangs and the other lane is not
affected.

On the 1,600-qubit code of use case 1 (``hgp32``), a commit changes three or
four checks with about 40 generator slots between them (about 29 distinct
generators), so the walk of an epoch after a commit takes four to eight
probe cycles and the set does not fill. The first epoch walks about 30
checks and fills the set in most rounds, and its length is then set by the
sweep at four generators per cycle.

BP pre-decoder
--------------

A build with ``HAS_BP`` set runs a layered normalized min-sum pre-decoder in
each lane before SSF. Its hard decision is applied to the frame as a seed,
and SSF then decodes what is left. The arithmetic below is exact, so the
reference model reproduces every posterior.

**SPEC-BP-1.** Posteriors are 8-bit two's complement values kept in
[-127, 127], and check messages have a sign and a 5-bit magnitude. Let
``sat(x) = min(127, max(-127, x))``. At the start of BP every posterior slot
holds ``+BP_PRIOR`` and every check's stored state is zero, so every old
message is zero.

**SPEC-BP-2.** A check of the schedule with edges ``e = 0 .. k-1`` (its
valid port reads in beat order, then port order) and syndrome bit ``y`` (its
live syndrome bit when BP starts) is processed as follows.

1. The old message of edge ``e`` has magnitude ``m2`` when ``e`` equals the
   stored ``idx`` and ``m1`` otherwise, and is negative when
   ``par ^ sgn[e]`` of the stored state is one.
2. ``T_e = sat(L_e - R_e)``, where ``L_e`` is the posterior as read.
   ``a_e = |T_e|`` and ``b_e`` is one when ``T_e < 0``.
3. ``min1`` is the smallest ``a_e``, ``idx`` the lowest edge that holds it,
   and ``min2`` the smallest ``a_e`` over the other edges (127 when
   ``k = 1``).
4. ``par = y ^ b_0 ^ ... ^ b_{k-1}``.
5. ``m1 = min(31, (BP_SCALE * min1) >> 4)`` and likewise ``m2`` from
   ``min2``.
6. The new message of edge ``e`` has magnitude ``m2`` for ``idx`` and ``m1``
   otherwise, and is negative when ``par ^ b_e``. The posterior is written
   back as ``sat(T_e + R_e)``.
7. ``{m1, m2, idx, par, sgn[e] = b_e}`` is stored for the next iteration.

**SPEC-BP-3.** A posterior read at beat ``t`` is written back at beat
``t + 8`` and is seen by reads after that beat. A read of a slot whose
earlier read has not been written back is a schedule fault. Every schedule
that the loader accepts and that causes no fault gives the same result as
processing its checks one by one in the order of their first beat.

**SPEC-BP-4.** An iteration runs the schedule's ``L`` beats and then 8
beats of drain, and iterations never overlap. A check is satisfied when
``y`` equals the XOR of the signs of its posteriors as read. An iteration
has converged when every check was satisfied and no write-back changed the
sign of the posterior it replaced.

**SPEC-BP-5.** BP runs when the build has it, BP_ITERATIONS is above zero
and the lane's ``L`` is above zero. It runs after the zero test of
SPEC-ALG-3 and stops after an iteration that converged, after
BP_ITERATIONS iterations, or when the next iteration may not start. An
iteration starts only if ``E + L + 11 <= DEADLINE - R``, where ``E`` is the
number of cycles since the round's last syndrome beat and ``R`` is the
larger of BP_RESERVE and the guard ``G``, so that an iteration never ends
inside the guard. The status beat reports the iterations run.

**SPEC-BP-6.** A schedule fault abandons BP at once. The lane applies no
seed, runs no SSF and ends the round with stop code BP_FAULT, and ERRORS
bit 6 is set.

**SPEC-BP-7.** After at least one iteration, the seed scans the posterior
slots in slot order (``row * 128 + bank``). Every slot that holds a qubit
and whose posterior is negative seeds that qubit: the qubit's frame bit and
the live and frame syndrome bits of its checks are toggled as one step.
Before each seeded qubit the deadline rule of SPEC-RND-5 is applied, and a
seed cut there ends the round with DEADLINE. A seeded qubit that starts a
new correction beat waits for room for that beat and the status beat.

**SPEC-BP-8.** Seeded qubits are sent as correction beats of their lane
before any SSF beat, four to a beat in seed order. After a complete seed, a
zero live syndrome ends the round with CONVERGED, a FLIP_CAP of zero with
FLIP_CAP and an expired deadline with DEADLINE, and otherwise SSF starts
with a first epoch over the live syndrome after the seed. FLIP_CAP counts
SSF commits only.

Soft measurement reliabilities
------------------------------

The measurement unit turns each ancilla's readout signal into a bit, and it
also knows how far from its threshold the signal fell. A bit read near the
threshold is far more likely to be wrong. In soft mode every syndrome bit of
a round comes with a 4-bit reliability class, from 0 (least reliable) to 15
(most reliable), and BP lets a check whose bit was read poorly pull less on
its qubits than a check read cleanly. The LLR table, which the host writes
from the measurement unit's calibration, maps each class to a magnitude
``lambda`` of 0 to 127 in the units of BP's posteriors. SSF, the window
scores and the frame use the hard bits alone.

The bit of a check enters its check node as one more neighbour, with the
magnitude ``lambda`` of the check's class and the sign of its live bit. In
min-sum this changes only the magnitudes of the check-to-qubit messages.
Each becomes the scaled minimum over the other edges and ``lambda``, which
is the same as limiting both minima of the check to ``lambda`` before the
scaling. The sign is already in the check's parity (step 4 of SPEC-BP-2).
No extrinsic magnitude exceeds 127, so an entry of 127 limits nothing, and a
soft round under the reset table gives the hard messages bit for bit.

The SOFT register selects the mode, and the host writes a shadow copy of the
table and then applies it as a whole, so that a frame never takes a table
half old and half new. Registers, frame layout and timing are given in the
interface document, sections "SOFT", "LLR table" and "Soft frames". A build
without soft (``HAS_SOFT`` = 0, FEATURES bit 3 clear, the lean build)
decodes every frame hard.

**SPEC-SOFT-1.** A round's soft flag is set when SOFT, as latched at its
frame's first accepted beat, is 1 and the frame is not a final readout. In
a build without soft the flag is never set, because a write of 1 to SOFT is
refused (SPEC-SOFT-8).

**SPEC-SOFT-2.** A syndrome frame whose soft flag is set is the hard frame
followed by a soft section. The section holds the classes of the X lane's
checks (the ``mZ`` Z checks) and then those of the Z lane's checks (the
``mX`` X checks), sixteen to a beat in check order, each part padded to
whole beats. The frame has ``ceil(mZ/64) + ceil(mX/64) + ceil(mZ/16) +
ceil(mX/16)`` beats, and a frame of any other length is answered with
FRAMING (SPEC-RND-1). A final-readout frame has no soft section, whatever
SOFT is. The frame format follows the soft flag alone, so a soft frame is
needed even in a round in which BP does not run.

**SPEC-SOFT-3.** In a round whose soft flag is set, BP processes each check
as in SPEC-BP-2 with one change. Let ``lambda`` be the entry of the round's
LLR table for the check's class. After step 3, ``min1`` is replaced by
``min(min1, lambda)`` and ``min2`` by ``min(min2, lambda)``. When ``min1 <
lambda`` the stored ``idx`` still names the first minimum. Otherwise both
minima equal ``lambda``, so ``m1`` equals ``m2`` and ``idx`` has no effect
on any message. Steps 4 to 7, the schedule and its timing (SPEC-BP-3), the
convergence test (SPEC-BP-4), the stop and reserve rules (SPEC-BP-5), the
fault (SPEC-BP-6) and the seed (SPEC-BP-7 and SPEC-BP-8) are unchanged. A
check keeps its class for every iteration of the round, and the frame's
toggles of the live bits do not change it. At ``W = 2`` BP runs on the
newer layer (SPEC-WIN-6), whose classes are the round's own.

**SPEC-SOFT-4.** In a round whose soft flag is clear, BP is exactly
SPEC-BP-1 to SPEC-BP-8, with no limit. A soft round under a table of 127
in every entry gives the same beats, and the same cycles used in its status
beats, as the same round sent hard, when neither round waits for a clear.

**SPEC-SOFT-5.** The classes that BP reads in a soft round are exactly the
classes of that round's own frame, however soon after the frame's last beat
the round starts, and whatever frames came before it: soft or hard rounds,
readouts, frames answered with FRAMING or NO_CODE, and frames decoded under
an earlier code.

**SPEC-SOFT-6.** Frames latch the active table (LLR_TABLE0 to LLR_TABLE3),
which changes only through LLR_APPLY. The apply copies all 16 entries of the
shadow table (LLR_SHADOW0 to LLR_SHADOW3) at once, and the new table is in
force from the cycle in which BVALID is first asserted for the CONTROL
write that carries it. A frame whose first beat is accepted in that cycle
or later latches the new table, and a frame whose first beat was accepted
earlier keeps the old one. A shadow write changes no latched table, and no
frame latches entries of two different applies. Reset sets every entry of
both tables to 127, and a code load changes neither table nor SOFT.

**SPEC-SOFT-7.** A soft round takes no cycle more than the same round sent
hard, when neither round waits for a clear. The write-back delay of
SPEC-BP-3 stays 8 beats, an iteration still takes ``L + 11`` cycles (60 on
the 1,600-qubit code), and no epoch is longer. The deadline and the cycles
used count from the frame's last beat, which in a soft frame is the last
beat of its soft section.

**SPEC-SOFT-8.** ``HAS_SOFT`` = 1 needs ``HAS_BP`` = 1. In a build with
``HAS_SOFT`` = 0, FEATURES bit 3 is clear, a write of 1 to SOFT is answered
with SLVERR and leaves SOFT at 0, and every frame is a hard frame. The
shadow and active tables and LLR_APPLY work there as in a build with soft,
but no round uses them.

Classes in the lanes
~~~~~~~~~~~~~~~~~~~~

The round buffers keep the hard bits alone. The ingest forwards every soft
beat to its lane in the cycle after it accepts it, with the number of the
round buffer that its frame fills and the beat's index within the lane's
part of the section, and the beat crosses the lane border through a
register on each side, like a round start. Each lane holds a class store in
flops, with one fill slot per round buffer and one decode slot of
``MAX_GENS`` classes each. A soft beat writes its sixteen classes into the
fill slot of its frame's buffer, and classes at checks of ``MAX_GENS`` or
above are dropped. When a soft round starts its decode, the lane copies the
fill slot of the round's buffer into the decode slot. BP reads classes from
the decode slot alone, and only in a soft round. The copy is needed because
the ingest releases a buffer at the take, so the next frame into that
buffer refills its slot while the round is decoded.

A soft beat accepted in cycle ``c`` reaches its lane in cycle ``c + 3``. A
round can be taken in cycle ``c + 1`` at the earliest after its last beat
in cycle ``c``, and its start also reaches the lanes in cycle ``c + 3``
(SPEC-RND-9), so the last soft beat of a frame and its round's start can
reach a lane in the same cycle. The copy therefore takes in every soft beat
for the started buffer that has reached the lane, including one that
arrives with the start or still sits in the lane's input register, and BP
reads its first class only after the copy is complete. The next frame into
the same buffer has its first beat accepted in the cycle after the take at
the earliest, and at least two hard beats come before its soft section. Its
first soft beat is therefore accepted at least three cycles after the take
and reaches the lane at least four cycles after the start, too late to
enter the copy. Bound assertions check that no fill-slot write for the started
buffer is left behind the copy, and that BP reads the decode slot only in a
soft round.

A frame answered with FRAMING or NO_CODE can leave the fill slot of its
buffer partly written. Its round is not decoded, so nothing reads the slot,
and the next soft frame into that buffer writes every class below both
lanes' check counts before its round starts. A hard round and a readout
make no copy and read no class. The class store is data, so neither reset
nor a code load clears it, and a code loaded after a larger one still reads
no stale class.

Final readouts
~~~~~~~~~~~~~~

A final-readout frame has no soft section, and its round's soft flag is
clear whatever SOFT is, so the readout is decoded with hard messages and
reads no class. Reliabilities of the data-qubit readings would enter BP as
per-qubit priors in the posterior store, which is ordered by the host's
placement rather than by qubit. Moving up to 2,048 classes from qubit order
into slot order at each readout would need a permutation network in each
lane. Soft readout of the data qubits is therefore a limit of this
specification.

Rounds and timing
-----------------

**SPEC-RND-1.** Frames are checked against the committed geometry. A frame
of the wrong length, or a final-readout frame in a build without the readout
decoder, is answered with two status beats with stop code FRAMING. A frame
that arrives with no valid code is answered with stop code NO_CODE. Neither
changes the frame, and both keep their place in the order of rounds.

**SPEC-RND-2.** Two round buffers hold one round ahead of the one being
decoded. A frame is held off only at its first beat, and a frame held off by
full buffers is counted once as an overrun.

**SPEC-RND-3.** The per-round parameters are latched at a frame's first
accepted beat.

**SPEC-RND-4.** Both lanes start a round in the same cycle, only once both
have finished the previous round and are clean: no valid selector entry, no
collector work and no engine result in flight.

**SPEC-RND-5.** The deadline counts from the cycle after the round's last
syndrome beat. A lane starts a commit only while fewer than ``D - G`` cycles
have passed, where ``D`` is DEADLINE and ``G`` the guard in FEATURES. A
commit that has started completes, and a selection whose commit has not
started is discarded. With an unstalled output, the last status beat of a
round that starts before ``D - G`` cycles have passed is presented at most
``D`` cycles after its last syndrome beat. A round that waits in its buffer
past that point stops when it starts, and its status beats follow those of
the round ahead of it.

**SPEC-RND-6.** A round whose live syndrome is zero at its start is answered
within 40 cycles of its last syndrome beat when the block is idle and the
output is not stalled.

**SPEC-RND-7.** Every stop clears the lane's selector, collector and hash
state and drops engine results in flight, so nothing of one round affects
the next except the frame.

**SPEC-RND-8.** FRAME_CLEAR takes effect between rounds: after every round
whose first beat was accepted before the command and before any later one.
A frame whose first beat is accepted in the cycle in which BVALID is first
asserted for the FRAME_CLEAR write, or later, comes after the clear.

**SPEC-RND-9.** Each lane is a block of its own, and every signal between a
lane and the shared units passes one register on each side of its border.
A lane therefore sees a round ``BOL_BORDER_IN`` (2) cycles after the shared
units start it, and its beats reach its output FIFO ``BOL_BORDER_OUT`` (2)
cycles after it pushes them, so every round and every readout takes 4 cycles
longer than a lane alone would. A round that waits in the round buffer
while the lanes decode the one before starts 4 cycles after both lanes have
finished, because the lanes' idle flags cross the border before the start
does. The lane's deadline counter starts ``BOL_BORDER_IN`` cycles ahead,
and the guard ``G`` includes ``BOL_BORDER_OUT``, so SPEC-RND-5 holds at the
ports. No epoch of the decode is longer for the border.

Output
------

**SPEC-OUT-1.** Each commit starts a new correction beat of its lane and
lists its qubits in support-slot order, four to a beat. Within a lane, beats
follow the order of the frame toggles. The two lanes' correction beats may
interleave.

**SPEC-OUT-2.** After all correction beats of a round come the X status beat
and then the Z status beat with ``tlast``, with the fields of the interface
document. After a final readout the parity beats follow the Z status beat
and the last of them carries ``tlast`` (SPEC-RO-4).

**SPEC-OUT-3.** A commit starts only when its lane's output FIFO has room
for its beats and its status beat. A stall never loses, duplicates or
reorders a beat.

**SPEC-OUT-4.** Each lane counts the free entries of its own output FIFO,
starting from the FIFO's depth after reset. A beat takes an entry when the
lane pushes it, and an entry comes back to the count when the beat leaves
the FIFO, a border round trip later, so the count never lets a beat reach a
full FIFO. The FIFO holds ``BOL_COR_FIFO_DEPTH`` (36) beats, the 32 that it
held before the border and 4 more for the entries still on their way back
to the count.

Host port
---------

**SPEC-HOST-1.** The registers, their reset values and access, and the
commands behave as the interface document's register map says.

**SPEC-HOST-2.** The error flags are sticky until written with one, and the
interrupt is high while an enabled flag is set.

**SPEC-HOST-3.** The counters count rounds, overruns, deadline stops per
lane, framing errors, no-code rounds, readouts and readout-limit stops per
lane, and are cleared together.

Reset
-----

**SPEC-RST-1.** The block has one clock domain, so reset always applies to
all of it. No port accepts a transfer while reset is asserted or in the
first three cycles in which ``rst_n`` is high, and every valid output is low
then.

**SPEC-RST-2.** Reset returns control state and registers to their reset
values, drops every transfer and round in flight, and clears CODE_VALID.
Tables, frame and syndromes keep whatever they held and are cleared by the
next load.

**SPEC-RST-3.** From the fourth cycle in which ``rst_n`` is high, every port
may accept a transfer, which is then handled normally. A transfer offered
earlier waits for its ready.

**SPEC-RST-4.** Reset reaches each block through a register of that block.
The lanes leave reset in the third cycle in which ``rst_n`` is high and the
shared units in the fourth, so every flag that crosses a lane border holds
its reset value (a lane busy, no request, no room) when the shared units
start. A reset of one cycle resets the whole block.

Final readout
-------------

A final-readout frame carries the measured data qubits of both lanes at the
end of a memory experiment, and the block answers it with the parities of
the code's logical operators. For each lane the readout decoder forms ``d =
data XOR frame``, the measured data with the lane's Pauli frame applied. It
walks ``d`` through the qubit-to-check table to get the residual syndrome
``H d``, and in the same walk it sums the logical-mask rows of the set bits
of ``d`` into a parity register, so that the register holds ``P = L d``. The
lane then decodes the residual syndrome like a round. Every qubit that this
decode toggles in the frame also adds its mask row to ``P``, so ``P`` ends as
the parities of the corrected data. The block sends the two status beats,
then the parity beats of both lanes, and then clears the frame.

The walk
~~~~~~~~

A real readout holds a random stabilizer, so about half the bits of ``d``
are set. The walk therefore reads eight qubits per cycle whatever the data:
row ``r`` of the eight banks of the qubit-to-check and logical-mask tables
(bank ``q mod 8``) holds qubits ``8r`` to ``8r+7``. The frame is applied in
the cycle after the readout leaves its round buffer, and the walk then takes
``ceil(n/8)`` cycles. Each row's check lists come from the lane's
qubit-to-check table across the lane border and back, and the check toggles
of the row (up to 64) reach the residual syndrome through a pipeline of 9
cycles, after which the round start takes 2 more cycles to reach the lanes,
so ``P_WALK = 11``. The lanes therefore start the decode 211 cycles after
the readout leaves its round buffer on the 1,600-qubit code, and 267 cycles
at 2,048 qubits.

The walk and the BP seed share the qubit-to-check banks. They never meet,
since the walk runs while both lanes are idle.

The decode
~~~~~~~~~~

The residual is decoded exactly as a round: BP as the BP registers say, then
SSF, under the stop rules of SPEC-ALG-3 and SPEC-BP-5. READOUT_LIMIT takes
the place of DEADLINE everywhere, in the guard of SPEC-RND-5 and in BP's
reserve rule alike. Its cycles count from the readout frame's last beat, so
the walk and any wait in the round buffer are part of them. The corrections
of the decode are sent as correction beats, as in a round.

Each lane passes the qubits of its frame toggles (a commit gives up to
eight, a seeded qubit one) through a queue of twelve toggles, deep enough
for the toggles still crossing the lane border when the queue shows no
room. The queue adds
the mask row of one qubit per mask bank per cycle, so a seeded qubit or a
commit spread over the banks takes one cycle and a commit of eight qubits in
one bank takes eight. While more than one toggle waits, the lane holds its
next seed or commit, as it does when the output is full. A lane's commits
are an epoch apart and its seeds come at most one per cycle, so the queue
keeps up with the lane and does not slow the decode.

Parity beats
~~~~~~~~~~~~

The number of logical operators per lane, ``k``, is the NUM_LOGICALS
geometry register, and the build limit ``MAX_LOGICALS`` is 256 in the full
build and 64 in the layout build. Mask word ``w`` of a qubit holds its
membership in operators ``64w`` to ``64w+63``, and words that the host does
not write are zero. Each lane returns ``ceil(k/64)`` parity beats. Formats
and addresses are in the interface document.

The parity beats are sent only after both lanes have pushed their status
beats, their toggle queues are empty and the last mask row has reached
``P``. The frame and frame syndrome of both lanes are cleared in the cycle
after the last parity beat is handed to the output, ERRORS bit 7
(READOUT_DONE) is set, and the next round can start in the fifth cycle
after the clear. With ``k = 0`` there is no parity beat, and the clear
follows the lanes' status beats.

Latency and the gap after a readout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==========================================  ====================================
Step                                        Cycles
==========================================  ====================================
Walk, from the round buffer to the decode   ``ceil(n/8) + P_WALK``
Decode of the residual                      as a round, and stopped by
                                            READOUT_LIMIT less the guard ``G``
Tail, from the later status beat to the     at most 10 (the last commit's
first parity beat                           toggles and the parity pipeline)
Parity beats                                ``2 * ceil(k/64)``, one per cycle
==========================================  ====================================

The readout's tail constant is ``R = 16``. With the correction port not
stalled, a readout's last parity beat is handed to the output within
``READOUT_LIMIT + R`` cycles of its last beat. The bound holds when the
lanes start the decode before ``READOUT_LIMIT - G`` cycles have passed, so
set READOUT_LIMIT to at least the walk, the wait in the buffer and ``G``
together.

Rounds sent during a readout wait in the round buffers, and their deadlines
run while they wait. The clear follows the last parity beat by one cycle,
and a round can start in the fifth cycle after the clear, so a round whose
last beat arrives at least ``READOUT_LIMIT + R + 6`` cycles after the
readout's last beat starts with its whole deadline. With the reset value of
READOUT_LIMIT (8,000) that gap is 8,022 cycles, about 15 µs. To shorten
it, lower READOUT_LIMIT to the walk plus the decode time that your code
needs.

A readout that reaches its limit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A lane that reaches READOUT_LIMIT stops as a round stops at its deadline: a
started commit or seeded qubit completes and a pending selection is
discarded. Its status beat carries stop code READOUT_LIMIT, ERRORS bit 8 is
set and READOUT_LIMIT_STOPS counts the lane. The parity beats are still
sent, and they hold the parities of the data corrected by the flips made
before the limit. A limit shorter than the walk lets the walk finish, and
the lanes then stop at once with READOUT_LIMIT (or ZERO for a zero residual)
and return ``P = L d``.

**SPEC-RO-1.** For each lane, the decode of a final readout starts from the
live syndrome ``H d``, where ``d`` is the measured data XOR the lane's frame
when the readout leaves its round buffer, and ``H`` is the lane's
qubit-to-check table. Data bits at or above ``n`` are ignored.

**SPEC-RO-2.** The lanes start the decode ``ceil(n/8) + P_WALK`` cycles after
the readout leaves its round buffer, whatever the data.

**SPEC-RO-3.** The decode follows the rules of a round with READOUT_LIMIT in
place of DEADLINE, counted from the readout frame's last beat, and stop code
READOUT_LIMIT in place of DEADLINE.

**SPEC-RO-4.** Each lane returns ``ceil(k/64)`` parity beats. Bit ``i`` of beat
``j`` is the parity of operator ``64j + i`` over ``d`` XOR every qubit that
the decode toggled in the lane's frame, and bits at operators ``k`` and above
are zero. The X lane's beats come first, after the Z status beat, and the
last beat of the round carries ``tlast``.

**SPEC-RO-5.** ``MAX_LOGICALS`` is a build parameter, a multiple of 64 from
64 to 256, and 256 in the full build. A code with more than ``MAX_LOGICALS``
operators, or a mask bit at an operator at or above ``k``, is refused by the
loader.

**SPEC-RO-6.** The frame and frame syndrome of both lanes are cleared after
the readout's last parity beat is handed to the output, and no round starts
before the clear.

**SPEC-RO-7.** With an unstalled output, and with the decode started before
``READOUT_LIMIT - G`` cycles have passed, the last parity beat is handed to
the output within ``READOUT_LIMIT + R`` cycles of the readout's last beat,
and a round whose last beat arrives ``READOUT_LIMIT + R + 6`` or more cycles
after it starts with its whole deadline.
