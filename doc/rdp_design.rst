Range-Doppler engine design note
================================

The engine is one streaming chain that both passes share. A sequencer walks
the loop nests of a frame and hands read and write segments to an AXI
manager. Read beats flow through the feed, the window, the FFT and the output
stage, whose beats the manager writes back. In the Doppler pass the output
stage also integrates power over the channels and feeds the CFAR, whose
records go to a third write stream. Every unit moves one sample a cycle and
stalls only through valid/ready.

Block diagram
-------------

::

               APB                                          irq
                |                                            ^
         +------v--------------------------------------------+--+
         |                      ovf_rdp_regs                    |
         +----+--------------------^-----------------+----------+
         push |         completion |                 | window, soft reset
         +----v--------------------+----+            |
         |         ovf_rdp_queue        |            |
         +----+--------------------^----+            |
         desc |               post |                 |
         +----v--------------------+-----------------v----------+
         |        ovf_rdp_seq (ovf_rdp_check, ovf_rdp_addr)     |--> pass, start,
         +----+-------------------------------------------------+    drain, clear
     segments |                                                      to the datapath
         +----v-------------------------------------------------+
  AXI4 <=>                      ovf_rdp_axi                     |
         +----+-----------------------^----------^----------^---+
         read |                  cube |    power |  records |
        beats |                       |          |          |
         +----v---+  +----------+  +--+----------+-----+  +-+---------------+
         |  tile  +->|  window  +->|  fft  ->  integ   +->|  cfar, records  |
         +--------+  +----------+  +-------------------+  +-----------------+
                                                  map values

Units
-----

=================== ===================================================================
Unit                Role
=================== ===================================================================
``ovf_rdp_regs``    APB register page, window, coefficient port, interrupt
``ovf_rdp_queue``   Descriptor FIFO, completion FIFO and the completion reservation
``ovf_rdp_seq``     Fetch, check, segment walks of both passes, drains, errors,
                    soft reset, counters and completions
``ovf_rdp_check``   Descriptor field checks in the specified order and buffer extents
``ovf_rdp_addr``    One three-level loop nest that hands out segments of one buffer
``ovf_rdp_axi``     Bursts at 4 KB and 16 beats, window check per burst, read buffer,
                    three write streams, error capture and idle flags
``ovf_rdp_tile``    Chirp beats to samples (range pass), corner turn of 8-bin tiles
                    (Doppler pass)
``ovf_rdp_window``  Window multiply, zero fill to the FFT size, coefficient tables
``ovf_rdp_fft``     Radix-2^2 single-path delay feedback FFT with reorder to natural
                    order
``ovf_rdp_integ``   Cube beats, power, integration over channels, map rows
``ovf_rdp_cfar``    Raster CFAR over the map rows
``ovf_rdp_records`` Detection records into the list, count and overflow
=================== ===================================================================

The datapath units share the pass settings ``rdp_pass_cfg_t`` and the start
and clear pulses of the sequencer. Streams are valid/ready with a transfer in
every cycle where both are high.

The read beats of the manager reach both the sequencer and the feed. The
sequencer keeps the descriptor beats, and the feed takes the sample and tile
beats and answers the ready of every beat, so a descriptor beat is always
taken. The registers report the engine busy while either the queue or the
sequencer is busy, and choose the done or error interrupt from the status of
each posted completion.

Sequencer interfaces
--------------------

======================== ========= ===============================================
Signal                   Direction Meaning
======================== ========= ===============================================
``desc_valid_i``,        in/out    Head of the descriptor queue, taken when a
``desc_addr_i``,                   frame starts or when a soft reset aborts it
``desc_pop_o``
``post_o``,              out       Completion to the queue and a pulse to the
``post_data_o``                    registers, one cycle
``rd_seg_*``             out/in    Fetch segment, then the read walk of each pass
``rd_beat_valid_i``,     in        Every read beat of the manager. The sequencer
``rd_beat_i``                      keeps the descriptor beats (``ReadFetch``)
``cube_seg_*``,          out/in    Write segments of the cube and power streams
``power_seg_*``
``stop_o``               out       No new segment is offered, and the manager drops
                                   data and issues no burst while it is high
``error_i``              in        First bus error or refusal, held until the clear
``rd_idle_i``,           in        Nothing outstanding on the read or write side
``wr_idle_i``
``clear_o``              out       One-cycle clear of the manager and the datapath
``start_o``,             out       Pass start for the feed, window and output stage,
``cfar_start_o``                   and for the CFAR and records when the CFAR runs
``pass_o``, ``desc_o``   out       Pass settings and the checked descriptor
``drain_o``              out       Every sample of the pass has entered the FFT
``fft_in_valid_i``,      in        Handshakes of the FFT input and output, whose
``fft_in_ready_i``,                transfers are counted in vectors
``fft_out_valid_i``,
``fft_out_ready_i``
``*_idle_i``,            in        FFT and output stage empty, records written
``records_done_i``
``*_sat_i``              in        Saturations this cycle, summed per pass
======================== ========= ===============================================

Frame flow
----------

The sequencer pops a descriptor, checks its 64 bytes against the window and
issues one 8-beat fetch. The decoded descriptor enters ``ovf_rdp_check``,
which answers five cycles after its start. The field checks and the products
``(Nc-1)*chirp_stride``, ``(A-1)*chan_stride``, ``Nc*A`` and ``R*A`` take the
first cycle. The second forms two 44-bit addends of each buffer's last byte,
the third adds them, the fourth compares with the window and the fifth picks
the first failure. Every step is one adder or one compare deep. Sizes that are
powers of two enter as shifts. The write flags of the Doppler pass are cleared
at decode when the pass is off, so the checks and walks see the flags that
take effect.

Each pass starts all its walks at once. Every walk offers its next segment in
the cycle after a transfer, so the manager's segment ports stay busy and the
write segments run far ahead of the data. The manager reserves read buffer
room per burst and holds each write burst until its beats are in.

==================== ============ ================== ================== ============ ==============
Pass, buffer         Outer loop   Middle loop        Inner loop         Beats        Kind
==================== ============ ================== ================== ============ ==============
Range, ADC read      one          A, chan_stride     Nc, chirp_stride   ceil(Ns/2)   ReadSamples
Range, cube write    one          A, 4CN             Nc, 4N             N/2
Doppler, tile read   R/8, 32      A, 4CN             Nc, 4N             4            ReadTile
Doppler, cube write  R/8, 32CA    A, 4C              8, 4CA             C/2
Doppler, power map   one          one                R/8, 32C           4C
==================== ============ ================== ================== ============ ==============

Each entry gives the iteration count and the byte step. We count vectors into
and out of the FFT. After the last input we raise ``drain_o`` so that the FFT
pushes its last vector out. A pass ends when every walk is done, every vector
has left the FFT, both manager sides are idle, the FFT and the output stage
are empty and, in a Doppler pass with the CFAR, the records are written. The
condition has to hold for four cycles in a row, since the idle flags come
from registers at different depths. The Doppler pass therefore starts its
reads only after every write response of the range pass.

Errors and soft reset
---------------------

The first of a check failure, a bus error, a refusal or a soft reset ends a
frame, and later events of the same frame are ignored. A check failure posts
at once, since no data has moved. A bus error or a soft reset raises
``stop_o``, waits until both manager sides are idle, clears the manager and
the datapath for one cycle and then posts. The phase of the completion is the
one the frame had reached, and an OK completion carries the phase of the
last pass that ran. Saturation and detection counts freeze at the first
end, so an aborted or failed frame reports what it had counted when it ended,
and the clear that follows cannot lose them.

A soft reset keeps ``resetting_o`` high while the running frame is aborted
and then, one frame every two cycles, pops and posts ABORTED for each queued
descriptor with tag, counts and cycles zero. A soft reset while idle passes
through the same stop and clear and ends within ten cycles.

The cycle count of a completion runs from the pop, which is the first cycle
of the fetch, to the cycle before the post. Every count stops at 2^32 - 1.

Buffers
-------

================================ ================================== ===================
Buffer                           Size                               Storage
================================ ================================== ===================
Read buffer                      128 beats x 64 bits                ``ovf_sram_2p``
Write stream FIFOs               3 x 32 beats x 64 bits             flops
Tile buffers                     2 x (4 MaxDopplerFft) x 64 bits    ``ovf_sram_1p``
Window tables                    MaxRangeFft and MaxDopplerFft x 16 ``ovf_sram_2p``
FFT delay lines                  MaxRangeFft - 1 samples x 32 bits  flops and
                                                                    ``ovf_sram_2p``
FFT reorder                      MaxRangeFft x 32 bits              ``ovf_sram_2p``
Power row sets                   2 x 8 x MaxDopplerFft x 32 bits    ``ovf_sram_2p``
CFAR ring                        2(Gr + Tr) + 2 rows, at most 26,   ``ovf_sram_1p``
                                 of MaxDopplerFft x 32 bits         banks
CFAR column sums                 MaxDopplerFft sums of two windows  ``ovf_sram_2p``
Descriptor queue                 DescQueueDepth x 40 bits           flops
Completion queue                 ComplQueueDepth x 203 bits         flops
================================ ================================== ===================

Builds
------

=========== ============================ ============================ ==========================
Build       File list                    Top                          MaxRangeFft/MaxDopplerFft
=========== ============================ ============================ ==========================
default     ``rtl/rdp/ovf_rdp.f``        ``ovf_rdp_top``              512/256
small       ``rtl/rdp/ovf_rdp_small.f``  ``ovf_rdp_build_small``      256/64
large       ``rtl/rdp/ovf_rdp_large.f``  ``ovf_rdp_build_large``      1024/256
=========== ============================ ============================ ==========================

``make lint-rdp`` runs Verilator and slang on each build, and
``make elab-rdp`` elaborates each with Yosys and runs the structural checks.
