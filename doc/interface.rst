Bollard-SSF interface
=====================

Bollard-SSF has one clock (``clk``, 533 MHz) and one synchronous active-low
reset (``rst_n``). Software loads a quantum LDPC code through the table port,
the measurement unit streams rounds of syndromes into the syndrome port, and
the block streams back, for every round, the qubits that the Pauli frame
flipped and one status beat per lane. At the end of a shot the measurement
unit sends a final readout of the data qubits, and the block answers it
with the parities of the code's logical operators. In soft mode each
round's frame also carries a reliability class for every syndrome bit,
which BP uses. This document specifies everything that can be seen at the
ports. The algorithm itself is stated in the specification (section
"Decoding algorithm").

The X lane corrects X errors. Its generators are the X generators and its
checks are the Z checks. The Z lane is the same with X and Z exchanged. In
this document ``n`` is the number of qubits, ``mX`` the number of X
generators, ``mZ`` the number of Z generators and ``k`` the number of
logical operators per lane, as written to the geometry registers.

Build parameters
----------------

==================  ==========  =============================================
Parameter           Values      Meaning
==================  ==========  =============================================
``MAX_QUBITS``      up to 2048  Largest ``n`` the tables hold
``MAX_GENS``        up to 1024  Largest ``mX`` and ``mZ`` the tables hold
``NUM_ENGINES``     1, 2, 4     Scoring engines per lane
``HAS_BP``          0, 1        BP pre-decoder present. ``MAX_QUBITS`` must
                                then be a multiple of 128.
``HAS_READOUT``     0, 1        Readout decoder present
``HAS_WINDOW``      0, 1        Window decoding present, so that WINDOW
                                accepts ``W = 2``
``HAS_SOFT``        0, 1        Soft measurement reliabilities present, so
                                that SOFT accepts 1. Needs ``HAS_BP``.
``MAX_LOGICALS``    64, 128,    Largest ``k`` the logical mask table holds
                    192, 256    (used only with ``HAS_READOUT``)
``AXI_ID_W``        1 to 8      Width of the AXI4 ID signals
==================  ==========  =============================================

The FEATURES and SIZE registers report these values, so a driver can adapt
to the build it finds.

Ports
-----

=========================  ====  =========  ====================================
Port                       Dir   Width      Description
=========================  ====  =========  ====================================
``clk``                    in    1          Clock
``rst_n``                  in    1          Synchronous reset, active low
``s_axil_aw*``             in    8          AXI4-Lite write address
``s_axil_w*``              in    32, 4      AXI4-Lite write data and strobes
``s_axil_b*``              out   2          AXI4-Lite write response
``s_axil_ar*``             in    8          AXI4-Lite read address
``s_axil_r*``              out   32, 2      AXI4-Lite read data and response
``s_axi_aw*``              in    see below  AXI4 table write address
``s_axi_w*``               in    64, 8      AXI4 table write data and strobes
``s_axi_b*``               out   2          AXI4 table write response
``s_axis_syn_tdata``       in    64         Syndrome stream data, and the
                                            classes of a soft frame
``s_axis_syn_tlast``       in    1          Last beat of a frame
``s_axis_syn_tuser``       in    1          Final-readout flag, sampled on the
                                            first beat of a frame
``s_axis_syn_tvalid``      in    1
``s_axis_syn_tready``      out   1
``m_axis_cor_tdata``       out   64         Correction stream data
``m_axis_cor_tlast``       out   1          Last beat of a round
``m_axis_cor_tuser``       out   3          Beat kind (bits 1:0) and lane (bit 2)
``m_axis_cor_tvalid``      out   1
``m_axis_cor_tready``      in    1
``irq``                    out   1          Interrupt, level, active high
=========================  ====  =========  ====================================

The AXI4 write port has ``s_axi_awid``, ``s_axi_awaddr`` (21 bits),
``s_axi_awlen``, ``s_axi_awsize``, ``s_axi_awburst``, ``s_axi_awvalid``,
``s_axi_awready``, ``s_axi_wdata``, ``s_axi_wstrb``, ``s_axi_wlast``,
``s_axi_wvalid``, ``s_axi_wready``, ``s_axi_bid``, ``s_axi_bresp``,
``s_axi_bvalid`` and ``s_axi_bready``. It has no read channels. Lock, cache,
protection, QoS and region signals are not present, and the interconnect
should drop them.

All four interfaces follow the usual AXI rules: a transfer happens in a
cycle where valid and ready are both high, and a source must hold valid and
its payload until the transfer.

Reset
-----

The block has one clock domain, so a reset always applies to the whole
block. While ``rst_n`` is low, every ready output (``s_axil_awready``,
``s_axil_wready``, ``s_axil_arready``, ``s_axi_awready``, ``s_axi_wready``,
``s_axis_syn_tready``) and every valid output (``s_axil_bvalid``,
``s_axil_rvalid``, ``s_axi_bvalid``, ``m_axis_cor_tvalid``) is low, so no port
accepts or presents a transfer while the logic behind it is in reset. A
transfer that was in progress when reset was asserted is lost, and the
master must not expect a response for it.

Reset returns every register to the reset value given in the register map,
empties both round buffers and the output FIFOs, abandons any partial frame,
table burst or round, and clears CODE_VALID. The tables, the Pauli frame and
the syndromes are not reset. They are cleared by the next code load, which
software must perform before any round can be decoded.

Counting the first cycle in which ``rst_n`` is high as cycle 1, the lanes
leave reset in cycle 3 and the shared units in cycle 4. Every ready and
valid output stays low until then, so every port may accept a transfer from
cycle 4. A transfer offered earlier is accepted once its ready rises, and
handled normally. A reset of one cycle is enough.

Registers
---------

The AXI4-Lite port is 32 bits wide with byte addresses. Reads of addresses
that are not in the table below, including addresses that are not 4-byte
aligned, return zero with SLVERR. Writes to them are
ignored and answered with SLVERR. Writes to read-only registers are ignored
and answered with OKAY. Byte strobes apply to every writable register. Bits
outside a register's fields read as 0 and are ignored on write.

The port accepts the write address and write data in either order and
answers with one write response per write. A read and a write can be in
progress at the same time. A read accepted in the cycle in which BVALID is
first asserted for a write, or later, returns the new value, and one
accepted earlier returns the old value.

========  ===================  ======  ============  ===============================
Address   Name                 Access  Reset         Fields
========  ===================  ======  ============  ===============================
0x00      ID                   RO      0x424F4C01    Build identifier
0x04      FEATURES             RO      build         Bit 0 BP present, bit 1 readout
                                                     present, bit 2 window present,
                                                     bit 3 soft present,
                                                     bits 6:4 engines per
                                                     lane, bits 15:8 deadline guard
                                                     ``G`` in cycles, bits 24:16
                                                     ``MAX_LOGICALS`` (0 without
                                                     readout)
0x08      SIZE                 RO      build         Bits 11:0 ``MAX_QUBITS``,
                                                     bits 27:16 ``MAX_GENS``
0x10      CONTROL              WO      0             Commands, see below. Reads 0.
0x14      STATUS               RO      0             See below
0x18      VIOLATION            RO      0             First table violation, see below
0x20      FLIP_CAP             RW      1024          Bits 10:0, flips per lane and
                                                     round
0x24      DEADLINE             RW      1000          Bits 15:0, cycles from the last
                                                     syndrome beat
0x28      BP_ITERATIONS        RW      8             Bits 4:0. A value above 16 is
                                                     stored as 16.
0x2C      BP_SCALE             RW      12            Bits 3:0, scaling factor in
                                                     sixteenths
0x30      BP_PRIOR             RW      16            Bits 6:0, prior magnitude
0x34      BP_RESERVE           RW      300           Bits 15:0, cycles kept for seed
                                                     and SSF
0x38      READOUT_LIMIT        RW      8000          Bits 15:0, cycles for a final
                                                     readout
0x3C      NUM_LOGICALS         RW      0             Bits 8:0, ``k``
0x40      NUM_QUBITS           RW      0             Bits 11:0, ``n``
0x44      X_GENERATORS         RW      0             Bits 10:0, ``mX``
0x48      Z_GENERATORS         RW      0             Bits 10:0, ``mZ``
0x4C      BP_BEATS             RW      0             Bits 8:0 X lane, bits 24:16 Z
                                                     lane: schedule beats ``L``
0x50      ROUNDS               RO      0             Frames accepted
0x54      OVERRUNS             RO      0             Frames held off by full buffers
0x58      DEADLINE_STOPS       RO      0             Lane rounds stopped by the
                                                     deadline, counted per lane
0x5C      FRAMING_ERRORS       RO      0             Frames answered as framing
                                                     errors
0x60      NO_CODE_ROUNDS       RO      0             Frames answered with no valid
                                                     code
0x64      READOUTS             RO      0             Readouts whose parity beats
                                                     were all handed to the output
0x68      READOUT_LIMIT_STOPS  RO      0             Lane readouts stopped by the
                                                     readout limit, counted per
                                                     lane
0x70      ERRORS               RW1C    0             Sticky error flags, see below
0x74      IRQ_ENABLE           RW      0             Bits 8:0, one per ERRORS bit
0x78      WINDOW               RW      0x00010001    Bits 1:0 pending ``W``, bits
                                                     17:16 effective ``W``, see
                                                     below
0x7C      SOFT                 RW      0             Bit 0, soft frames and BP
                                                     limits, see below
0x80      LLR_SHADOW0          RW      0x7F7F7F7F    Shadow LLR entries 0 to 3,
                                                     see below
0x84      LLR_SHADOW1          RW      0x7F7F7F7F    Shadow LLR entries 4 to 7
0x88      LLR_SHADOW2          RW      0x7F7F7F7F    Shadow LLR entries 8 to 11
0x8C      LLR_SHADOW3          RW      0x7F7F7F7F    Shadow LLR entries 12 to 15
0x90      LLR_TABLE0           RO      0x7F7F7F7F    Active LLR entries 0 to 3
0x94      LLR_TABLE1           RO      0x7F7F7F7F    Active LLR entries 4 to 7
0x98      LLR_TABLE2           RO      0x7F7F7F7F    Active LLR entries 8 to 11
0x9C      LLR_TABLE3           RO      0x7F7F7F7F    Active LLR entries 12 to 15
========  ===================  ======  ============  ===============================

The counters are 32 bits wide and wrap. COUNTER_CLEAR zeroes all seven in
the same cycle. An event in that cycle is lost. A readout is counted in
READOUTS, and sets ERRORS bit 7, when its last parity beat has been handed
to the correction output.

The BP and readout registers, SOFT and both LLR tables are present in every
build and latched with every round, but a build without those units does
not use them. A build without soft keeps SOFT at 0 (section "SOFT").
NUM_LOGICALS is stored in every build and only checked at commit in a build
with readout.

The geometry registers (NUM_QUBITS, X_GENERATORS, Z_GENERATORS, BP_BEATS
and NUM_LOGICALS) are writable only in load mode before the first table
word of the load has been accepted, and not while a commit is being
evaluated. Any other write to them is ignored and answered with SLVERR. A
table word answered with SLVERR still counts as the first word. Because
every table word is checked against the geometry as it arrives, a later
change would leave words unchecked, so you must request a new load to
change the geometry.

CONTROL
~~~~~~~

Writing a one to a bit issues the command. Writing zero does nothing. When
a write sets more than one of bits 0 to 2, only the lowest of them takes
effect. COUNTER_CLEAR and LLR_APPLY act together with any other bit.

===  ===============  ==========================================================
Bit  Name             Command
===  ===============  ==========================================================
0    LOAD_REQUEST     Start a code load (section "Loading a code"). Also
                      accepted in load mode, where it starts the clear again.
                      Ignored while a load is pending or the clear runs.
                      During a commit evaluation it waits for the verdict.
                      It replaces a pending frame clear, since the load
                      clears the frame as well.
1    LOAD_COMMIT      End a load. Ignored outside load mode.
2    FRAME_CLEAR      Clear the Pauli frame of both lanes between rounds
                      (section "Clearing the frame"). Ignored while a load is
                      pending, clearing or in load mode.
3    COUNTER_CLEAR    Zero the seven counters
4    LLR_APPLY        Copy the whole shadow LLR table into the active table
                      (section "LLR table"). Acts in every state, load mode
                      included.
===  ===============  ==========================================================

STATUS
~~~~~~

===  ==================  =======================================================
Bit  Name                Meaning
===  ==================  =======================================================
0    LOAD_PENDING        A load was requested and waits for the block to be idle
1    CLEAR_BUSY          The load clear is running
2    LOAD_MODE           Tables and geometry may be written
3    CODE_VALID          A committed code is in use
4    FRAME_CLEAR_BUSY    A frame clear waits for the block to be idle
5    COMMIT_REFUSED      The last LOAD_COMMIT was refused
6    IDLE                No partial frame, both round buffers empty, both lanes
                         idle
7    UNWRITTEN           The last refused commit found an entry below the
                         geometry that was never written
8    BAD_GEOMETRY        The last refused commit found a geometry register of
                         zero or above the build maximum, in a build with BP
                         a BP_BEATS field above 256, or in a build with
                         readout NUM_LOGICALS above ``MAX_LOGICALS``
9    VIOLATION           A table violation is recorded (VIOLATION bit 31)
===  ==================  =======================================================

Bits 5, 7 and 8 are cleared by the next LOAD_REQUEST and by an accepted
commit. A commit refused for its geometry is not evaluated further, so it
reports BAD_GEOMETRY with UNWRITTEN clear.

VIOLATION
~~~~~~~~~

The register holds the first limit violation found since the last load
clear. Later violations do not change it. It is cleared by the load clear.

=======  ========  =============================================================
Bits     Name      Meaning
=======  ========  =============================================================
31       VALID     A violation is recorded
30       LANE      0 for the X lane, 1 for the Z lane
29:28    TABLE     0 generator, 1 check, 2 qubit, 3 extended
27:24    KIND      See the table below
23:20    DETAIL    The rule within PLACEMENT and SCHEDULE, otherwise 0
19:18    SUB       Sub-table of the extended table, otherwise 0
15:0     ENTRY     Entry index within the table or sub-table
=======  ========  =============================================================

When one entry breaks several rules, KIND is the lowest kind number among
them, and within PLACEMENT or SCHEDULE, DETAIL is the lowest detail.

====  ================  ========================================================
Kind  Name              Rule broken
====  ================  ========================================================
1     WEIGHT            Generator weight is 0 or above 8
2     ADJ_COUNT         Generator has more than 16 adjacent checks
3     QUBIT_INDEX       A qubit slot below the weight holds an index ``>= n``
4     CHECK_INDEX       A check index below the count is ``>=`` the lane's check
                        count (generator and qubit tables)
5     MASK              An adjacency mask below the count is zero or has a bit
                        at or above the weight
6     QUBIT_DEGREE      A qubit slot of a generator appears in more than 8 of
                        its adjacency masks
7     GENS_COUNT        A check lists more than 16 generators
8     GEN_INDEX         A generator index below the count is ``>=`` the lane's
                        generator count
9     CHECKS_COUNT      A qubit lists more than 8 checks
10    ENTRY_RANGE       The entry index is ``>=`` the geometry for its table
11    WORD_ORDER        A word other than word 0 does not continue the entry
                        being assembled
12    ADJ_ORDER         The check indices below the count of a generator's
                        adjacency are not strictly ascending
13    PLACEMENT         The BP placement breaks a commit rule (section "BP
                        commit checks")
14    SCHEDULE          The BP schedule breaks a rule (section "BP commit
                        checks"), or a valid port of a schedule word names a
                        row ``>= MAX_QUBITS / 128`` (detail 9)
15    LOGICAL           A logical mask word has a bit set at an operator
                        ``>= k``
====  ================  ========================================================

For the extended table, kind 3 (QUBIT_INDEX) means a valid placement word
names a qubit ``>= n``, kind 4 (CHECK_INDEX) means a schedule word with its
first flag set names a check ``>=`` the lane's check count, and kind 10
(ENTRY_RANGE) means a logical mask word belongs to a qubit ``>= n``.

ERRORS and the interrupt
~~~~~~~~~~~~~~~~~~~~~~~~

Each bit is set by its event and stays set until software writes a one to
it. ``irq`` is high while any bit of ERRORS is set together with the same
bit of IRQ_ENABLE. An event in the cycle of the clearing write sets the bit
again.

===  =================  ========================================================
Bit  Name               Event
===  =================  ========================================================
0    OVERRUN            A frame was held off because both buffers were full
1    FRAMING            A frame was answered as a framing error
2    VIOLATION          A table violation was recorded
3    COMMIT_REFUSED     A LOAD_COMMIT was refused
4    DEADLINE           A lane stopped a round at the deadline
5    NO_CODE            A frame arrived with no valid code and was answered
6    BP_FAULT           A lane ended a round with a BP schedule fault
7    READOUT_DONE       The last parity beat of a readout was handed to the
                        output. This is an event, not an error, so that you
                        can take an interrupt per readout.
8    READOUT_LIMIT      A lane stopped a readout at the readout limit
===  =================  ========================================================

WINDOW
~~~~~~

WINDOW sets ``W``, the number of rounds over which the lanes decode
(specification, section "Window decoding"). ``W = 1`` is single-shot
decoding, and ``W = 2`` decodes each round together with the last decoded
round.

=====  =========  ==============================================================
Bits   Name       Meaning
=====  =========  ==============================================================
1:0    PENDING    The last ``W`` accepted, 1 or 2
17:16  EFFECTIVE  The ``W`` that the lanes decode with, 1 or 2. Read-only.
=====  =========  ==============================================================

A write with byte strobe 0 set takes PENDING from bits 1:0 and ignores the
other bits. The value 1, and the value 2 in a build with the window
(FEATURES bit 2), are accepted with OKAY. Any other value, and 2 in a build
without the window, is answered with SLVERR and leaves the register
unchanged. A write without byte strobe 0 changes nothing and is answered
with OKAY. Reset sets both fields to 1.

A written ``W`` stays pending until the next frame clear, which is one of
the following:

- the clear of a code load,
- the FRAME_CLEAR command,
- the clear at the end of a decoded final readout.

The clear copies PENDING to EFFECTIVE, and every round that starts after
it is decoded by both lanes with the new ``W``. Rounds that start before it
keep the old one, so a new ``W`` never applies to part of a shot. A final
readout is always decoded with ``W = 1``, whatever EFFECTIVE shows.

A frame answered with FRAMING or NO_CODE clears nothing, even when it
carries the final-readout flag. The pending ``W`` then stays pending, and
the lanes keep their frame and the syndromes of their last rounds. When the
readout frame of a shot is refused in this way, you should end the shot
with FRAME_CLEAR, which also applies the pending ``W``.

To change ``W`` between shots, write WINDOW before the shot's final readout
ends or before you write FRAME_CLEAR, and read EFFECTIVE to see that it has
been applied.

SOFT
~~~~

SOFT turns on soft measurement reliabilities (specification, section "Soft
measurement reliabilities"). While it is 1, every syndrome frame carries a
soft section (section "Soft frames") and BP limits the messages of each
check by the LLR table entry of its class.

=====  ======  =================================================================
Bits   Name    Meaning
=====  ======  =================================================================
0      SOFT    Syndrome frames are soft
31:1           Read as 0
=====  ======  =================================================================

A write with byte strobe 0 set takes SOFT from bit 0 and ignores the other
bits. Writing 0 is always accepted with OKAY. Writing 1 is accepted with
OKAY in a build with soft (FEATURES bit 3) and answered with SLVERR in a
build without it, where SOFT stays 0. A write without byte strobe 0 changes
nothing and is answered with OKAY. Reset sets SOFT to 0, and a code load
does not change it.

SOFT is a per-round parameter and takes effect as section "Buffering and
flow control" says. The value latched with a frame's first beat sets the
frame's expected length and its round's soft flag, so a frame still being
received when SOFT is written keeps its old length. To switch the
measurement unit between hard and soft frames, write SOFT while no frame is
being sent, and wait for the write response before you send the first frame
of the new kind, or that frame is answered with FRAMING.

A final-readout frame is never soft. Its round's soft flag is clear
whatever SOFT is, so the readout is decoded with hard messages.

LLR table
~~~~~~~~~

The LLR table maps each of the 16 reliability classes to a magnitude
``lambda`` from 0 to 127 in the units of BP's posteriors. An entry of 127
limits nothing, so a soft round under the reset table is decoded exactly as
the same round sent hard. An entry of 0 makes every message of a check of
that class zero, so such a check does not pull on its qubits at all.

There are two copies of the table. Software writes the shadow table
(LLR_SHADOW0 to LLR_SHADOW3) and then writes CONTROL with LLR_APPLY, which
copies all 16 shadow entries into the active table (LLR_TABLE0 to
LLR_TABLE3) in one cycle. Frames latch the active table with their first
beat, so a recalibration spread over several register writes never reaches
a round half old and half new. Both copies have the same layout. Register
``r`` (0 to 3) holds entries ``4r`` to ``4r+3``:

==============  ===============  ===============================================
Bits            Field            Meaning
==============  ===============  ===============================================
6:0             Entry ``4r``     ``lambda`` of class ``4r``
14:8            Entry ``4r+1``   ``lambda`` of class ``4r+1``
22:16           Entry ``4r+2``   ``lambda`` of class ``4r+2``
30:24           Entry ``4r+3``   ``lambda`` of class ``4r+3``
7, 15, 23, 31                    Read as 0, ignored on write
==============  ===============  ===============================================

Byte strobe ``j`` of a shadow write writes entry ``4r+j`` alone. The active
table is read-only, and writes to it are ignored and answered with OKAY.
Reset sets every entry of both copies to 127, and a code load changes
neither.

The apply takes effect like a write to a per-round parameter (section
"Buffering and flow control"), from the cycle in which BVALID is first
asserted for the CONTROL write that carries it. A frame whose first beat is
accepted in that cycle therefore latches the new table. The apply copies
the shadow table as it stands in that cycle, so every shadow write answered
before the CONTROL write is part of the copy, and a shadow write reaches no
frame before the next apply. A read of LLR_TABLE0 to LLR_TABLE3 accepted in
the cycle of the apply returns the new table, as for any register write.

Both copies and LLR_APPLY work in every build, but a build without soft
decodes every frame hard and uses neither.

Loading a code
--------------

A code is loaded in a fixed sequence:

1. Software writes LOAD_REQUEST. LOAD_PENDING is set, STATUS bits 5, 7
   and 8 are cleared, and the syndrome port stops accepting new frames. A
   frame whose first beat has been accepted counts as accepted: it is
   received to its end, decoded with the old code and answered, like every
   round already buffered.
2. When no frame is partly received, both round buffers are empty and both
   lanes are idle, LOAD_PENDING falls, CODE_VALID is cleared and CLEAR_BUSY
   is set. The clear zeroes every table entry of both lanes, the logical
   mask table, the Pauli frame, both syndromes, every record of which
   entries were written, and the VIOLATION register. ``s_axi_awready`` is low while it runs and
   until LOAD_MODE is set. It takes ``max(MAX_QUBITS, MAX_GENS)`` cycles and
   a few more.
3. CLEAR_BUSY falls and LOAD_MODE is set in the same cycle. Software
   writes the geometry registers, then the tables through the AXI4 port.
4. Software writes LOAD_COMMIT. The block then refuses the commit if a
   geometry register is zero or above the build maximum, or NUM_LOGICALS is
   above ``MAX_LOGICALS`` in a build with readout (BAD_GEOMETRY), if a
   violation is recorded, or if any entry below the geometry, in any of the
   three tables of either lane, was never written (UNWRITTEN). In a
   build with BP it also runs the BP commit checks of both lanes, and a
   violation they find is recorded and refuses the commit. A refused
   commit sets COMMIT_REFUSED and ERRORS bit 3 and leaves the block in load
   mode. Software can write the missing entries and commit again. A
   recorded violation can only be removed by a new LOAD_REQUEST.
   COMMIT_REFUSED and UNWRITTEN keep the verdict of the earlier commit
   while the next one is evaluated, so STATUS alone does not tell the two
   apart. To commit again after a refusal, software clears ERRORS bit 3,
   writes LOAD_COMMIT and waits for CODE_VALID or for ERRORS bit 3. An
   accepted commit sets CODE_VALID and clears LOAD_MODE in the same cycle,
   and the syndrome port accepts frames again.

While a commit is evaluated, ``s_axi_wready`` is low. Table words that
arrive after load mode has ended are answered with SLVERR and dropped.

Because the clear runs before any table write is accepted, a code loaded
after a larger one reads no entry or frame bit of the earlier code.

Table port
----------

The AXI4 write port takes INCR bursts of 64-bit words (``awsize`` 3) at
8-byte aligned addresses, up to 256 beats each. It accepts one burst at a
time, so ``s_axi_awready`` stays low from an accepted address until its
write response has been accepted. The response carries the burst's ID.

Every beat writes one 64-bit word at ``awaddr + 8 * beat``. A beat is
dropped, and the burst's response is SLVERR, when:

- the block is not in load mode when the beat arrives,
- ``awburst`` is not INCR, ``awsize`` is not 3 or ``awaddr`` is not 8-byte
  aligned (all beats of such a burst are dropped),
- ``wstrb`` is not 0xFF,
- the address falls at an entry index at or above the build maximum, or at
  a word index past the entry's last word,
- the address falls in the extended table outside the build, as its
  sub-table list says (section "Extended table").

Otherwise the response is OKAY. A beat with bad data, such as an index out
of range, still gets OKAY and is reported through VIOLATION instead.

Address map
~~~~~~~~~~~

A byte address is formed as ``lane << 20 | table << 18 | entry << s | word
<< 3``, where lane 0 is the X lane and 1 the Z lane.

======  ============================  ===========  ====  ========  ===========
Table   Content                       Entries      s     Words     Last word
======  ============================  ===========  ====  ========  ===========
0       Generator                     lane gens    7     16        10
1       Check-to-generator            lane checks  6     8         4
2       Qubit-to-check                ``n``        5     4         2
3       Extended, see below
======  ============================  ===========  ====  ========  ===========

For the X lane the generators are the ``mX`` X generators and the checks the
``mZ`` Z checks. For the Z lane the generators are the ``mZ`` Z generators
and the checks the ``mX`` X checks. The qubit-to-check table of the X lane
lists the Z checks of each qubit, and that of the Z lane its X checks.

Entry assembly
~~~~~~~~~~~~~~

An entry is assembled from its words in order, starting at word 0. Word 0
starts a new entry and discards any entry left incomplete, which then simply
counts as not written. Any other word must be the next word of the entry
being assembled, in the same lane and table. A beat dropped with SLVERR
takes no part in this, so it neither continues nor breaks an entry. A word
out of order is dropped, the entry being assembled is discarded and a
WORD_ORDER violation is recorded for the entry the word addresses. An entry may be spread over
several bursts, as long as no other word of the same table port comes in
between.

When the last word arrives, the entry is checked. An entry with a violation
is recorded in VIOLATION (if none is recorded yet) and not written. A good
entry is written to the lane's tables and marked written, and writing an
entry again replaces it. Slots at or above an entry's weight or count are
stored as zero, whatever was written to them. Words past the last word of
an entry but within its stride are answered with SLVERR.

Entry formats
~~~~~~~~~~~~~

Generator entry (16-word stride, words 0 to 10). The qubit slots list the
generator's support. Slot ``i`` is bit ``i`` of every subset mask.

======  =============  ================================================
Word    Bits           Field
======  =============  ================================================
0       3:0            Weight ``w``, 1 to 8
0       12:8           Adjacent check count ``c``, 0 to 16
1       16i+10:16i     Qubit slot ``i``, for ``i`` = 0 to 3
2       16i+10:16i     Qubit slot ``4 + i``, for ``i`` = 0 to 3
3..10   32j+9:32j      Check index of adjacency slot ``2(word-3) + j``
3..10   32j+23:32j+16  Mask of adjacency slot ``2(word-3) + j``: bit ``i``
                       is set when qubit slot ``i`` is in the check
======  =============  ================================================

The check indices of adjacency slots 0 to ``c - 1`` must be strictly
ascending, so that no check is listed, and counted in a gain, twice.

Check-to-generator entry (8-word stride, words 0 to 4).

======  ===========  ==================================================
Word    Bits         Field
======  ===========  ==================================================
0       4:0          Generator count, 0 to 16
1..4    16i+9:16i    Generator slot ``4(word-1) + i``
======  ===========  ==================================================

Qubit-to-check entry (4-word stride, words 0 to 2).

======  ===========  ==================================================
Word    Bits         Field
======  ===========  ==================================================
0       3:0          Check count, 0 to 8
1..2    16i+9:16i    Check slot ``4(word-1) + i``
======  ===========  ==================================================

Bits not named are ignored. The block checks each entry against the limits
above, but not the tables against each other. Software must load the
check-to-generator and qubit-to-check tables as the transposes of the
generator table's adjacency, and every generator of one type must commute
with every generator of the other. The decoder never hangs on inconsistent
tables, but its corrections are then unspecified.

Extended table
~~~~~~~~~~~~~~

Table 3 holds the BP placement and schedule and the logical masks of each
lane, one 64-bit word per entry at byte address ``lane << 20 | 3 << 18 |
sub << 16 | entry << 3``. A word is written as it arrives and needs no
assembly, so it is never "unwritten": an entry that was not written reads
as zero, which is an empty placement slot, an idle schedule beat or a qubit
in no logical operator. The load clear zeroes every sub-table. A word of
the extended table between two words of another table's entry is written
and discards that entry, so the entry's next word is out of order and
WORD_ORDER is recorded for that entry.

===  ===============  ==============================  ===============================
Sub  Content          Entries                         SLVERR
===  ===============  ==============================  ===============================
0    BP placement     Slot ``0`` to ``MAX_QUBITS-1``  Without BP, or entry
                                                      ``>= MAX_QUBITS``
1    BP schedule      ``processor * 256 + beat``      Without BP, otherwise never
                                                      (8,192 entries)
2    Logical masks    ``qubit * 4 + word``            Without readout, or ``word >=
                                                      MAX_LOGICALS / 64``, or
                                                      ``qubit >= MAX_QUBITS``
3    Reserved                                         Always
===  ===============  ==============================  ===============================

The posterior store has 128 banks of ``MAX_QUBITS / 128`` rows. Slot ``s`` is
row ``s div 128`` of bank ``s mod 128``. The placement word of a slot names
the qubit whose posterior it holds.

======  ==================================================================
Bits    Field
======  ==================================================================
10:0    Qubit index
15      Valid: the slot holds that qubit
======  ==================================================================

The schedule word of processor ``p`` at beat ``b`` gives the posterior
slot that each of its four ports reads, and the check that the processor
starts or ends. Port ``t`` reaches banks ``32t`` to ``32t + 31``.

==============  ==========================================================
Bits            Field
==============  ==========================================================
12t+11          Port ``t`` valid, for ``t`` = 0 to 3
12t+8:12t+5     Port ``t`` row
12t+4:12t       Port ``t`` bank offset (bank ``32t + offset``)
57:48           Check index, used on a first beat
60              First: this beat starts a check
61              Last: this beat ends the check (may be the first beat)
==============  ==========================================================

The logical mask table of a lane holds, for each qubit, the set of that
lane's logical operators that contain the qubit, as four words of 64
operators. Bit ``i`` of word ``w`` of qubit ``q`` is set when qubit ``q`` is
in operator ``64w + i``. The mask row of the X lane names the operators
whose parity the X lane returns, and likewise for the Z lane. A build holds
words 0 to ``MAX_LOGICALS / 64 - 1`` of each qubit, and every bit of a word
is stored.

Bits not named in the placement and schedule formats are ignored and are
stored as zero. Each word is checked when it arrives, and a word that
breaks a rule is recorded in VIOLATION (TABLE 3, SUB, ENTRY) and not
written. When a word breaks several rules, the lowest kind is recorded.

======================================================  =============  ======
Rule broken                                             KIND           DETAIL
======================================================  =============  ======
Placement word valid with a qubit ``>= n``              QUBIT_INDEX    0
Schedule word with first set and a check ``>=`` the     CHECK_INDEX    0
lane's check count
Valid port with a row ``>= MAX_QUBITS / 128``           SCHEDULE       9
Logical mask word of a qubit ``>= n``                   ENTRY_RANGE    0
Logical mask word with a bit set at an operator         LOGICAL        0
``>= k``
======================================================  =============  ======

BP commit checks
~~~~~~~~~~~~~~~~

In a build with BP, LOAD_COMMIT checks the placement and the first ``L``
beats of the schedule of each lane, where ``L`` is the lane's BP_BEATS
field. A lane with ``L = 0`` is not checked. A commit with ``L > 256`` in
either lane is refused as BAD_GEOMETRY before any check runs. Both lanes
are checked at the same time, and ``s_axi_wready`` stays low until the
verdict. The walk of one lane takes about ``MAX_QUBITS + L`` cycles.

Each lane reports the first violation in this walk order: placement slots
in ascending order, then the lowest missing qubit, then schedule beats in
ascending order and, within a beat, processors in ascending order. A word
that breaks several rules reports the lowest detail. When both lanes find a
violation, the X lane's is recorded. A violation recorded earlier stands.
ENTRY is the slot or qubit for PLACEMENT (SUB 0) and ``processor * 256 +
beat`` of the word where the rule breaks for SCHEDULE (SUB 1).

The checks of one processor follow its schedule words. A check runs from a
word with first set to the word with last set, and its edges are the valid
ports of those words. A valid port of a word with first set belongs to the
new check.

Each processor holds the state of a fixed number of checks, set by
``MAX_GENS``: twice ``MAX_GENS / 32``, rounded up to a power of two, and at
least 8. You can work it out from the SIZE register. The limit counts the
words with first set of one processor within the first ``L`` beats.

==================  ====================  ===============================
``MAX_GENS``        Checks per processor  Build
==================  ====================  ===============================
513 to 1024         64                    Full build (2,048 qubits)
257 to 512          32
129 to 256          16                    Layout build (512 qubits)
1 to 128            8
==================  ====================  ===============================

==============  ======  ===================================================
Kind            Detail  Rule broken
==============  ======  ===================================================
PLACEMENT       0       A qubit ``< n`` is in a second slot (ENTRY is the
                        later slot)
PLACEMENT       1       A qubit ``< n`` is in no slot (ENTRY is the lowest
                        such qubit)
SCHEDULE        0       Two valid ports of one beat, of any processors, name
                        one bank. The word of the higher processor reports it.
SCHEDULE        1       A valid port lies outside a check
SCHEDULE        2       First is set while a check is open
SCHEDULE        3       Last is set with no check open or starting
SCHEDULE        4       A valid port is more than 3 beats after its check's
                        first beat
SCHEDULE        5       A check has more than 8 edges
SCHEDULE        6       A processor starts more checks than the build's
                        checks per processor (ENTRY is the word that
                        starts the first check past the limit)
SCHEDULE        7       A check ends with no edge
SCHEDULE        8       A check is still open after beat ``L - 1`` (ENTRY is
                        the processor's word at beat ``L - 1``)
==============  ======  ===================================================

Syndrome port
-------------

Frames
~~~~~~

A frame is a run of beats ending with ``tlast``. There are two kinds, told
apart by ``tuser`` on the first beat.

A syndrome frame (``tuser`` 0) carries the X lane's syndrome, which is the
``mZ`` Z-check bits, and then the Z lane's syndrome, the ``mX`` X-check bits.
Each part starts on a new beat and is padded to whole beats, so the frame
has ``ceil(mZ/64) + ceil(mX/64)`` beats. Check ``c`` of a part is bit ``c
mod 64`` of the part's beat ``c div 64``. Pad bits are ignored. While SOFT
is 1, a syndrome frame also carries the reliability class of every check
after these beats (section "Soft frames").

A final-readout frame (``tuser`` 1) carries the data-qubit measurement for
each lane in the same layout: the X lane's ``n`` bits, then the Z lane's
``n`` bits, each part padded to whole beats, so the frame has ``2 *
ceil(n/64)`` beats. Qubit ``q`` of a part is bit ``q mod 64`` of the part's
beat ``q div 64``. It is answered as described in section "Final readout".

The frame is checked as it arrives:

- With no valid code, the frame is received up to its ``tlast`` whatever its
  length, and answered with two status beats with stop code NO_CODE.
- A frame whose ``tlast`` comes before or after the expected beat of its
  kind (hard, soft or final readout), or any final-readout frame in a build
  without readout, is received up to its ``tlast`` and answered with two
  status beats with stop code FRAMING. Its bits are not used and the frame
  state does not change.
- Otherwise the round is decoded, or the readout is run.

Every frame, whatever its kind, takes a round buffer and its turn in the
order of rounds, gets the next round number and is counted in ROUNDS. Round
numbers start at 0 after reset and wrap at 65,536.

Soft frames
~~~~~~~~~~~

A syndrome frame whose first beat is accepted while SOFT is 1 is a soft
frame. It is the hard frame followed by a soft section, which gives a 4-bit
reliability class for every check: first the X lane's classes, one for each
of the ``mZ`` Z checks, then the Z lane's classes, one for each of the
``mX`` X checks. Each part starts on a new beat and is padded to whole
beats. The class of check ``c`` of a part is in bits ``4i+3:4i`` of the
part's beat ``c div 16``, where ``i = c mod 16``. Pad classes are ignored.

================================  ==============================================
Beats, in order                   Content
================================  ==============================================
``ceil(mZ/64)``                   X lane's syndrome, the Z-check bits
``ceil(mX/64)``                   Z lane's syndrome, the X-check bits
``ceil(mZ/16)``                   X lane's classes, of the Z checks
``ceil(mX/16)``                   Z lane's classes, of the X checks
================================  ==============================================

A soft frame therefore has ``ceil(mZ/64) + ceil(mX/64) + ceil(mZ/16) +
ceil(mX/16)`` beats, and ``tlast`` on any other beat makes it a framing
error. A hard frame with its soft section, or a soft frame without one, is
answered with FRAMING like any frame of the wrong length.

=====================================  =========  ==========  ==========  =====
Code                                   ``mX``,    Hard beats  Soft beats  Total
                                       ``mZ``
=====================================  =========  ==========  ==========  =====
400-qubit product (length 16)          192        6           24          30
1,600-qubit product (length 32)        768        24          96          120
Full size                              1,024      32          128         160
=====================================  =========  ==========  ==========  =====

At one beat per cycle a full-size soft frame takes 160 of the 533 cycles of
a round period. A final-readout frame has no soft section, whatever SOFT
is.

The syndrome port accepts soft beats like hard ones, and the round buffers
hold the hard bits alone. Each soft beat is passed on to its lane as it
arrives, so the beats of a frame answered with FRAMING or NO_CODE may have
reached a lane, but a round that is not decoded never uses them (the
specification, section "Classes in the lanes"). Beats past the expected
end of a frame that is too long are not passed on.

Buffering and flow control
~~~~~~~~~~~~~~~~~~~~~~~~~~

The ingest has two round buffers. A round is taken from its buffer when
both lanes start decoding it, so one round can wait while another decodes.
A frame's first beat is accepted only when a buffer is free and no load or
frame clear is pending or running. Once the first beat is accepted, the
frame owns that buffer and every later beat of it is accepted in the cycle
it is offered, until ``tlast``.

When a frame's first beat is offered while both buffers are full, the frame
is held off by ``tready`` and counted once as an overrun (OVERRUNS and
ERRORS bit 0), however long it waits. A frame held off only by a load or a
frame clear is not an overrun.

The per-round parameters (FLIP_CAP, DEADLINE, BP_ITERATIONS, BP_SCALE,
BP_PRIOR, BP_RESERVE, READOUT_LIMIT, SOFT and the active LLR table) are
latched when a frame's first beat is accepted and used for that round. A
written value is in force from the cycle in which BVALID is first asserted
for its write, which for the LLR table is the CONTROL write that carries
LLR_APPLY. A frame whose first beat is accepted in that cycle or later is
latched with the new value, and a frame whose first beat was accepted in an
earlier cycle uses the old value.

Correction port
---------------

Beats
~~~~~

Every beat belongs to one lane, given by ``tuser[2]`` (0 X lane, 1 Z lane).
``tuser[1:0]`` gives its kind: 0 correction, 1 status, 2 readout (a parity
beat of a final readout). Kind 3 is never sent.

A correction beat has four 16-bit slots. Slot ``s`` is bits ``16s+15:16s``.
Bit 15 of a slot is its valid bit, and bits 10:0 are a qubit index. Slots
without a qubit are all zero, and the valid slots come first.

A status beat closes a lane's round:

======  =====================================================================
Bits    Field
======  =====================================================================
15:0    Round number
26:16   SSF flips, the number of subsets committed
31:27   BP iterations run, 0 when BP did not run
43:32   Qubits seeded by BP
59:44   Cycles used, from the round's last syndrome beat (for a readout, the
        readout frame's last beat) to the lane's stop, saturating at 65,535
63:60   Stop code
======  =====================================================================

==========  =======================  ==========================================
Stop code   Name                     Meaning
==========  =======================  ==========================================
0           ZERO                     The live syndrome was zero at round start
1           CONVERGED                No candidate has positive gain
2           FLIP_CAP                 FLIP_CAP subsets were committed
3           DEADLINE                 The deadline stopped the round (never in
                                     a readout)
4           FRAMING                  The frame was malformed
5           NO_CODE                  No valid code when the frame arrived
6           BP_FAULT                 BP read a posterior whose write-back
                                     was pending, so the schedule is faulty
7           READOUT_LIMIT            The readout limit stopped the decode of a
                                     final readout
==========  =======================  ==========================================

For FRAMING and NO_CODE rounds the flip and seeded counts are zero. A
BP_FAULT round reports the iterations completed before the faulty one, no
seeded qubit and no flip.

A parity beat carries 64 logical parities of its lane. Bit ``i`` of parity
beat ``j`` is the parity of operator ``64j + i`` (section "Final readout").
Bits at operators ``>= k`` are zero.

Packing and order
~~~~~~~~~~~~~~~~~

In a round with BP, the seeded qubits come first, packed four to a beat in
seed order, which is the order of their posterior slots (``row * 128 +
bank``) and not their qubit order. The last seed beat may be partly filled.
Each commit of a subset then starts a new correction beat of its lane and
lists the subset's qubits in qubit-slot order, four to a beat, so a commit
gives one beat for up to four qubits and two beats for five to eight.
Within a lane, beats come in the order in which the frame bits were
toggled.

The correction beats of the two lanes may interleave in any order. After
the last correction beat of both lanes for a round, the X lane's status beat
comes, then the Z lane's status beat with ``tlast``. Every beat of a round
comes before any beat of the next round.

A final readout is answered in the same way, followed by its parity beats:

1. the correction beats of both lanes, interleaved as in a round,
2. the X lane's status beat,
3. the Z lane's status beat,
4. ``ceil(k/64)`` parity beats of the X lane, beat 0 first,
5. ``ceil(k/64)`` parity beats of the Z lane, beat 0 first.

The last of these beats carries ``tlast``. With ``k = 0`` there are no
parity beats and the Z status beat carries ``tlast``. Nothing else is sent
between the Z status beat and the last parity beat.

Backpressure
~~~~~~~~~~~~

Each lane has a 36-beat output FIFO and counts its free entries itself: a
beat takes an entry when the lane sends it and gives it back when it leaves
the FIFO, four cycles later than the FIFO sees it, which the four extra
entries cover. A lane starts a commit only when its count has room for the
commit's beats and for its status beat, and seeds a qubit that starts a new
beat only when it has room for that beat and the status beat. While the
correction port is stalled the lanes therefore wait to commit, and the
deadline keeps running. A stall never loses or reorders a beat and never
changes which qubits are flipped, except that a round may reach its deadline
after fewer flips.

Timing
------

The deadline counter of a round starts in the cycle after its ``tlast``
beat is accepted, which for a soft frame is the last beat of its soft
section. Time spent waiting in a buffer counts, and so do the 2
cycles that the round takes to reach the lanes and the 2 cycles that a beat
takes to come back from them. Let ``D`` be the
round's DEADLINE and ``G`` the guard given in FEATURES. A lane starts a
commit only while fewer than ``D - G`` cycles have passed. Once ``D - G``
cycles have passed, it discards any selection whose commit has not started,
lets a commit in progress complete, and stops with DEADLINE, even when the
last selection found no candidate. The seed applies the same rule before
each seeded qubit. When the
correction port is not stalled, the Z status beat of a decoded round is
therefore presented at most ``D`` cycles after the last syndrome beat, for
any ``D >= G``, if the round starts before ``D - G`` cycles have passed. A
round that waits in its buffer past that point stops when it starts, and
its status beats follow those of the round ahead of it.

BP starts an iteration only if ``E + L + 11 <= D - R``, where ``E`` is the
number of cycles since the round's last syndrome beat, ``L`` the lane's
BP_BEATS field and ``R`` the larger of the round's BP_RESERVE and the guard
``G``, because an iteration takes
``L + 11`` cycles (``L`` beats, 8 beats of drain and 3 cycles of overhead).
The iterations run are reported in the status beat.

A round whose live syndrome is zero at its start is answered with stop code
ZERO. When the block is idle and the correction port is not stalled, the Z
status beat of such a round is presented within 40 cycles of the round's
last syndrome beat.

No round starts in the four cycles after a frame clear (FRAME_CLEAR, a
load's clear or the clear at the end of a readout). A round that could
start earlier waits, and its cycles used include the wait.

Final readout
-------------

A final readout ends a shot. In a build with readout and with a valid code,
a final-readout frame of the right length (section "Frames") takes a round
buffer and its turn like a round, gets the next round number and is
counted in ROUNDS. Its parameters, READOUT_LIMIT among them, are latched at
its first beat.

Each lane then works on ``d``, its part of the frame XOR its Pauli frame. It
decodes the syndrome of ``d`` on the lane's checks exactly as it decodes a
round, with BP as the BP registers say and then SSF, and with the readout
limit in place of the deadline ``D`` of section "Timing", in BP's reserve
rule as well. BP uses hard messages here even while SOFT is 1, since a
readout frame carries no classes (section "SOFT"). A zero syndrome ends the
decode at once with stop code ZERO. Every qubit that this decode seeds or
commits is sent as a correction beat, as in a round.

When the lane stops, its parities are ``P = L (data XOR frame)``, where
``data`` is the lane's part of the frame, ``frame`` is the lane's Pauli
frame after the decode, and row ``q`` of ``L`` is qubit ``q``'s logical mask
row. Parity ``o`` is therefore the XOR, over the qubits ``q`` whose mask row
has bit ``o`` set, of the corrected measurement of ``q``. The parities leave
as the parity beats of the lane (section "Packing and order").

The readout limit starts from the readout frame's last beat, like a
deadline. A lane that reaches it stops its decode with stop code
READOUT_LIMIT, in place of DEADLINE, and reports the parities of the frame
it has reached. The stop is counted per lane in READOUT_LIMIT_STOPS and sets
ERRORS bit 8. Before its decode starts, each lane walks all ``n`` qubits
of ``d`` through its qubit-to-check and logical mask tables, and the walk
always completes. A limit shorter than the walk therefore stops the lane
with READOUT_LIMIT as soon as the walk ends, with no decode and ``P = L
d``.

Once the last parity beat has been handed to the output, the Pauli frame
and the frame syndrome of both lanes are cleared, READOUTS counts the
readout and ERRORS bit 7 is set. The next round then starts from an empty
frame. A frame that arrives during a readout waits in its buffer, and its
deadline runs from its own last beat. The time a readout takes, and the gap
that you must leave after a readout so that the next round keeps its whole
deadline, are given in the specification, section "Readout".

Requests that meet
------------------

==========================================  ===================================
Case                                        Outcome
==========================================  ===================================
AXI4-Lite write and table burst at once     Independent. A LOAD_COMMIT during
                                            a burst ends load mode, and the
                                            burst's later beats get SLVERR.
                                            A beat accepted in or before the
                                            cycle in which BVALID is first
                                            asserted for the LOAD_COMMIT write
                                            is part of the load.
Register write against a round's snapshot   The round uses the values latched
                                            at its first beat.
LOAD_REQUEST against rounds in flight       Rounds whose first beat was
                                            accepted finish with the old code.
                                            The clear waits for them.
FRAME_CLEAR against rounds in flight        Same ordering as a load. The frame
                                            is cleared once the block is idle,
                                            then frames are accepted again.
Output stall against commits                Commits wait for FIFO room. The
                                            deadline keeps running.
Deadline against a selection and commit     A commit in progress completes. A
                                            selection not yet committed is
                                            discarded.
Frame clear or load against a round being   Cannot happen: both wait for idle.
decoded
FRAME_CLEAR or LOAD_REQUEST against a       The command waits until the readout
readout                                     has sent its parity beats and
                                            cleared the frame.
Round against a readout ahead of it         The round waits in its buffer
                                            until the readout has cleared the
                                            frame. Its deadline keeps running.
WINDOW write against a frame clear          A clear applies the value
                                            pending in the cycle in which
                                            FRAME_CLEAR_BUSY (for a load,
                                            LOAD_PENDING) falls, so a write
                                            whose BVALID is first asserted in
                                            that cycle or earlier is applied,
                                            and a later one stays pending
                                            until the next clear. A WINDOW
                                            write answered before FRAME_CLEAR
                                            is written is always applied by
                                            that clear.
LLR_APPLY against a frame's first beat      A first beat accepted in the cycle
                                            in which BVALID is first asserted
                                            for the apply, or later, latches
                                            the new table. One accepted
                                            earlier latches the old table. No
                                            frame gets entries of both.
LLR shadow write against frames             No frame's table changes. The
                                            shadow reaches frames only through
                                            the next LLR_APPLY.
LLR_APPLY with other CONTROL bits           Each bit issues its command. Bits
                                            0 to 2 never suppress LLR_APPLY.
SOFT write during a frame                   The frame keeps the SOFT latched at
                                            its first beat, and with it its
                                            expected length and its soft flag.
                                            The write applies from the first
                                            frame whose first beat is accepted
                                            in its BVALID cycle or later.
Last soft beat against its round's start    Both can reach a lane in the same
                                            cycle, and the round decodes with
                                            that beat's classes. No class of
                                            the next frame into the same
                                            buffer is used (its first soft
                                            beat reaches the lane at least
                                            four cycles after the start).
Soft beats of a frame answered with         Never used, since the round is not
FRAMING or NO_CODE                          decoded.
Reset against any traffic                   Everything in flight is dropped,
                                            see "Reset".
==========================================  ===================================

Clearing the frame
------------------

FRAME_CLEAR sets FRAME_CLEAR_BUSY and holds off new frames like a load
request. When no frame is partly received, both buffers are empty and both
lanes are idle, the Pauli frame and the frame syndrome of both lanes are
zeroed in one cycle, FRAME_CLEAR_BUSY falls and frames are accepted again.
A round whose first beat is accepted before the cycle in which BVALID is
first asserted for the FRAME_CLEAR write therefore sees the old frame, and
one accepted in that cycle or later the cleared frame. A final readout
clears the frame in the same way when it ends (section "Final readout").
Every frame clear also applies the pending ``W`` (section "WINDOW").
