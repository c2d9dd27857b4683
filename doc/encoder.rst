Encoder specification
=====================

The encoder turns the payload of an encode job into E transmitted bits of a
systematic polar codeword. It reads the frozen mask and the payload through
its two DMA read clients, appends the CRC, places the K information bits on
the clear positions of the mask, runs two transform passes with the frozen
positions zeroed between them, removes the shortened or punctured positions
and writes the result through its DMA write client. Every stage handles
LANES positions per cycle, and the frames of consecutive jobs follow each
other through the pipeline without draining it, whatever their N and mask.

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
     - the payload passes the parallel CRC engine LANES bits a cycle; the
       engine builds its next-state table from the polynomial at the start
       of every job
   * - placement
     - a prefix count of the clear lanes of each mask word selects, for every
       clear lane, its bit from the information stream; frozen lanes and the
       lanes above N of a word with N < LANES are zero
   * - pass 1
     - u·F^⊗n, LANES bits a cycle
   * - zeroing
     - v AND NOT mask, with the mask word taken from a delay line beside pass 1
   * - pass 2
     - v'·F^⊗n, LANES bits a cycle
   * - rate matching
     - keeps the transmitted range of each word and packs it into 16-byte beats
   * - write
     - one write transfer of ceil(E / 8) bytes, then the completion

A pass contains log2(LANES) stages inside a word and log2(N_MAX / LANES)
stages across words. A cross-word stage of span s words delays its input by s
words and adds the word that arrives s words later, as a single-path
delay-feedback stage of a pipelined FFT does. A stage whose span is not below
the frame length adds nothing, so one pipeline serves every N. Its latency in
words is fixed, N_MAX / LANES − 1 plus a register after the in-word stages
and after every three cross-word stages, and the mask delay line matches it.
Words leave in the order in which they entered, and frames follow each other
without a gap in the passes. A frame whose next word has not arrived halts
the whole pass pipeline for that cycle, and idle slots are inserted only
between frames.

.. list-table:: Memories of the default build
   :header-rows: 1

   * - memory
     - size
   * - cross-word delay lines, each pass
     - 1 + 2 + … + 256 words of LANES bits
   * - mask delay line
     - 512 words of LANES bits (a delay of 511 words) and four register words
   * - CRC next-state table
     - LANES vectors of 24 bits

Delay lines of more than 4,096 bits are RAM macros, the others flip-flops.

Throughput
~~~~~~~~~~

At the default parameters the encoder must sustain at least 32 coded bits
per cycle at N = 32,768 on back-to-back frames. One frame of N = 32,768
occupies the passes for N / LANES = 512 cycles. The read of the mask and the
payload takes (N + K − C) / 128 beats of the shared read channel (487 for
the (32768, 29492) code with a 24-bit CRC), the CRC engine needs
(K − C) / LANES cycles plus about LANES / 4 cycles to build its table, and
the write takes N / 128 beats. The latency from the first mask word to the
first output word is about 2 · N_MAX / LANES cycles, independent of N.

The encoder holds at most eight jobs, one for each job ID. Because the
latency does not shrink with N, short codes are limited by this count rather
than by the datapath: back-to-back frames of length N sustain at most about
8 · N · LANES / (2 · N_MAX) coded bits per cycle, which reaches LANES only
for N of N_MAX / 4 and above. Every job waits
for its own write response before the next job's write request is issued,
as the DMA requires, so a long write response latency stalls the pipeline
once the beat buffers are full.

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
     - the mask has a number of clear bits other than K; the job still reads
       its payload, but its output is not written, and the output buffer is
       undefined as the interface specification states
   * - DMA_ERROR
     - a non-OKAY response on the mask, the payload, a scatter list or the
       output; a read error cancels the job's other read and writes nothing
   * - SG_ERROR
     - a scatter list of the payload or the output ends early or has a
       zero-length entry
   * - ABORTED
     - the job's abort was set before write-back began; transfers in flight
       are cancelled and drained
   * - other
     - a status carried in by the token is reported unchanged

When several causes meet, the first one raised wins, and a read or write
error raised in the same cycle as an abort wins over the abort.

Write-back begins in the cycle in which the first output beat is handed to
the DMA, and the encoder reports that cycle to the queue. An abort set after
it has no effect. The write request is issued one or more cycles before that
beat, and once the DMA has taken it, every beat must follow. A job aborted in
that window therefore completes ABORTED with its output written in full.

``CYCLES`` of an encode record counts from the cycle in which the encoder
takes the job to the cycle in which its last write response is taken. A job
that writes no output counts up to the cycle in which the last beat of its
frame leaves the pipeline, and a job that did no work reports zero.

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
