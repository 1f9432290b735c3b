Overfall-EKF interface specification
====================================

Overfall-EKF tracks radar targets for up to four clients. Each client owns a
range of track slots and a window of AXI address space. A client pushes the
address of a frame descriptor into its queue, the block reads the descriptor
and the frame's detection list, runs one extended Kalman filter cycle over
every track the client owns, writes the client's track list back and posts a
completion with an interrupt. Clients never see, slow or corrupt one another's
work.

This document gives everything that is visible at the ports and registers. It
is written so that a reference model and the tests can be built from it alone.
Numbers that verification needs are given once, in the section that owns them.

Ports
-----

There is one clock for the core and both buses, so there is no clock
crossing. ``rst_ni`` is asserted asynchronously and must be released
synchronously to ``clk_i``. ``rst_ni`` must be low across at least two rising
edges of ``clk_i``.

================ ========= ======================================================
Port             Direction Description
================ ========= ======================================================
``clk_i``        in        Clock, 80 MHz in the reference flow
``rst_ni``       in        Asynchronous reset, active low
``apb_req_i``    in        APB4 request (PADDR, PPROT, PSEL, PENABLE, PWRITE,
                           PWDATA, PSTRB), type parameter ``apb_req_t``
``apb_rsp_o``    out       APB4 response (PRDATA, PREADY, PSLVERR),
                           type parameter ``apb_rsp_t``
``axi_req_o``    out       AXI4 manager request channels AW, W, AR and the B
                           and R ready signals, 64-bit data, type parameter
                           ``axi_req_t``
``axi_rsp_i``    in        AXI4 manager response channels, type parameter
                           ``axi_rsp_t``
``irq_o[c]``     out       Level interrupt of client ``c``
================ ========= ======================================================

The build is set by the parameter ``Cfg`` of type ``ovf_cfg_t``.

==================== ============== =========
Field                Range          Default
==================== ============== =========
``Clients``          1 to 4         4
``Tracks``           64 to 512      512
``Detections``       256 to 1024    1024
``Lanes``            8              8
``DescQueueDepth``   1 to 4         4
``ComplQueueDepth``  1 to 4         4
``AxiAddrWidth``     32 to 64       40
``AxiIdWidth``       2 to 8         4
==================== ============== =========

Every shipped build keeps both queue depths at 4.

APB
~~~

PREADY is always high, so every access completes in its access phase with no
wait state. PSTRB is ignored and every write is a full 32-bit write. PSLVERR is
raised for the cases listed with the register map, and an access that raises
PSLVERR changes nothing.

AXI
~~~

The block is an AXI4 manager with 64-bit data. Every burst is INCR with size 8
bytes and at most 16 beats, and no burst crosses a 4 KB boundary. The AXI ID of
every burst is the client index. Responses therefore return in order for one
client and may interleave between clients. A client has at most four read
bursts and four write bursts outstanding. Clients are served round robin, one
burst at a time. A burst begins when the AXI manager takes it for its
partition check. The manager holds at most one such burst of each direction
behind the address on the bus, and offers it no later than the cycle after
that address is accepted, unless the partition guard refuses it. RREADY and
BREADY are always high out of reset, and write data follows the order of the
write addresses. AxLOCK, AxCACHE and AxQOS are zero, AxPROT is ``3'b010``
(unprivileged, non-secure, data).

Register map
------------

The register space has a global page at offset 0x0000 and one 4 KB page per
client at ``0x1000 * (c + 1)``, so that the SoC's memory protection can give
each page to one software partition. The block decodes PADDR[14:0]. The
following cases answer PSLVERR:

* any access to an offset that no register occupies, or to the page of a
  client that is not built;
* an access whose PADDR[1:0] is not zero;
* a write to the global page with PPROT[0] low (unprivileged);
* a write to a read-only register;
* the refused writes named in the tables (QUANTUM, WEIGHT, COMMIT, DESC_HI).

Reads of write-only registers return zero.

Global page
~~~~~~~~~~~

======== =============== ====== ============ ==========================================
Offset   Name            Access Reset        Description
======== =============== ====== ============ ==========================================
0x000    ID              RO     0x4F564601   Identity and version
0x004    SIZES           RO     build        [3:0] clients, [15:8] lanes
0x008    SIZES2          RO     build        [15:0] tracks, [31:16] detections
0x00C    ENABLE          RW     0            [0] global enable
0x010    QUANTUM         RW     128          [15:0] scheduler quantum in cycles;
                                             a write of 0 is refused
0x014    FAULT           W1C    0            [c] partition fault of client c
0x018    COMMIT          WO     0            Write the client index to commit its
                                             staged partition; refused as below
0x020+4c WEIGHT_c        RW     1            [3:0] scheduler weight, 1 to 15; a
                                             write of 0 is refused
0x100+   STAGE_c         RW     see below    Staged partition of client c, six
0x20c                                        words as in the partition block
0x200+   ACTIVE_c        RO     see below    Committed partition of client c
0x20c
======== =============== ====== ============ ==========================================

Unused bits of ENABLE, QUANTUM and WEIGHT read zero. A write to QUANTUM or
WEIGHT whose field is 0 is refused, whatever its unused bits.

The partition block has six words:

======== ================ ======================================================
Offset   Name             Description
======== ================ ======================================================
+0x00    TRACK_FIRST      [8:0] first track slot
+0x04    TRACK_LAST       [8:0] last track slot (inclusive)
+0x08    BASE_LO          AXI window base, bits 31:0
+0x0C    BASE_HI          AXI window base, bits 63:32
+0x10    LIMIT_LO         AXI window limit (inclusive), bits 31:0
+0x14    LIMIT_HI         AXI window limit, bits 63:32
======== ================ ======================================================

At reset the committed and the staged partitions hold the slots split equally
in client order (client ``c`` owns slots ``c * Tracks / Clients`` to
``(c + 1) * Tracks / Clients - 1``) and an AXI window with base 0 and limit 0.
Software must commit a real window before a frame can read or write memory.
Unused bits of TRACK_FIRST and TRACK_LAST read zero.

A write of ``c`` to COMMIT copies STAGE_c into ACTIVE_c. The commit is refused
with PSLVERR, and nothing changes, when any of these holds:

* ``c`` is not a built client;
* client ``c`` is enabled, or has a frame in progress, a descriptor queued, an
  AXI transfer outstanding or a soft reset running;
* TRACK_FIRST > TRACK_LAST, or TRACK_LAST >= Tracks;
* BASE > LIMIT, or LIMIT >= 2^AxiAddrWidth;
* the staged slot range overlaps the committed slot range of another client;
* the staged AXI window overlaps the committed window of another client.

An accepted commit clears the valid bit of every slot in the client's old and
new slot ranges, so the client starts with no tracks and a slot taken over
from another client carries nothing of its former owner. A commit leaves the
client's ID counter as it is. The reset window (base 0, limit 0) grants no
access and takes no part in the overlap check. Only a window that was never
committed since reset is exempt. A staged window of base 0 and limit 0 is
checked, and once committed takes part, like any other.

Client page
~~~~~~~~~~~

======== ============== ====== ============ ==========================================
Offset   Name           Access Reset        Description
======== ============== ====== ============ ==========================================
0x000    CTRL           RW     0            [0] enable; [1] soft reset: writing 1
                                            starts a soft reset, reads 1 while it
                                            runs
0x004    STATUS         RO     0            [0] frame in progress, [1] soft reset
                                            running, [6:4] descriptors queued,
                                            [10:8] completions held, [12] IRQ_STATUS;
                                            see below for bit 0
0x008    DESC_LO        RW     0            Descriptor address, bits 31:0
0x00C    DESC_HI        RW     0            Descriptor address, bits 63:32; a write
                                            pushes the descriptor
0x010    COMPL0..5      RO     0            Head completion entry, six words at
to 0x024                                    0x010, 0x014, ... 0x024
0x028    COMPL_POP      WO     0            Any write pops the head entry
0x02C    IRQ_STATUS     W1C    0            [0] completion posted
0x030    IRQ_ENABLE     RW     0            [0] enable of irq_o
0x034    ENGINE_CYCLES  RO     0            Engine cycles used by this client's
                                            steps, wrapping 32-bit count
0x038    FRAMES         RO     0            Completions posted, wrapping
0x03C    REFUSED        RO     0            Pushes refused, wrapping
0x040    VAR_RANGE      RW     0x3C23D70A   Range noise variance (0.01 m^2)
0x044    VAR_AZIMUTH    RW     0x38D1B717   Azimuth noise variance (1e-4 rad^2)
0x048    VAR_DOPPLER    RW     0x3C23D70A   Radial velocity noise variance
                                            (0.01 m^2/s^2)
0x04C    Q              RW     0x3F800000   Process noise intensity (1.0)
0x050    GAMMA          RW     0x41800000   Gate threshold on d^2 (16.0)
0x054    P0_POS         RW     0x3F800000   Birth position variance (1.0)
0x058    P0_VEL         RW     0x41C80000   Birth velocity variance (25.0)
0x05C    P0_ACC         RW     0x40800000   Birth acceleration variance (4.0)
0x060    R_MIN          RW     0x3F800000   Minimum range (1.0 m)
0x064    R_MAX          RW     0x43480000   Maximum range (200.0 m)
0x068    MNK            RW     0x00000332   [3:0] M, [7:4] N, [11:8] K
======== ============== ====== ============ ==========================================

STATUS[0] reads 1 from the cycle a descriptor leaves the queue until its
completion is held in the completion queue, so also during the descriptor
read, the checks and the drain, and while a soft reset runs.

All parameter registers hold binary32 values except MNK. Unused bits of CTRL,
IRQ_ENABLE and MNK read zero. A write to COMPL_POP with an empty queue does
nothing. When the completion queue is empty, COMPL0 to COMPL5 read zero.

A write to DESC_HI pushes the 64-bit address {DESC_HI, DESC_LO} together with
a copy of the client's eleven parameter registers as they are at that moment.
The frame uses that copy from start to end, so a parameter write affects only
descriptors pushed after it. The push is refused with PSLVERR, counted in
REFUSED, and DESC_HI still takes the written value, when:

* the client is disabled (CTRL[0] = 0);
* the client's soft reset is running;
* the descriptor queue holds ``DescQueueDepth`` entries;
* no completion entry can be reserved: the descriptors queued, plus the frames
  taken from the queue and not yet completed, plus the completions held, would
  exceed ``ComplQueueDepth``.

Because of the reservation rule a completion never waits for software.

IRQ_STATUS[0] is set whenever a completion is posted and is cleared by writing
1. A set and a clear in the same cycle leave it set. ``irq_o[c]`` is
IRQ_STATUS[0] and IRQ_ENABLE[0] of client ``c``.

Clearing CTRL[0] only refuses new pushes. Descriptors already accepted run to
completion. The global ENABLE gates the start of frames: while it is 0 no
client takes a new descriptor from its queue, and frames already started run
on.

Memory formats
--------------

All multi-byte values are little endian. Word ``w`` of a structure is at byte
offset ``4 w``, and an AXI beat ``b`` carries words ``2 b`` (bits 31:0) and
``2 b + 1`` (bits 63:32).

Frame descriptor
~~~~~~~~~~~~~~~~

The descriptor is 64 bytes and must be 64-byte aligned.

==== ============ ===========================================================
Word Name         Description
==== ============ ===========================================================
0    MAGIC        0x4F560001
1    TAG          Copied into the completion
2    DET_LO       Detection list address, bits 31:0 (16-byte aligned)
3    DET_HI       Detection list address, bits 63:32
4    DET_COUNT    Number of detections in the list, 0 to Detections
5    OUT_CAP      Output buffer capacity in records, 0 to Tracks
6    OUT_LO       Output buffer address, bits 31:0 (128-byte aligned)
7    OUT_HI       Output buffer address, bits 63:32
8    DT           Time since the previous frame in seconds, binary32
9    COS_PSI      Cosine of the sensor rotation since the previous frame
10   SIN_PSI      Sine of the sensor rotation
11   TX           Translation of the previous origin in the current frame, x
12   TY           Translation, y
13   EX           Ego velocity over ground in the current frame, x (m/s)
14   EY           Ego velocity, y
15   BUDGET       Engine cycles the frame may use, 0 for no limit
==== ============ ===========================================================

Detection
~~~~~~~~~

A detection is 16 bytes: range (m), azimuth (rad) and radial velocity (m/s) as
binary32 in words 0 to 2, and a reserved word 3 that is ignored. The list must
be sorted by non-decreasing range, as a CFAR stage emits it. A detection's
list index is its position in the list, starting at 0.

Output record
~~~~~~~~~~~~~

Each record is 128 bytes. Record ``n`` of a frame is written to
``OUT + 128 n``.

======== ============ ==========================================================
Word     Name         Description
======== ============ ==========================================================
0        ID           Track identifier
1        STATUS       [1:0] state (1 tentative, 2 confirmed), [15:8] hit
                      history (bit 8 is the latest frame), [23:16] consecutive
                      misses, [31:24] age in frames (saturating at 255)
2        DET          List index of the associated detection, 0xFFFFFFFF when
                      the track coasted; for a birth, the list index of the
                      detection it was born from
3        DIST         d^2 of the association as binary32, 0 when none and for
                      a birth
4 to 9   STATE        px, vx, ax, py, vy, ay as binary32
10 to 30 COV          Upper triangle of P by rows: P00, P01, ... P05, P11, ...
                      P15, P22, ... P55, as binary32
31       RESERVED     0
======== ============ ==========================================================

No field of a record depends on timing.

Completion entry
~~~~~~~~~~~~~~~~

======== ====================================================================
Word     Fields
======== ====================================================================
COMPL0   TAG of the descriptor, 0 when the descriptor was not read (an
         address error, a read error, or an ABORTED frame whose descriptor had
         not yet arrived)
COMPL1   [3:0] status, [8] detection read error, [9] output write error,
         [10] output overflow, [31] entry valid
COMPL2   [15:0] records of the frame (the full count, also past OUT_CAP),
         [31:16] rejected detections
COMPL3   [15:0] births, [31:16] births dropped for want of a free slot
COMPL4   [15:0] tracks deleted as not positive definite, [31:16] tracks
         below minimum range
COMPL5   Engine cycles charged to the frame
======== ====================================================================

===== ============ ==============================================================
Code  Status       Meaning
===== ============ ==============================================================
0     OK           The frame ran. Flags in COMPL1 may still be set.
1     ABORTED      Ended or never started because of a soft reset
2     DESC_ERROR   Descriptor address, descriptor read or descriptor field error
3     PARAM_ERROR  The parameter copy failed its check
4     BUDGET       The frame's charge passed its budget
5     PART_FAULT   A track or memory access was refused by the partition guard
===== ============ ==============================================================

For every status other than OK, COMPL1[10:8] and COMPL2 to COMPL4 read zero.
COMPL5 holds the charge accumulated up to the end of the frame.

Coordinates and conventions
---------------------------

Each frame has its own Cartesian sensor frame with x ahead and y to the left.
A track's state is position, velocity over ground and acceleration in the
current sensor frame, in the order ``(px, vx, ax, py, vy, ay)``. The
descriptor's rotation and translation take points of the previous frame into
the current one: a point ``p`` becomes ``R(psi) p + (tx, ty)`` with
``R = [[cos, -sin], [sin, cos]]``. The ego velocity ``(ex, ey)`` is the
sensor's velocity over ground in the current frame.

Azimuth is ``atan2(py, px)``. A detection's radial velocity is the raw Doppler
of the sensor, positive for a receding target, so it contains the ego motion:
``vr = (px (vx - ex) + py (vy - ey)) / r``.

Frame processing
----------------

A frame passes through these phases, which software sees only through STATUS
and the completion:

1. FETCH. The descriptor address is checked (64-byte aligned, all 64 bytes
   inside the client's window) and the descriptor is read.
2. CHECK. The descriptor and the parameter copy are checked (see errors). A
   frame that fails here changes no state.
3. SETUP. The frame constants are computed.
4. LOAD and PREDICT. Every valid track of the client is predicted, while the
   detection list is read and each detection validated. The list of a frame
   that follows another one is usually read earlier (see below).
5. ASSOCIATE. Detections are gated against every track (GATE steps) and
   associated with tracks (ASSOC steps).
6. UPDATE. Every track is updated or coasts, its counters advance, and each
   surviving track emits its record.
7. BIRTH. Unassociated detections start new tracks, each of which emits its
   record.
8. DRAIN and COMPLETE. Once every write response of the frame's records has
   returned, the completion is posted and IRQ_STATUS is set.

Frames of one client run and complete in push order. Each client has two
detection buffers, and a frame loads its list into the one that the client's
previous frame does not use. As soon as a frame's list has been read, the next
descriptor of the queue is read and checked, and its list is read at once into
the other buffer while the current frame runs its passes. The next frame's
SETUP starts when the current frame's BIRTH pass has ended, and the current
frame's DRAIN and COMPLETE overlap the next frame's steps. The next frame is
checked and validated against its own descriptor and parameter copy (R_MIN,
R_MAX, BUDGET and OUT_CAP of one frame never apply to another), and it only
ever reads its own list.

Detection validation
~~~~~~~~~~~~~~~~~~~~

Detections are validated in list order as they arrive. A detection is rejected
(not stored, never gated or born, counted in COMPL2) when:

* its range, azimuth or radial velocity is not finite;
* its range is below R_MIN or above R_MAX;
* its azimuth is below -pi or above pi, with pi taken as the binary32 value
  0x40490FDB;
* its range is below the range of the last stored detection.

Stored detections keep their list index.

Filter
~~~~~~

All arithmetic in the block is binary32. Let ``F(dt) = [[1, dt, dt^2/2], [0, 1,
dt], [0, 0, 1]]`` and ``c = COS_PSI``, ``s = SIN_PSI``.

* Prediction: ``x' = A x + d`` and ``P' = A P A^T + Q`` with
  ``A = [[c F, -s F], [s F, c F]]`` over the two blocks (x axis, y axis),
  ``d = (tx, 0, 0, ty, 0, 0)`` and ``Q = blockdiag(Qa, Qa)``,
  ``Qa = q [[dt^5/20, dt^4/8, dt^3/6], [dt^4/8, dt^3/3, dt^2/2],
  [dt^3/6, dt^2/2, dt]]``.
* Measurement: ``h(x') = (r, atan2(py, px), (px (vx - ex) + py (vy - ey)) / r)``
  with ``r = sqrt(px^2 + py^2)``, and its Jacobian ``H`` (3 x 6) at ``x'``.
* Innovation covariance: ``S = H P' H^T + diag(VAR_RANGE, VAR_AZIMUTH,
  VAR_DOPPLER)`` and its Cholesky factor ``S = L L^T``. The track is not
  positive definite when a pivot ``S11``, ``S22 - L21^2`` or
  ``S33 - L31^2 - L32^2`` is not a positive finite number.
* Residual: ``y = z - h(x')`` with the azimuth term wrapped into [-pi, pi).
* Distance: ``d^2 = y^T S^-1 y``. The pair passes the gate when
  ``d^2 <= GAMMA``.
* Update of an associated track: ``K = P' H^T S^-1``, ``x = x' + K y`` and the
  Joseph form ``P = (I - K H) P' (I - K H)^T + K R K^T``.
* A track without an association keeps ``x'`` and ``P'``.

Association
~~~~~~~~~~~

Only tracks that are neither below minimum range nor not positive definite
take part, together with every stored detection. Among all passing pairs, the
block takes the greedy matching in increasing order of (d^2, slot, list
index): the smallest pair is matched, every pair that shares its track or its
detection is removed, and so on. The result is one-to-one, and a conflict goes
to the smaller distance with ties to the lower track slot and then to the lower
detection index. A detection left unmatched is a birth candidate.

The block finds this matching by deferred acceptance. Each track keeps a
candidate list of its passing pairs in increasing order of (d^2, list index),
up to 32 of them, and offers itself to the detections of its list in turn. A
detection keeps the smaller of its holder and the new track by (d^2, slot),
and a track that loses its detection goes on down its list. A track with more
than 32 passing pairs keeps the 32 smallest, and when it loses all of them it
scans its window again for the next 32. Because tracks and detections rank
pairs by the same order, the outcome is the greedy matching above, whatever
the order of the offers. A frame with more than 32 passing pairs for one track
therefore gives the same result as any other.

Only detections whose range lies in ``[r_hat - w, r_hat + w]`` with
``w = sqrt(GAMMA * S11)`` are tested against a track. No detection outside
this window can pass the gate, so the window changes no result.

Track management
~~~~~~~~~~~~~~~~

Tracks are updated in slot order. For each valid track of the client:

* A track that is not positive definite is deleted and counted in COMPL4,
  also when its predicted range is below R_MIN (it is then counted only as
  not positive definite).
* A track whose predicted range is below R_MIN coasts, counts a miss and is
  counted in COMPL4.
* Otherwise the track has a hit when it is associated and a miss when not.

The counters then advance: ``history = ((history << 1) | hit) & (2^N - 1)``,
``age = min(age + 1, 255)``, and ``misses`` is cleared by a hit and
incremented by a miss. A tentative track becomes confirmed when its history
holds at least M ones. A tentative track that is not confirmed is deleted when
its age is N or more. A confirmed track is deleted when its misses reach K.
The rules apply in this order, so a track confirmed in a frame is deleted in
the same frame when its misses reach K. A deleted track emits no record and
its slot is free at once.

Births follow in list order of the unmatched stored detections. A birth takes
the lowest free slot of the client's range. Its state is
``(r cos a, v cos a, 0, r sin a, v sin a, 0)`` with ``v = vr + ex cos a +
ey sin a``, its covariance is ``diag(P0_POS, P0_VEL, P0_ACC, P0_POS, P0_VEL,
P0_ACC)``, its status is tentative with history 1, age 1 and no misses, and its
ID is the client's next ID. Every client has a 32-bit ID counter that starts
at 0. When no slot is free the birth is dropped, counted in COMPL3, and takes
no ID. A track
is first predicted and updated in the frame after its birth.

Records are emitted in this order: the surviving tracks in slot order, then
the births in list order. Records with ``n >= OUT_CAP`` are not written. They
are still counted in COMPL2, and COMPL1[10] is set.

Errors
------

================================ ========= ======================= =====================
Event                            Phase     Tracks of the client    Completion
================================ ========= ======================= =====================
Descriptor address misaligned or FETCH     unchanged               DESC_ERROR, no read
outside the window
Descriptor read answers SLVERR   FETCH     unchanged               DESC_ERROR, TAG 0
or DECERR
Bad MAGIC, DET_COUNT above       CHECK     unchanged               DESC_ERROR
Detections, OUT_CAP above
Tracks, list or output address
misaligned or not wholly inside
the window, DT, COS_PSI,
SIN_PSI, TX, TY, EX or EY not
finite, DT negative
Parameter copy: a value not      CHECK     unchanged               PARAM_ERROR
finite or negative, R_MIN above
R_MAX, M = 0, M > N, N > 8,
K = 0
Detection read answers SLVERR    LOAD      every detection         OK with COMPL1[8]
or DECERR                                  rejected, tracks coast
Rejected detection               LOAD      normal frame            OK, counted
Not positive definite, below     PREDICT   deleted or coasting     OK, counted
minimum range
Output write answers an error    DRAIN     normal frame            OK with COMPL1[9]
Charge passes BUDGET             any step  all cleared             BUDGET
Access refused by the guard      any step  all cleared             PART_FAULT
Detection read refused by the    LOAD      all cleared             PART_FAULT
guard
Soft reset                       any       all cleared             ABORTED for the frame
                                                                   in flight and every
                                                                   queued descriptor
================================ ========= ======================= =====================

The checks of CHECK are made together. When a descriptor field and the
parameter copy both fail, the status is DESC_ERROR. The alignment and window
checks of the list apply only when DET_COUNT is not zero, and those of the
output area only when OUT_CAP is not zero. A negative zero counts as zero,
not as a negative value. A frame that ends in FETCH or CHECK runs no step, so
its COMPL5 reads zero. A frame that ends with BUDGET or PART_FAULT starts no
further burst, except one that has already begun. Its output records that
have not begun are dropped, and its completion is posted only after every
read and write it had outstanding has returned. A refused
track access or output write ends with PART_FAULT both the client's running
frame, at its next step boundary, and a frame of the same client that is
still draining, and the next frame starts only after both have completed,
with no tracks. Read beats that arrive for an ended frame are discarded.
Clearing a client's tracks also restarts its ID counter at 0. The descriptor
that follows an error runs normally.

An error of a LOAD belongs to the frame whose list is read, also when that
list is read while the previous frame still runs:

* A detection read that answers SLVERR or DECERR marks the whole list
  rejected. The frame runs when its turn comes and completes OK with
  COMPL1[8] set. The running frame is not affected.
* A detection read refused by the guard sets FAULT[c] at once, but the frame
  whose list it is ends with PART_FAULT only once it runs, at its next step
  boundary (before its SETUP when the refusal came earlier), and the client's
  tracks are then cleared. Another frame that runs or drains at the time of
  the refusal completes normally.

An early end of frame ``n`` (BUDGET or PART_FAULT) clears the client's tracks
and frame ``n``'s detection buffer. A list already read, or being read, for
frame ``n+1`` is kept, and frame ``n+1`` runs normally on it with no tracks.

Scheduling
----------

The engine runs one step at a time, and steps of different clients interleave
at step boundaries. A frame's next step boundary is the end of its step in
progress, or the present cycle when none is in progress. A step works on one
track or one detection of one client, except ASSOC. The step kinds are:

========== ==========================================================
Step       Work
========== ==========================================================
SETUP      frame constants
PREDICT    one track
GATE       up to 32 detections of one track's window
ASSOC      up to 64 offers of the client's association, in the order
           set by the client's own candidate lists
UPDATE     one track
BIRTH      one detection
========== ==========================================================

The scheduler uses deficit round robin counted in engine cycles. On its turn a
client gains ``WEIGHT * QUANTUM`` cycles and runs steps while its deficit is
positive. The cycles of a step are subtracted when it ends. A client with no
ready step gives up its turn and keeps its deficit, capped at
``WEIGHT * QUANTUM``, while it has a frame in progress or queued. The deficit
is cleared when the client has no work.

A client is backlogged when it has a ready step whenever its turn comes.
The fair-share target holds for backlogged clients. A client whose frames
need fewer engine cycles than the reading of its next list takes at its
share of the AXI reads is bounded by its reads, not by the scheduler, and
cannot reach its weight share. Because the next list is read while the
current frame runs, a client stays backlogged as long as its engine work of
one frame lasts longer than the reading of the next list.

The charge of a frame is the sum of the engine cycles of its own steps. A
step's cycle count depends only on the client's own data, so the charge of a
frame is the same whether the client runs alone or beside others. With equal
weights, a client's frame latency beside other clients stays under four times
its latency alone plus 2,000 cycles. When the charge passes a non-zero
BUDGET, the frame ends at the next step boundary with BUDGET.

ENGINE_CYCLES counts the cycles of every step of the client and is the
measuring point for fair share.

Partitions
----------

Every track access carries its client and slot, and every AXI burst carries
its client, first and last byte. An access that does not lie wholly inside
the client's committed range is refused. The track manager checks each track
access against the committed slot ranges held by the partition guard, and the
guard checks each AXI burst against the committed window. A refused access
never reaches the track memory or the bus. It sets FAULT[c] and ends the
frame that made the access with PART_FAULT (see errors for a refused
detection read). Other clients are not affected. The frame
control checks every address against the window before it issues a burst, so
a fault is seen only when a range is wrong in a way that the checks of CHECK
did not catch.

Resets
------

``rst_ni`` resets every register to the values in the register map, empties
every queue, clears every track and deficit and abandons every transfer.
While ``rst_ni`` is low the block drives no AXI VALID and answers no APB
access. The first cycle after ``rst_ni`` rises is a normal cycle: an APB
access is answered and AXI READY signals are sampled.

A soft reset of client ``c`` (CTRL[1]) affects that client alone:

1. New pushes are refused at once, and STATUS[1] reads 1.
2. The client's frame ends at its next step boundary, and no further reads or
   writes are issued for it, except a burst that has already begun.
3. Record bursts may still begin until that step boundary. Output records
   whose burst has not begun by then are dropped. The block waits for
   the client's outstanding AXI transfers, including a record burst already
   begun. Read data is dropped, and RREADY and BREADY stay high.
4. An ABORTED completion is posted for the frame in flight, if any, and for
   every queued descriptor, in queue order. Completions posted before stay in
   the queue. IRQ_STATUS is set.
5. The client's tracks, both detection buffers and its ID counter are
   cleared, including a list already read for a queued frame.
6. STATUS[1] returns to 0, and pushes are accepted again.

Configuration, parameter and partition registers keep their values. A write
of CTRL[1] while a soft reset runs does nothing, but the same write still sets
CTRL[0]. A soft reset that finds no frame and no queued descriptor posts no
completion and leaves IRQ_STATUS as it is. Other clients run on
undisturbed.

Concurrent requests
-------------------

* A push and a soft reset of one client cannot arrive in the same cycle,
  because the APB carries one access at a time. A push accepted before the
  soft reset receives an ABORTED completion. A frame whose last write response
  has returned when CTRL[1] is written completes OK or ABORTED, and either may
  happen. A push after it is refused until STATUS[1] reads 0.
* A commit for client ``c`` is refused while ``c`` has any work (see the
  register map). Commits for a client whose work has ended may be made while
  other clients run.
* A completion is posted only after every write response of its records, so
  software that sees the completion can read every record.
* Completions of one client are posted in push order. The order between
  clients is free.
* Read beats of a frame that has ended are discarded. They never reach the
  next frame of the same client.
* A soft reset while the next frame's list is read ends the reading at once,
  apart from a read that has already begun.
  The running frame and the next frame both receive ABORTED, in push order,
  followed by every queued descriptor, and beats of the list that arrive
  later are discarded. Neither buffer keeps a list.
* Parameter writes during a frame affect only descriptors pushed later.
* The order of AXI bursts between clients is free and depends on timing. The
  data written does not.
* A set of IRQ_STATUS and a software clear in the same cycle leave the bit
  set.

Bounds
------

Every accepted descriptor completes or reports an error. Take a frame of
client ``c``, with every AXI burst of the block returning its last beat or its
write response within ``L`` cycles of its request, time spent behind other
clients' bursts included. The frame completes within

``T = (B / (w_c * QUANTUM) + 2) * sum_k (2 * w_k * QUANTUM + S + 12) + N * (S + 7) + 4 * L * (DET_COUNT / 8 + 4) + D``

cycles. ``T`` counts from the later of the push and the client's previous
completion, and ``D`` is 16 cycles for each record written. Here ``B`` is the
frame's charge (at most BUDGET plus one step when BUDGET is set), ``w_c`` and
``w_k`` are weights, the sum runs over the other built clients, ``S = 300``
bounds the longest step in cycles (PREDICT and UPDATE take about 240 and an
ASSOC step of 64 offers at most 270) and ``N`` is the number of steps of the
frame. A turn of another client is counted as ``2 * w_k * QUANTUM`` because a
kept deficit can double it.

Frame time
----------

A client that runs alone completes a frame of 256 tracks and 1,024
detections, with at most 32 detections in any track's range window, within
200,000 cycles of its push. This holds with a random AXI latency of 40 cycles
on average (20 to 60) and backpressure. We bound the frame time from the
largest step of each kind and the largest number of such steps that a frame
under these rules can hold.

Step budgets
~~~~~~~~~~~~

A step's cycles are the ones charged to COMPL5, from its acceptance to its
end.

========================== ==================================================
Step                       Budget in cycles
========================== ==================================================
SETUP                      150
PREDICT                    240
GATE                       90 for 32 candidates, and for fewer
ASSOC                      3 a proposal, the step's start and end included,
                           over a step of 64 proposals and over a frame
UPDATE with a hit          240
UPDATE without one         40
BIRTH                      50 a birth, both the step and the time from one
                           birth's start to the next
LOAD of 1,024 detections   6,000 at 40-cycle latency with backpressure,
                           hidden behind PREDICT
========================== ==================================================

Largest counts
~~~~~~~~~~~~~~

* PREDICT: 256, one for each track.
* GATE: 256 steps of 32 candidates. A window of at most 32 detections is
  gated in one step. A second step for the same track comes only with a
  rescan, which needs more than 32 passing pairs.
* ASSOC: 8,192 proposals, because a track proposes at most once to each of
  its 32 passing pairs. Steps of 64 offers make that 128 full steps, and we
  count one more that may find nothing left (129).
* UPDATE: 256, and a hit costs more than a miss.
* BIRTH: 512. A birth needs a free slot, and the client owns at most 512.
  Tentative tracks that hit but reach age N unconfirmed are deleted in the
  frame and free their slots, so every slot can take a birth, and 1,024
  detections less 256 hits leave 768 candidates.

Bound
~~~~~

``T <= T_fetch + SETUP + 256 c_PREDICT + 256 c_GATE + 129 c_ASSOC + 256 c_UPDATE + 512 c_BIRTH + T_change + T_load + T_drain``

Each cost ``c`` is the largest step of its kind in a top-level step log,
counted from the start of the step to the start of the next step of the
same kind, so the gap between two steps is included, or its own cycles
where they are more. ASSOC is counted in
whole steps, because the start and end of a step cost the same for 64
proposals as for one. ``T_fetch`` runs from the push to the start of SETUP
(descriptor read and checks), ``T_change`` sums the gaps where the step
kind changes, and ``T_drain`` runs from the end of the last step to the
completion. ``T_load`` is the part of LOAD that PREDICT cannot hide, and it
is zero here, because 256 PREDICT steps take about 58,000 cycles against
the 6,000 of LOAD.

The table holds the largest figures of the frame-time tests. Costs come from
their step logs and the other terms from the frames themselves.

=========================== ======= ======= =========
Term                        Cost    Count   Cycles
=========================== ======= ======= =========
``T_fetch``                 72      1       72
SETUP                       57      1       57
PREDICT                     229     256     58,624
GATE                        91      256     23,296
ASSOC                       168     129     21,672
UPDATE                      175     256     44,800
BIRTH                       50      512     25,600
``T_change``                48      1       48
``T_load``                  0       1       0
``T_drain``                 114     1       114
Bound                                       174,283
=========================== ======= ======= =========

The bound is under 200,000 by 25,717 cycles. Every step kind is within its
budget in these logs. GATE is counted at 91 from one start to the next,
against 87 for the largest step itself.

Proposals with every track hitting
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The matching alone allows 7,696 proposals with every track hitting: the
track matched in place ``i`` can be refused by at most the ``min(i - 1, 31)``
detections matched before it. We found no frame with range windows of at
most 32 detections that reaches it, for these reasons.

* A track that takes its own detection after the other 31 of its list has a
  window of exactly those 32 detections, all passing. Each of the 31 is held
  at a smaller distance by a track whose own distance is smaller still, so
  the own distances rise strictly along a chain of windows that move by one
  detection, and the own detection lies at an end of its window.
* A window must leave out the next detection on either side, so on average
  its 32 detections span 31/33 of its width. The range term at the far end,
  and with it the own distance, is then on average at least
  ``16 (31/33)^2 = 14.1`` against the default GAMMA of 16.
* The 224 own distances of the chain are thus crowded under GAMMA and
  rise by a few hundredths a window, and every one of the 31 cross
  distances of a window must fall between the own distances of its two
  tracks. A detection has only its azimuth and radial velocity to meet
  these limits for 32 tracks at once, and we found no layout that does.

Groups of identical tracks over blocks of identical detections widen these
steps, because ties go to the lower slot and the lower index. The largest
such frame we built has four blocks of eight detections in every window.
Group ``m`` of eight tracks takes block ``m`` after the 24 detections of the
three blocks below, which the groups below hold at smaller distances. The
own distances rise by 0.14 a group, from 11.0 to 15.3, and each cross
distance lies midway between two own distances. Every track hits after
6,912 proposals. The largest count a frame can hold therefore lies between
6,912 and 7,696, and the bound counts 8,192.

Arithmetic
----------

Every value the block computes is binary32. The FMA lanes compute
``a * b + c`` with one rounding to nearest even, subnormal inputs and outputs,
and IEEE 754 exceptions, and every NaN result is the canonical quiet NaN
0x7FC00000. The rules for flags and zero signs are given in the FMA note
(Fused multiply-add, sections Results and flags and NaN results).

The measurement unit evaluates the square root, reciprocal, reciprocal square
root, atan2, sine and cosine within these bounds over every finite operand
(sine and cosine over [-4, 4], which covers [-pi, pi]):

================================== ======
Function                           Bound
================================== ======
square root, range                 1 ulp
reciprocal                         1 ulp
reciprocal square root, ``1/r``    2 ulp
atan2                              2 ulp
sine, cosine                       2 ulp
================================== ======

The radial velocity and its two position derivatives subtract nearly equal
quantities. Their error is bounded by 2 ulp or by ``2^-25`` times the sum of
the magnitudes of the terms, whichever is larger. Figures measured against
these bounds are in the measurement unit note (Measurement unit, section
Accuracy).
