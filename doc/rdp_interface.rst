Range-Doppler engine interface specification
============================================

The range-Doppler engine turns a frame of radar ADC samples in memory into a
range cube, a Doppler cube, a range-Doppler power map and a CFAR detection
list. Software writes the samples and a frame descriptor to memory and
pushes the descriptor's address. The engine fetches and checks the
descriptor, runs a range pass (window and FFT over the samples of every chirp
of every channel), then a Doppler pass (window and FFT over the chirps of
every range bin of every channel), sums the power of the Doppler bins over
the channels, runs the CFAR detector over the map, writes the detection list
and posts a completion with an interrupt.

The engine is a block of its own. It shares only the bus types, the RAM
wrappers, the FIFO and the arbiters with the tracker. This document gives
everything that is visible at its ports and registers, so that a reference
model and the tests can be built from it alone.

Ports
-----

One clock serves the core, the APB4 subordinate and the AXI4 manager.
``rst_ni`` is asserted asynchronously and released synchronously to
``clk_i``. ``rst_ni`` must be low across at least two rising edges of
``clk_i``.

================ ========= ======================================================
Port             Direction Description
================ ========= ======================================================
``clk_i``        in        Clock, 80 MHz in the reference flow
``rst_ni``       in        Asynchronous reset, active low
``apb_req_i``    in        APB4 request, type parameter ``apb_req_t``
``apb_rsp_o``    out       APB4 response, type parameter ``apb_rsp_t``
``axi_req_o``    out       AXI4 manager request, 64-bit data, type parameter
                           ``axi_req_t``
``axi_rsp_i``    in        AXI4 manager response, type parameter ``axi_rsp_t``
``irq_o``        out       Level interrupt
================ ========= ======================================================

The build is set by the parameter ``Cfg`` of type ``ovf_rdp_cfg_t``.

==================== ===================================== =========
Field                Range                                 Default
==================== ===================================== =========
``MaxRangeFft``      256, 512 or 1024                      512
``MaxDopplerFft``    64, 128 or 256, at most MaxRangeFft   256
``DescQueueDepth``   1 to 8                                4
``ComplQueueDepth``  1 to 8                                4
``AxiAddrWidth``     40                                    40
``AxiIdWidth``       4                                     4
==================== ===================================== =========

Three builds are shipped: 512/256 (the default), 256/64 and 1024/256, each
with queue depths of 4 and 4.

APB
---

PREADY is always high, so every access completes in its access phase with no
wait state. PSTRB and PPROT are ignored and every write is a full 32-bit
write. Bits that a register does not define read as zero. PSLVERR is raised,
and the access has no effect, for an address that is not in the register map,
an access whose PADDR[1:0] is not zero, a write to a read-only register, and
the cases listed with each register. A read that raises PSLVERR returns zero.

Registers
---------

Offsets are from the base of the engine's 4 KB page. The engine decodes
PADDR[11:0]. Reset values are zero unless given.

============ ================= ====== =================================================
Offset       Name              Access Description
============ ================= ====== =================================================
0x000        ``ID``            RO     0x4F565201
0x004        ``CONFIG``        RO     [3:0] log2 MaxRangeFft, [7:4] log2 MaxDopplerFft,
                                      [11:8] DescQueueDepth, [15:12] ComplQueueDepth
0x008        ``CTRL``          RW     [0] soft reset, see Soft reset
0x00C        ``STATUS``        RO     [0] busy, [1] soft reset in progress,
                                      [11:8] descriptors queued behind the running
                                      frame, [15:12] completions waiting
0x010        ``WIN_BASE_LO``   RW     AXI window base, bits 31:0
0x014        ``WIN_BASE_HI``   RW     [7:0] AXI window base, bits 39:32
0x018        ``WIN_LIMIT_LO``  RW     AXI window limit, bits 31:0
0x01C        ``WIN_LIMIT_HI``  RW     [7:0] AXI window limit, bits 39:32
0x020        ``DESC_LO``       RW     Descriptor address, bits 31:0
0x024        ``DESC_HI``       RW     [7:0] descriptor address, bits 39:32; a write
                                      pushes the descriptor
0x028        ``IRQ_STATUS``    W1C    [0] a completion with status OK was posted,
                                      [1] a completion with any other status was posted
0x02C        ``IRQ_ENABLE``    RW     [1:0] enables of the IRQ_STATUS bits
0x030        ``FRAMES``        RO     Completions posted since reset, wraps
0x034        ``REFUSED``       RO     Pushes refused since reset, wraps
0x040-0x058  ``COMPL[0..6]``   RO     The seven words of the completion at the head of
                                      the completion queue, zero when it is empty
0x05C        ``COMPL_POP``     WO     Any write removes the head completion
0x060        ``COEF_ADDR``     RW     [9:0] coefficient index, [16] table (0 range,
                                      1 Doppler)
0x064        ``COEF_DATA``     RW     [15:0] the coefficient at COEF_ADDR; a read or a
                                      write steps the index by one, wrapping in 1024
============ ================= ====== =================================================

The engine is busy (``STATUS[0]``) from a push that is accepted until the
completion of the last queued or running frame is posted. While it is busy,
writes to the four window registers and to ``COEF_ADDR`` and any access to
``COEF_DATA`` raise PSLVERR, so a frame always runs with the window and tables
that were in place at its push. A write to ``COEF_DATA`` at an index at or past the table's size
(MaxRangeFft for the range table, MaxDopplerFft for the Doppler table) is
ignored, and a read there returns zero. Both still step the index.

A write to ``DESC_HI`` pushes the address ``{DESC_HI, DESC_LO}``. The push is
refused with PSLVERR, and ``REFUSED`` counts it, when the address is not a
multiple of 64, when a soft reset is in progress, or when the descriptor
queue is full or no completion entry can be reserved for the frame. An entry
is reserved for every queued frame, the running frame and every completion
waiting, so a push is accepted only while their sum is below
ComplQueueDepth. A posted completion therefore always finds room.

A write to ``COMPL_POP`` with the completion queue empty raises PSLVERR, and
a read of ``COMPL_POP`` returns zero.
``irq_o`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero. When a
completion is posted in the same cycle as a W1C write to ``IRQ_STATUS``, the
bit of the new completion is set.

Frame descriptor
----------------

A descriptor is 64 bytes at a 64-byte aligned address, fetched by one 8-beat
burst. Word w is the 64-bit word at byte offset 8w. Bits not named are
reserved and ignored.

==== ======= ========================== =======================================
Word Bits    Field                      Meaning
==== ======= ========================== =======================================
0    39:0    ``adc_addr``               ADC samples
0    50:40   ``n``                      range FFT size N
0    62:52   ``ns``                     samples per chirp Ns
1    31:0    ``chirp_stride``           bytes from one chirp to the next
1    63:32   ``chan_stride``            bytes from one channel to the next
2    39:0    ``range_cube_addr``        range cube
2    48:40   ``c``                      Doppler FFT size C
2    60:52   ``nc``                     chirps Nc
3    39:0    ``doppler_cube_addr``      Doppler cube
3    48:40   ``channels``               channels A
3    62:52   ``r_bins``                 range bins kept R
4    39:0    ``power_map_addr``         power map
4    49:40   ``range_scale``            scale mask of the range FFT
4    59:52   ``doppler_scale``          scale mask of the Doppler FFT
5    39:0    ``det_list_addr``          detection list
5    55:40   ``capacity``               records the detection list can hold
5    60:56   ``power_shift``            right shift of each bin's power
6    0       ``range_pass``             run the range pass
6    1       ``doppler_pass``           run the Doppler pass
6    2       ``write_doppler_cube``     write the Doppler cube
6    3       ``write_power_map``        write the power map
6    4       ``cfar``                   run the CFAR and write the detection list
6    5       ``doppler_test``           CFAR Doppler test enabled
6    6       ``range_test``             CFAR range test enabled
6    7       ``peak_test``              CFAR peak test enabled
6    9:8     ``doppler_mode``           0 cell average, 1 greatest-of, 2 smallest-of
6    11:10   ``range_mode``             the same for the range test
6    14:12   ``doppler_guard``          Gd
6    20:16   ``doppler_train``          Td, cells on each side
6    26:24   ``range_guard``            Gr
6    31:28   ``range_train``            Tr, cells on each side
6    47:32   ``doppler_alpha``          threshold factor of the Doppler test, unsigned
                                        with 8 fraction bits
6    63:48   ``range_alpha``            threshold factor of the range test
7    10:0    ``min_range``              smallest range bin reported
7    26:16   ``max_range``              largest range bin reported
7    63:32   ``tag``                    returned in the completion
==== ======= ========================== =======================================

Check
~~~~~

Every field is copied at fetch and checked before any other transfer. The
first failing check in this order ends the frame with status MALFORMED and
its number as the detail. Checks of a pass, a test or the CFAR apply only when
it is enabled, and a CFAR test counts as enabled only when ``cfar`` is set.
Check 8 covers ``adc_addr`` and both strides with the range pass,
``range_cube_addr`` always, ``doppler_cube_addr`` and ``power_map_addr`` with
the Doppler pass and their write bits, and ``det_list_addr`` with ``cfar``
and a capacity above 0.

== ================== ===========================================================
#  Name               Fails when
== ================== ===========================================================
1  passes             neither pass is enabled, or ``cfar`` is set without the
                      Doppler pass
2  N                  N is not a power of two from 16 to MaxRangeFft (checked for
                      either pass, since the range cube layout depends on it)
3  Ns                 range pass and Ns is 0 or greater than N
4  C                  C is not a power of two from 16 to MaxDopplerFft (either pass)
5  Nc                 Nc is 0 or greater than C (either pass)
6  channels           A is 0 or greater than 256
7  R                  Doppler pass and R is below 8, above N, or not a multiple of 8
8  alignment          an address or stride that the frame uses is not a multiple
                      of 8
9  Doppler window     Doppler test and Gd above 4, Td not a power of two from 1 to
                      16, or 2(Gd + Td) + 1 greater than C
10 range window       range test and Gr above 4, Tr not a power of two from 1 to 8,
                      or 2(Gr + Tr) + 1 greater than R
11 CFAR mode          the mode of an enabled test is 3
12 range limits       CFAR and min_range greater than max_range or max_range not
                      below R
== ================== ===========================================================

The engine then checks that every buffer the frame reads or writes lies
wholly inside the AXI window, that is ``base <= first byte`` and ``last byte
<= limit``, with addresses computed without wrapping. The first buffer outside
ends the frame with status WINDOW and the buffer's number as the detail: 1
ADC samples, 2 range cube, 3 Doppler cube, 4 power map, 5 detection list. The
extents are:

================ ========================================================== =====================
Buffer           Bytes from the buffer's address                            Checked when
================ ========================================================== =====================
ADC samples      ``(Nc-1)*chirp_stride + (A-1)*chan_stride + 8*ceil(Ns/2)`` range pass
range cube       ``4*N*C*A``                                                either pass
Doppler cube     ``4*C*A*R``                                                write_doppler_cube
power map        ``4*C*R``                                                  write_power_map
detection list   ``16*capacity``                                            cfar and capacity > 0
================ ========================================================== =====================

The descriptor itself is checked against the window before its fetch, as a
64-byte buffer (detail 0). ``write_doppler_cube`` and ``write_power_map`` are
ignored without the Doppler pass.

Completion
----------

A completion is seven 32-bit words, read at ``COMPL[0..6]``.

==== ======== ====================================================================
Word Bits     Meaning
==== ======== ====================================================================
0    3:0      status: 0 OK, 1 MALFORMED, 2 WINDOW, 3 READ_ERROR, 4 WRITE_ERROR,
              5 ABORTED
0    7:4      detail: check number for MALFORMED, buffer number for WINDOW, the
              AXI response (2 SLVERR, 3 DECERR) for a bus error, 0 otherwise
0    9:8      phase: 0 fetch and check, 1 range pass, 2 Doppler pass; for
              status OK the last pass that ran
0    16       the detection list overflowed
1    31:0     tag of the descriptor (0 if it was not fetched or its fetch failed).
              An ABORTED frame reports the tag once its descriptor has arrived
              whole and without error, and 0 before.
2    31:0     detections found, including those past the capacity
3    31:0     saturations in the range pass (window and FFT)
4    31:0     saturations in the Doppler pass (window and FFT)
5    31:0     saturations of the power integration
6    31:0     cycles from the first cycle of the fetch to the post
==== ======== ====================================================================

Counts saturate at 2^32 - 1. Words 2 to 5 of a frame that ends early hold
what was counted until it ended. The phase of an ABORTED frame is the phase
it had reached, 0 for a frame that had not started.

Memory layouts
--------------

Every element is a complex sample of two int16 values, I in bits 15:0 and Q
in bits 31:16, stored little-endian. Power values are unsigned 32-bit.

================ ============================================================= ============
Buffer           Byte address of an element                                    Written by
================ ============================================================= ============
ADC samples      sample n of chirp c of channel a at                           software
                 ``adc_addr + c*chirp_stride + a*chan_stride + 4n``
range cube       bin r of chirp c of channel a at                              range pass
                 ``range_cube_addr + 4*((a*C + c)*N + r)``
Doppler cube     bin d of range bin r of channel a at                          Doppler pass
                 ``doppler_cube_addr + 4*((r*A + a)*C + d)``, r < R
power map        bin d of range bin r at ``power_map_addr + 4*(r*C + d)``       Doppler pass
detection list   record k at ``det_list_addr + 16k``, k < capacity             CFAR
================ ============================================================= ============

The range pass writes all N bins of chirps c < Nc of every channel and
leaves the chirp slots c >= Nc untouched. The Doppler pass reads bins r < R of
chirps c < Nc from the range cube, so a Doppler-only frame works on a range
cube that software or an earlier frame left in memory. When Ns is odd, the
ADC read of a chirp takes ``ceil(Ns/2)`` beats and the upper half of the last
beat is not used.

A detection record has two 64-bit words:

==== ======= ====================================================================
Word Bits    Field
==== ======= ====================================================================
0    15:0    range bin r
0    23:16   Doppler bin d
0    28:24   flags: [24] Doppler test on, [25] range test on, [26] peak test on,
             copied from the descriptor, [27] the range test used the lower side
             only, [28] the upper side only, both 0 with the range test off
0    31:29   zero
0    63:32   power of the cell
1    31:0    Doppler noise estimate (0 with the Doppler test off)
1    63:32   range noise estimate (0 with the range test off)
==== ======= ====================================================================

Processing
----------

Both passes run the same chain: a window, an FFT and an output stage. Every
step below is exact integer arithmetic, so the engine's outputs are
bit-identical to a model that follows it. ``sat16(v)`` clamps v to
[-32768, 32767] and counts one saturation when it clamps. Shifts of signed
values are arithmetic. Each component of a complex value is treated alone.

Window
~~~~~~

A vector holds N samples in the range pass (the Ns samples of one chirp) and
C samples in the Doppler pass (the Nc chirps of one range bin of one
channel). Sample k < Ns (or Nc) becomes ``sat16((x * w[k] + 2^14) >> 15)``
for each component, where w[k] is entry k of the pass's table, unsigned with
15 fraction bits (0x8000 is 1.0). Samples at k >= Ns (or Nc) are zero and do
not read the table.

FFT
~~~

Let the vector x have M = N (or C) entries, m = log2 M, and radix-2 steps
s = 0 .. m-1 in order. The scale mask bit s of the pass (``range_scale`` or
``doppler_scale``) controls step s. A butterfly output v is computed exactly
(17 bits) and becomes ``sat16((v + 1) >> 1)`` if the step is scaled, else
``sat16(v)``. The scaled form clamps only for a difference of 65,535, which
needs a component of -32,768.

Twiddles come from a table of MaxFft = 1024 entries:
``W(k) = (round(32768 cos(2 pi k/1024)), round(-32768 sin(2 pi k/1024)))``,
rounding halves away from zero, so each component is a signed integer from
-32768 to 32768 (17 bits). A product of a sample x by ``W_L^e`` (the twiddle
``W(e * 1024 / L)``) is
``re = sat16((xr*wr - xi*wi + 2^14) >> 15)``,
``im = sat16((xr*wi + xi*wr + 2^14) >> 15)``, computed exactly before the
shift.

The steps are decimation in frequency, worked in place on x:

* If m is odd, step 0 is a radix-2 step over the whole vector: for
  i < M/2, ``x[i] = a + b`` and ``x[i + M/2] = (a - b) * W_M^i``, with
  ``a = x[i]`` and ``b = x[i + M/2]``. The butterfly outputs are scaled or
  clamped first, then the bottom output is multiplied.
* The remaining steps go in pairs over blocks of length L, starting with
  L = M (m even) or L = M/2 (m odd) and dividing L by 4 after each pair. The
  first step of a pair, for each block at offset o and i < L/2, sets
  ``x[o+i] = a + b`` and ``x[o+i+L/2] = a - b`` with ``a = x[o+i]``,
  ``b = x[o+i+L/2]``. The second step, for each half block at offset h
  (h = o and h = o + L/2) and i < L/4, takes ``a = x[h+i]`` and
  ``b = x[h+i+L/4]``, replaces b by ``-j*b`` (that is ``(bi, -br)``) in the
  half block at o + L/2 only, and sets ``x[h+i] = a + b`` and
  ``x[h+i+L/4] = a - b``. The ``-j`` is exact because it is taken inside the
  butterfly's 17-bit sum.
* After the second step of a pair, element ``x[o + q*L/4 + i]`` of quarter q
  (i < L/4) is multiplied by ``W_L^(i*e_q)`` with ``e_0 = 0``, ``e_1 = 2``,
  ``e_2 = 1`` and ``e_3 = 3``. The multiplication is made for every element,
  including those with a twiddle of 1, which it leaves unchanged.

After step m-1, bin k of the result is ``x[bitrev_m(k)]``, where
``bitrev_m`` reverses the m low bits. Bins leave the FFT in natural order.

With every step scaled the FFT result is the transform divided by M, within
the target given under Targets.

Output of the range pass
~~~~~~~~~~~~~~~~~~~~~~~~

The N bins of each chirp go to the range cube.

Power and integration
~~~~~~~~~~~~~~~~~~~~~

In the Doppler pass the C bins of each vector go to the Doppler cube when
``write_doppler_cube`` is set, and each bin X gives the power
``p = (X.i^2 + X.q^2) >> power_shift``, an unsigned 32-bit value. For each
range bin r and Doppler bin d, the power map value is the sum of p over the
channels a = 0 .. A-1 in order, where each addition clamps to 2^32 - 1 and
counts one power saturation when it clamps.

CFAR
~~~~

The CFAR works on the power map P[r][d], r < R, d < C, whether or not the
map is written. A cell x = P[r][d] with ``min_range <= r <= max_range`` is a
detection when every enabled test passes. With no test enabled, every cell
in those limits is a detection.

* Doppler test. The lower sum is
  ``S_lo = sum of P[r][(d - k) mod C]`` and the upper sum
  ``S_hi = sum of P[r][(d + k) mod C]``, for k = Gd+1 .. Gd+Td.
* Range test. ``S_lo`` is the sum of ``P[r - k][d]`` and ``S_hi`` the sum of
  ``P[r + k][d]`` for k = Gr+1 .. Gr+Tr. A side is used only when all its
  cells lie inside the map. When only one side is used, flag 27 or 28 of the
  record is set and that side stands in for the other: for the cell average
  its sum is doubled, and for greatest-of and smallest-of it is the only
  candidate.
* Each test forms a training sum S and a cell count n from its two sides:
  cell average ``S = S_lo + S_hi``, ``n = 2T``; greatest-of
  ``S = max(S_lo, S_hi)``, ``n = T``; smallest-of ``S = min(S_lo, S_hi)``,
  ``n = T``. The test passes when ``x * n * 256 >= alpha * S``, compared
  exactly as unsigned integers. The noise estimate written in the record is
  ``S >> log2(n)``.
* Peak test. x is not below ``P[r][(d-1) mod C]``, ``P[r][(d+1) mod C]``,
  and ``P[r-1][d]`` and ``P[r+1][d]`` where those rows exist.

Detections are reported in raster order (r, then d). The first ``capacity``
records are written, and every detection is counted. When the count exceeds
the capacity, the overflow bit of the completion is set.

Frame order
-----------

Frames run one at a time in queue order. A frame moves through fetch, check,
the range pass, a drain, the Doppler pass with the CFAR, a drain and the
completion. A pass that the descriptor does not enable is skipped with its
drain.

* The range pass runs the chirps of channel 0 in order, then those of
  channel 1, and so on. Its writes go to the range cube only.
* The Doppler pass runs tiles of 8 range bins. For tile t (bins 8t .. 8t+7)
  and each channel a in order, it reads the 8 bins of every chirp c < Nc and
  runs the 8 range bins in order. After the last channel of a tile, the 8
  rows of the power map are written and handed to the CFAR.
* The Doppler pass issues its first read only after every write response of
  the range pass has returned, because the memory may reorder a read ahead
  of an earlier write to the same address.
* The completion is posted only after every write response of the frame has
  returned and the datapath is empty. The next frame's fetch starts after
  the post.

AXI behaviour
~~~~~~~~~~~~~

Every burst is INCR with 8-byte beats, at most 16 beats, and never crosses a
4 KB boundary. All reads use ID 0 and all writes use ID 0, so data and
responses return in order. WSTRB is all ones, except on the beats described
under Errors. The engine keeps RREADY and BREADY high whenever it has a burst
outstanding, because it reserves room for every read beat before the burst
issues. An AW is issued only when every W beat of its burst is held in the
engine, so a burst, once issued, never waits on the datapath. Each burst is
checked against the AXI window before it issues. The order of the reads and
writes of different buffers beyond the rules above is free, and software must
not rely on it.

Errors
------

============================== ===================================================
Event                          Effect
============================== ===================================================
malformed descriptor           completion MALFORMED, no data transfer
buffer outside the window      completion WINDOW, no data transfer
SLVERR or DECERR on a read     completion READ_ERROR with the phase of the burst
SLVERR or DECERR on a write    completion WRITE_ERROR with the phase of the burst
a burst outside the window     completion WINDOW with detail 15 (not reachable
                               after the check, except for the descriptor fetch,
                               which reports detail 0)
detection list full            records stop, counting goes on, overflow bit
saturation                     counted, not an error
============================== ===================================================

After a bus error or a burst refusal the engine issues no new burst. A burst
that was already chosen may still start in the cycle after the error
response, or after a soft reset begins, and none starts later. The W
beats of bursts already issued are sent with WSTRB zero, the read beats in
flight are accepted and dropped, every write response is awaited, and the
datapath is emptied. Then the completion is posted and the next frame starts
from a clean state. Only the first error of a frame is reported. A write
response error of a frame is always reported in that frame, because its
completion waits for every response.

Soft reset
~~~~~~~~~~

Writing 1 to ``CTRL[0]`` starts a soft reset, and ``CTRL[0]`` and
``STATUS[1]`` read 1 until it ends. Writing 0 has no effect. The engine
issues no new burst, finishes the bursts in flight as after a bus error,
empties the datapath, and posts a completion with status ABORTED for the
running frame and then for each queued frame in queue order. Then the engine
is idle and the soft reset ends. The registers, the window tables, the
completions already waiting and the counters are kept. Pushes during a soft
reset are refused. A soft reset while idle ends in a few cycles. A frame between its last write
response and its post is still running and ends ABORTED. A frame that is
already ending after a bus error when the soft reset comes keeps its error
status. Every
register can be accessed in the first cycle after the soft reset ends.

Hardware reset
~~~~~~~~~~~~~~

``rst_ni`` clears every register, queue and counter to its reset value. The
window tables keep no defined value and must be loaded. While ``rst_ni`` is
low, PREADY, AWVALID, WVALID, ARVALID, BREADY, RREADY and ``irq_o`` are low, so
no port accepts or starts a transfer, and an access in the first cycle after
``rst_ni`` rises completes normally.

Completion bound
----------------

Let L be the largest number of cycles from an address handshake to the first
data beat or the response of the same burst, and let the subordinate hold a
ready or valid low in at most one cycle of four on average. Every accepted
frame then posts its completion within

``B = 10,000 + 2*N*Nc*A*[range] + 2*R*C*A*[Doppler] + 3*R*C*[cfar] + L*(A*Nc/8 + A*R/8 + 32)``

cycles of the first cycle of its fetch, where a bracket is 1 when the pass or
the CFAR is enabled and 0 otherwise. A frame that ends with an error or is
aborted posts within the same bound. A frame pushed behind others is posted
within the sum of its bound and theirs, counted from its push.

Targets
-------

These are the block's targets. Each is measured by a make target named in
the README.

* Frame time: a frame with N = Ns = 256, C = Nc = 128, A = 16 and R = 256,
  both passes, the CFAR, the Doppler cube and the power map finishes in
  1,150,000 cycles or fewer, with AXI latency drawn from 20 to 60 cycles per
  burst and a 20% chance in each cycle that a ready or a valid is withheld.
  Every frame of four or more channels finishes within 1.1 cycles per sample
  processed (N*C*A for the range pass plus R*C*A for the Doppler pass) plus
  20,000 cycles under the same traffic. Frames of one to three channels are
  bound by the CFAR, which takes two cycles a cell, and finish within
  ``1.1*(N*C*A + R*C*A) + 2*R*C + 20,000`` cycles.
* Accuracy: with every FFT step scaled, each output component is within
  1.5 LSB rms and 6 LSB peak over a vector of a float64 FFT of the same
  windowed input divided by M, at every FFT size, for full-scale inputs
  (complex magnitude up to 32,767) and low-level
  inputs. The CFAR detections equal those of a float64 CFAR on the
  same map except for cells within 0.1% of a threshold.
* Scenes: every point target whose processed SNR is 20 dB or more is detected
  within one bin of its true range and Doppler bins, with Ns at least N/2 and
  Nc at least C/2. The processed SNR is that of one channel at the bin centre
  after both windows and FFTs. Where a window's main lobe reaches past the
  guard cells of an enabled test, the frame is checked bit for bit only.
