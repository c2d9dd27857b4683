Verification of the data path
=============================

The data path is verified against a bit-exact transaction-level reference
model written in C++ from the decoder, encoder and interface specifications.
The model predicts every output byte and every completion record field of a
decode or encode job from the descriptor and the memory contents. The
top-level testbench runs the block under Verilator with the common C++
harness (AXI4-Lite master, AXI4 memory with random latency, backpressure,
reordering and injected errors) and compares the block with the model on
every job. Two independent references check the model itself: galois
computes the encoder output over GF(2), and a floating-point NumPy SC decoder
sets the accuracy reference.

Reference model
---------------

The model lives in ``dv/model`` (namespace ``pcp``, header
``pcp_model.h``). It has three layers.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - function
     - rule
   * - ``compile_profile``
     - classifies every node of the code tree by its slice of the mask with
       the precedence of the decoder specification and returns the preorder
       records (codes 0 to 6)
   * - ``front_end``
     - saturates E input bytes to [−31, +31] and inserts 0 at punctured and
       +31 at shortened positions
   * - ``decode_l1``
     - runs the record stream as the sequencer does, with a stack of node
       lengths, f and g on 8-bit saturated alpha and the node rules of the
       specification; it returns the root partial sum
   * - ``bound_l1``
     - sums the stated charges over the schedule, ceil(N_v / LANES) for every
       f or g step entering a node of length N_v plus the node latencies
   * - ``crc``, ``encode``
     - the CRC register of the decoder specification and the two-pass
       systematic encoder of the encoder specification, with rate matching
   * - ``decode_job``, ``encode_job``
     - validation in the order of the interface specification, the K check
       against the mask, the result bytes and the record fields STATUS,
       CRC_OK, LIST_USED and ATTEMPTS

The job layer reports whether it covers a job. List decoding and the
adaptive retry are not modelled, so a job with ``LIST_SIZE`` above 1 is
covered only when it is adaptive and its first attempt at L = 1 passes the
CRC. No test of this suite sends an uncovered job.

Cycle fields are not predicted exactly. For every OK decode job the tests
check that ``CYCLES`` and ``SELECT_CYCLES`` are above zero and that their
sum does not exceed the cycles between the job's doorbell and the reading
of its record. For every OK encode job ``CYCLES`` is above zero and within
the same window, and ``SELECT_CYCLES`` is zero. Jobs that never ran
(INVALID, UNSUPPORTED) report zero in both fields. The ratio of ``CYCLES``
to the model bound is printed for every decode job and checked against 1.1
for (32768, 29492) in the performance run.

Frozen sets
~~~~~~~~~~~

Test codes use the team's own construction, ``frozen_bhattacharyya(n, K,
snr)``. With R = K / N and s the design Eb/N0 as a ratio, the root channel
has ln Z = −R·s, the Bhattacharyya parameter of BPSK on AWGN at Es/N0 = R·s.
Every level of the tree replaces the value z of a node by two children,
first 2z − z² and then z², computed in the log domain as
ln z + log1p(−expm1(ln z)) and 2 ln z. The child pairs are placed at
indices 2i and 2i + 1, so the first split is the most significant index
bit, matching the code conventions. The N − K positions with the largest
ln Z are frozen, and of equal values the lower index is frozen first. The
sets this gives are closed upward in the bit-inclusion order, so they are
domination contiguous and the encoder is systematic on them.

Shortened and punctured codes freeze the removed positions first and then
the least reliable of the rest, which keeps the set domination contiguous
and, for puncturing, lets a noiseless frame decode exactly.

Frames
~~~~~~

Frames are BPSK over AWGN. Bit 0 maps to +1, the noise has variance
1 / (2·R·Eb/N0) with R the payload bits over E, and the input byte is
round(8·y) clipped to [−128, +127]. The generator is splitmix64 with the
polar method for Gaussian samples, seeded per frame from the test seed.
Noiseless frames use bytes of random magnitude from 1 to 127 with the sign
of the codeword bit. Min-sum decoding does not depend on the scale of its
input, so the floating-point reference takes y itself.

Model self-test
---------------

``make test-model`` builds ``dv/model/model_test`` and runs it on cases that
``gf2_reference.py`` writes from galois.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - group
     - checks
   * - records
     - the record streams of hand-written masks of 2 to 32 bits (every code,
       REP-SPC, right spines, roots of every leaf type), record word packing,
       at most N − 1 records on random masks
   * - bound
     - the N = 64 example of the decoder specification (6 cycles), N = 256
       with both children of length 128 (8 cycles at 64 lanes, where the
       reading by the parent's length would give 12), (8, 5) at 64 and 2
       lanes, leaf roots at N = 32, 4,096 and 32,768, and N = 1,024 with
       every leaf IF (2,080 cycles)
   * - fixed point
     - f and g saturation, front end for shortening and puncturing, combining
   * - (8, 5)
     - a hand-worked decode (REP then rate-1), the REP tie, the SPC flip of
       the lowest index of smallest magnitude, a REP sum that a tree of
       saturating adds would get wrong, REP-SPC, leaf IF
   * - CRC
     - the check values of CRC-8 (0x07), CRC-16 (0x1021, init 0 and 0xFFFF)
       and CRC-24 (0x864CFB, init 0xB704CE) over "123456789", bits above
       C − 1 ignored, CRC-3 by hand, bit order of the attached CRC
   * - noiseless frames
     - every N from 32 to 32,768 at nine values of K from 1 to N, five
       magnitudes each, decoded exactly; re-encoding gives zero frozen bits
       and the systematic bits; the job layer returns the payload with
       CRC_OK
   * - rate matching
     - shortened positions of the codeword are zero; noiseless shortened and
       punctured frames at every N decode exactly
   * - random masks
     - 300 noiseless frames of random masks decode exactly
   * - jobs
     - every row of the validation table, INVALID over UNSUPPORTED, the K
       check on decode and encode, descriptor and record byte layouts
   * - galois
     - 247 encode cases from N = 8 to 32,768 (K of 1, 2, N/2, N − 1, N and
       random; full length, shortened and punctured; CRC lengths 0 to 24
       with junk above bit C − 1; random non-contiguous masks) equal the
       galois reference, which also finds x_A equal to the information bits

galois computes u·F^⊗n with dense Kronecker powers up to N = 1,024 and as
A^T·U·B with U the payload reshaped to a matrix for longer codes.

Accuracy
--------

``make accuracy`` runs outside make test (about six minutes).
For each code it draws 10,000 frames per Eb/N0 point (steps of 0.25 dB),
decodes them with the fixed-point model and with a floating-point min-sum
SC decoder in NumPy on the same received values, and interpolates the
Eb/N0 at FER 10⁻² on a logarithmic scale. The requirement is a gap of at
most 0.2 dB.

.. list-table::
   :header-rows: 1

   * - code (L = 1)
     - design Eb/N0
     - FER 10⁻², fixed point
     - FER 10⁻², floating point
     - gap
   * - (1024, 512)
     - 2.5 dB
     - 2.71 dB
     - 2.72 dB
     - −0.01 dB
   * - (1024, 860)
     - 4.0 dB
     - 4.50 dB
     - 4.48 dB
     - 0.02 dB
   * - (2048, 1723)
     - 4.25 dB
     - 4.31 dB
     - 4.27 dB
     - 0.03 dB

The comparison at L = 4 needs list decoding in the model and a
floating-point SCL reference, neither of which exists yet, so it has not
been run.

Top-level data tests
--------------------

``make test-data`` builds ``build/data/vl/Vpcp_top`` from ``dv/data`` and
runs every test of the data suite in one process on seed 1 (``DATA_SEED``
selects another). Each test starts from reset, places its rings at random
64-bit bases, builds descriptors, masks and inputs, predicts each job with
the model and compares STATUS, FLAGS, LIST_USED, ATTEMPTS, TAG, RING_INDEX,
reserved bytes, every output byte and the guard bytes around the output.
Unless stated, the memory runs with random latency of 1 to 40 cycles,
backpressure on every channel, and reordering and interleaving across IDs.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - jobs
   * - ``codes``
     - (1024, 512), (1024, 860), (2048, 1723), (16384, 14746),
       (32768, 27568) and (32768, 29492) with Bhattacharyya sets, AWGN frames
       near FER 10⁻², without CRC and with a 24-bit CRC
   * - ``eight_five_invalid``
     - (8, 5) decode and encode complete INVALID with no access beyond the
       rings
   * - ``noiseless_every_n``
     - every N from 32 to 32,768 at two to four values of K including 1,
       N − 1 and N, random CRC lengths
   * - ``out_codeword``
     - ``OUT_CODEWORD`` at six lengths, noiseless and AWGN; the written
       codeword re-encodes to zero frozen bits, and equals the sent one when
       noiseless
   * - ``n32_corners``
     - N = 32 with K = 1 (REP root), 31 (SPC root) and 32 (rate-1 root), with
       and without CRC, noiseless and AWGN
   * - ``k_max_32768``
     - N = 32,768 with K = N − 1, N and 1
   * - ``shorten_odd``, ``puncture``
     - odd E by shortening and any E by puncturing at every N
   * - ``saturated_back_to_back``
     - twelve queued jobs switching N and profile, every input byte at
       +127, −127 or −128 with one sign in 64 wrong
   * - ``right_spines``
     - masks whose right spine is internal to the last leaf, a frozen bit at
       every N − 2^j, and rate-1 right halves (DR-3)
   * - ``random_masks``
     - 24 random masks, most of them not domination contiguous, with random
       input bytes and scatter lists
   * - ``random_jobs``
     - 40 jobs of both engines with random N, K, E, rate matching, CRC
       length, polynomial bits above C − 1, initial value, scatter lists,
       ``OUT_CODEWORD``, random masks and a K that disagrees with the mask
   * - ``profile_cache``
     - misses on first use, hits without a mask read (a hit ignores a changed
       mask in memory), LRU replacement including the refresh of a hit, the
       key holding N, K against the stored count on a hit, profiles of two,
       three and four slots, and a two-slot profile on slots that are not
       adjacent
   * - ``flush_while_pinned``
     - PROFILE_FLUSH while job A holds its slot, then job B with the same ID
       and a new mask must miss and match the model (DR-4); a flush during a
       compile leaves no tag
   * - ``stage_errors``
     - a four-slot job fails by a mask read error, an LLR read error, an
       abort aimed at its decode, an abort aimed at its select and a result
       write error, each followed by two jobs of other profiles that must
       complete (DR-5); the failed compile leaves no tag
   * - ``long_write_back``
     - write channel ready 15 % of cycles, three N = 32,768 encode jobs, then
       a (32768, 29492) decode followed by short decodes (DR-9)
   * - ``encode_every_n``
     - every N with K = 1, N − 1 and N, odd shortened E and punctured E
   * - ``encode_crc_lengths``
     - CRC lengths 0 to 24, each with three polynomials and initial values
   * - ``encode_back_to_back``
     - twelve queued frames changing N and mask
   * - ``encode_decode_together``
     - both rings at once under backpressure, with scatter lists
   * - ``encode_then_decode``
     - the block's encoder output, sent noiseless, decoded by the block,
       returns the payload
   * - ``encode_galois``
     - encoder outputs of the block checked by ``gf2_reference.py check``
   * - ``random_traffic_1`` to ``random_traffic_3``
     - 260 mixed decode and encode jobs each on fixed seeds, with invalid
       descriptors, aborts by ring index, profile reuse with flushes, small
       wrapping rings and a lagging completion consumer; every burst is
       checked against its client's buffers and ``irq_o`` against the record
       writes
   * - ``cover_points``
     - runs last and fails unless every cover point below was hit

The abort variants of ``stage_errors`` aim at a stage by timing, so either
ABORTED or OK is accepted there. The decode abort is written 200 cycles after
the last LLR beat. For the select abort a codeword job ahead of it is stuck
in write-back with the W channel held, so the job waits for the selector
after its decode, and the abort is written 1.25 bound lengths after its last
LLR beat. Errors in the compile and load stages expect DMA_ERROR with
LIST_USED and ATTEMPTS of 0, and a write-back error expects DMA_ERROR with
both of 1, because the decode ran.

Cover points
~~~~~~~~~~~~

A cover point is counted when the model predicts the case and the block's
record agrees.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - group
     - points
   * - lengths
     - an OK decode and an OK encode at every N from 32 to 32,768
   * - schedule
     - every record code in a decoded profile, roots of internal, rate-1,
       REP and SPC type, profiles of one to four slots
   * - rate matching
     - shortened odd E and punctured E, decode and encode
   * - CRC
     - every encode CRC length from 0 to 24, decode CRC_OK set and clear
   * - statuses
     - decode INVALID (fields and K against the mask), DMA_ERROR, ABORTED;
       encode INVALID
   * - buffers
     - scatter lists on the input and output of both engines,
       ``OUT_CODEWORD``, saturated input
   * - cache
     - hit, miss, replacement, flush while pinned, flush during a compile
   * - flow
     - N changing between queued jobs

Performance
-----------

``make perf`` runs the performance tests of the same binary outside
make test, with memory that answers without delay. The decode run
queues eight (32768, 29492) frames at L = 1 and reports the worst ratio of
``CYCLES`` to the bound (target 1.1) and the information throughput at
333 MHz from the spacing of the first and last records (target 1 Gbit/s).
The encode run queues eight N = 32,768 frames with four decode jobs loading
beside them and reports coded bits per cycle from the spacing of the first
and last encode records (target 32).

Results
-------

In the last run of make test-data every data test agrees with the model on every job
for seeds 1 to 8 of the whole suite and seeds 11 to 42 of ``random_jobs``
and ``random_masks``, and all 85 cover points are hit. A one-character
change of the SPC tie rule in the model makes ``codes``, ``n32_corners``
and ``right_spines`` fail, which shows that the comparison reaches the node
rules.

.. list-table::
   :header-rows: 1

   * - figure
     - measured
     - target
   * - (32768, 29492) decode cycles over the bound, worst of 8 frames
     - 1.001 (5,088 of 5,081)
     - 1.1
   * - (32768, 29492) information throughput at 333 MHz
     - 1.93 Gbit/s (5,100 cycles a frame)
     - 1 Gbit/s
   * - encoder, N = 32,768, with decode loads beside it
     - 45.1 coded bits a cycle (726 cycles a frame)
     - 32

The decode core's own testbench finds the decode cycles of every job that
does not wait for the selector equal to the bound. The whole data suite runs
in about 90 seconds on one core after its build, of which the random traffic
tests take about 32 seconds.

Proofs, coverage and mutants
----------------------------

``make formal`` proves ordering, exclusive ownership, no loss and bounded
progress on small configurations of the FIFO, the round-robin arbiter, the
job tracker, the profile cache, the DMA buffer and the read-channel credits.
Every proof is a full proof, and each has a cover run that shows its
constraints still reach the interesting cases. ``make formal-sim`` runs the
same properties as concurrent assertions under random stimulus.

``make coverage`` builds the Verilator suites with line and branch coverage
and reports the RTL alone, per unit and in total, with the exclusions of
``coverage/exclusions.txt``.

``make mutants`` applies each deliberate fault of ``dv/mutants/mutants.tsv``
to a copy of the repository and runs the suite named in its row, which must
fail with its closing line printed. The top-level suites stop at their first
failing test in these runs. A suite that passed in ``make test`` after the
last change to the tree counts as the baseline run of its mutants.

Not covered here
----------------

List decoding, the adaptive retry, soft combining and the reduced builds
are outside this suite. Reset and the register and ring behaviour are
tested by the top-level register and ring tests. The top-level race tests
(``dv/top/test_races.cpp``) place a register write at every cycle around the
hardware event it meets (a doorbell and a descriptor read, a W1C write and a
cause, an abort and the start of write-back, a flush and a profile lookup,
STOP and a fetch, an enable bit and a ring error) and check the outcome that
the interface specification gives for each cycle.
