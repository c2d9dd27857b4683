Encoder specification
=====================

The encoder turns the payload of an encode job into E transmitted bits of a
systematic polar codeword. It reads the frozen mask and the payload through
its two DMA read clients, appends the CRC, places the K information bits on
the clear positions of the mask, runs two transform passes with the frozen
positions zeroed between them, removes the shortened or punctured positions
and writes the result through its DMA write client. Every stage handles
LANES positions per cycle. The transform passes delay a frame only as far as
its length and the frame ahead of it require, so the latency of a job grows
with N, and the frames of consecutive jobs follow each other in order.

The code conventions, the CRC and the buffer formats are those of the decoder
specification (``decoder.rst``) and the interface specification
(``interface.rst``).

Systematic construction
-----------------------

Let A be the set of clear mask positions in increasing order and d the K
information bits. The encoder computes

#. u with u_A = d and every frozen position zero,
#. v = u·F^⊗n,
#. v' equal to v with every frozen position set to zero,
#. x = v'·F^⊗n.

The construction is the one in Sarkis, Efficient Encoders and Decoders for
Polar Codes, chapter 5, section "Proposed Systematic Encoding Algorithm".
Because v' is zero on the frozen set, x is always a codeword of the code
defined by the mask. It is systematic, with x_A = d, when A is domination
contiguous: for any h and j in A and any i whose binary expansion contains
that of h and is contained in that of j, i is in A as well. Every mask
built by ordering positions by reliability (Bhattacharyya parameters or
density evolution) has this property. For any other mask the encoder still
produces the codeword above, but x_A can differ from the data, and a decoder
that reads the information bits from x_A will not return the payload.

Information bits
~~~~~~~~~~~~~~~~

The first K − C information bits are the payload, bit j of the stream being
bit j mod 8 of payload byte j / 8. The last C bits are the CRC of the payload
as defined in the decoder specification, in the order r[C−1], r[C−2], …,
r[0]. ``CRC_POLY`` and ``CRC_INIT`` are taken from the descriptor, and their
bits above C − 1 are ignored. With C = 0 all K bits are payload.

Rate matching
~~~~~~~~~~~~~

The transmitted bits are x_(N−E) to x_(N−1) with ``PUNCTURE`` set and x_0 to
x_(E−1) without it, in increasing index order, packed LSB first into
ceil(E / 8) bytes. The unused high bits of the last byte are zero.

For shortening the mask must freeze positions E to N − 1. Every x_j is then
the sum of v'_i over positions i whose expansion contains that of j, all of
which lie at or above j, so the removed positions of x are zero as the
decoder assumes. The encoder does not check the mask for this.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - stage
     - work
   * - read
     - one read client fetches the mask (N / 8 bytes), the other the payload
       (ceil((K − C) / 8) bytes, through a scatter list with ``IN_SG``)
   * - CRC
     - the payload passes the parallel CRC engine LANES bits a cycle. Two
       engines take the jobs in turn, so that one builds its next-state table
       from the next job's polynomial while the other streams
   * - placement
     - a prefix count of the clear lanes of each mask word selects, for every
       clear lane, its bit from the information stream; frozen lanes and the
       lanes above N of a word with N < LANES are zero
   * - pass 1
     - u·F^⊗n, LANES bits a cycle
   * - zeroing
     - v AND NOT mask, with the mask word taken from a FIFO beside pass 1
   * - pass 2
     - v'·F^⊗n, LANES bits a cycle
   * - rate matching
     - keeps the transmitted range of each word and packs it into 16-byte beats
   * - write
     - one write transfer of ceil(E / 8) bytes. The next frame's transfer
       follows without waiting for the write response, with up to four
       transfers open, and each job completes after its own response

A pass contains log2(LANES) stages inside a word and log2(N_MAX / LANES)
stages across words, with a register after the in-word stages and after every
three cross-word stages (R registers in all, four in the default build). A
cross-word stage of span s words works as a single-path delay-feedback stage
of a pipelined FFT: a frame that takes the stage passes through a delay line
of s words, and each word in the upper half of a block of 2s words is added
to its partner of the lower half as that partner leaves the line. A frame of
W = max(1, N / LANES) words needs only the stages whose span is below W and
passes the others without delay, so on its own it leaves each pass W − 1 + R
steps after it entered. The pass pipeline moves one step a cycle. A frame
whose next word has not arrived halts it for that cycle, and idle slots are
inserted only between frames.

Words leave in the order in which they entered, so a frame is admitted only
when its first word will leave the second pass after the last word of the
frame ahead. Frames of one length follow each other without a gap. A frame that is
shorter than the one ahead and has at least N_MAX / 4 positions takes the
delay of as many further stages as it needs to stay behind, passing through
their delay lines without additions, and enters at once. A shorter frame
instead waits, while idle slots enter the passes, for up to 2 · (W' − W)
cycles, where W' is the length in words that sets the delay of the frame
ahead (its own, or that of the longer frame it stays behind). Each stage keeps
the start step, length and stage count of every frame inside its delay line.
The mask words of a frame wait in a FIFO beside pass 1 and are removed as the
frame's words leave it.

A frame whose input ends early, because its payload or mask read failed, its
abort took effect or its mask count differs from K, may already have words in
pass 1. Such a frame is completed with filler words at one word a cycle, so
the frames ahead of it leave the passes as usual and the pipeline never
waits for a word that will not come. Its mask words are drained from the
FIFO with it, so the next frame is zeroed with its own mask. The frame's
words are dropped at the end of pass 2 and nothing of it is written. A frame
that has not entered pass 1 when its input ends never enters it.

.. list-table:: Memories of the default build
   :header-rows: 1

   * - memory
     - size
   * - cross-word delay lines, each pass
     - 1 + 2 + … + 256 words of LANES bits
   * - mask FIFO
     - 512 words of LANES bits and four words read ahead into flip-flops
   * - frame starts, each stage
     - one entry, two in the stage of span 128 and four in the stage of span
       256
   * - CRC next-state tables
     - two of LANES vectors of 24 bits

Arrays of more than 4,096 bits are RAM macros, the others flip-flops.
``pcp_ram_1rw`` returns read data on the second clock edge after the read
with OUT_REG set and on the first without it, holds it until the next read,
and a write leaves it unchanged.

Throughput
~~~~~~~~~~

At the default parameters the encoder must sustain at least 32 coded bits
per cycle at N = 32,768 on back-to-back frames. One frame of N = 32,768
occupies the passes for N / LANES = 512 cycles. The read of the mask and the
payload takes (N + K − C) / 128 beats of the shared read channel (487 for
the (32768, 29492) code with a 24-bit CRC), the CRC engine needs
(K − C) / LANES cycles, and the write takes N / 128 beats.

With memory that answers at once, a job that finds the encoder idle issues
its write request at most LANES / 4 + 2 · W + 32 cycles after it was taken.
Short codes are limited by per-job costs rather than by the passes. A CRC
engine builds its table in LANES / 4 cycles for every job it takes, and the
two engines alternate, so a stream of short frames takes on average
(LANES / 4 + S) / 2 cycles a job, where S is the number of cycles a job
streams through its engine (about five for N = 32). Write responses
are not waited for, so a response that returns within about four frame
periods of the frame's last beat costs no rate. Each read client of the DMA
moves one transfer at a time, so a frame also waits for the previous frame's
mask and payload reads, and a read latency longer than the frame period sets
the rate. The encoder holds at most eight jobs, one for each job ID, which
allows eight jobs per job latency. This bound binds first in builds with few
lanes, where a slower write response also lowers the rate.

Job flow and statuses
---------------------

The encoder takes a job from the queue when it holds fewer than eight jobs.
A job whose token carries a status other than OK, or whose abort is already
set, does no memory access and completes with that status (ABORTED for an
abort) behind the jobs taken before it. Jobs complete in the order in which
they were taken, each after the last write response of its output.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - status
     - cause and effect on memory
   * - OK
     - the E bits were written and every write response was OKAY
   * - INVALID
     - the mask has a number of clear bits other than K. The payload may
       already have been read, a payload read still in flight is cancelled,
       and the output is not written, so the output buffer is undefined as the
       interface specification states
   * - DMA_ERROR
     - a non-OKAY response on the mask, the payload, a scatter list or the
       output; a read error cancels the job's other read and writes nothing
   * - SG_ERROR
     - a scatter list of the payload or the output ends early or has a
       zero-length entry
   * - ABORTED
     - the job's abort was set before write-back began; read transfers in
       flight are cancelled and drained, and the output is not written
   * - other
     - a status carried in by the token is reported unchanged

When several causes meet, the first one raised wins, and a read or write
error raised in the same cycle as an abort wins over the abort.

Write-back begins in the first cycle of the output write request, and the
encoder reports that cycle to the queue. The encoder checks the job's abort
and status in the cycle before it raises the request, and a raised request
is never withdrawn. An abort set before the request therefore ends the job
ABORTED without any access to the output buffer, and an abort set in the
first cycle of the request or later has no effect, so the job writes its
output in full and completes with its own status.

``CYCLES`` of an encode record counts from the cycle in which the encoder
takes the job to the cycle in which its last write response is taken. A job
that writes no output counts up to the cycle in which the last beat of its
frame leaves the pipeline, and a job that did no work reports zero.

Packed jobs
-----------

A packed encode job carries F frames of one code shape, as the interface
specification defines it. The frames share the job's frozen mask. Frame f's
payload starts at byte f · ceil((K − C) / 8) of the payload buffer, and its E
coded bits at byte f · ceil(E / 8) of the output buffer, packed as the bits of
a job of one frame. Each frame thus starts on a byte boundary, and the unused
high bits of its last output byte are zero.

While CAP bit 20 is clear, an encode job with F above 1 completes UNSUPPORTED
from validation and does no memory access. The bit is clear in every build of
this release, because the packed encode path is not built.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - group
     - signals
   * - jobs from the queue
     - ``job_valid_i``, ``job_ready_o``, ``job_i`` (enc_token_t)
   * - completions
     - ``done_valid_o``, ``done_ready_i``, ``done_o`` (enc_done_t)
   * - abort and write-back start
     - ``abort_i`` (one level per job ID), ``wb_start_valid_o``,
       ``wb_start_id_o``
   * - mask read client
     - ``mask_req_*``, ``mask_cancel_o``, ``mask_beat_*``
   * - payload read client
     - ``pay_req_*``, ``pay_cancel_o``, ``pay_beat_*``
   * - output write client
     - ``wr_req_*``, ``wr_beat_*``, ``wr_done_*``

The parallel CRC engine (``pcp_crc_par``) is shared with the selector as a
module. It holds the register left-aligned in 24 bits, so one datapath serves
every length from 0 to 24, and takes a word of up to WIDTH message bits a
cycle. A word with fewer valid bits is processed in power-of-two pieces, one
a cycle, so it takes as many cycles as its bit count has set bits.

.. list-table:: ``pcp_crc_par``
   :header-rows: 1
   :widths: 30 70

   * - signal
     - function
   * - ``init_i``, ``poly_i``, ``len_i``, ``seed_i``
     - start of a message; ``idle_o`` stays low for WIDTH / 4 cycles while
       the next-state table is built
   * - ``data_valid_i``, ``data_ready_o``, ``data_i``, ``data_bits_i``
     - message bits, bit 0 first, ``data_bits_i`` valid bits at the low end
   * - ``idle_o``, ``crc_o``
     - high once every accepted bit is in; ``crc_o`` then holds r in bits
       C−1 to 0 and zero above
