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
computes the encoder output over GF(2), and floating-point NumPy SC and SCL
decoders set the accuracy reference.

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
   * - ``decode_list``
     - runs the schedule at L = 2, 4 or 8 with every path's own history, the
       leaf rules, candidate steps and saturating 16-bit metrics of the
       specification; it returns the surviving codewords and metrics ranked
       by (metric, path index)
   * - ``bound_list``
     - the charges at L > 1, with A taken at the start of each step and
       REP-SPC charged as its four parts
   * - ``list_survivors``, ``rank_paths``, ``weakest_positions``,
       ``spc_step_penalty``, ``metric_add``, ``list_steps``
     - the candidate and ordering rules that ``decode_list`` and the list
       manager testbench share
   * - ``chase_rank``, ``chase_apply``
     - the T transmitted positions of lowest key (abs(l_i), i) in the channel
       buffer content, rank 0 first, and the channel vector of pattern j with
       ±31 at the ranked positions
   * - ``crc``, ``encode``
     - the CRC register of the decoder specification and the two-pass
       systematic encoder of the encoder specification, with rate matching
   * - ``decode_job``, ``encode_job``
     - validation in the order of the interface specification, the K check
       against the mask, the result bytes and the record fields STATUS,
       CRC_OK, LIST_USED and ATTEMPTS

The job layer covers every decode job. At L > 1 it checks the CRC of the
ranked paths in order and returns the first that passes, or rank 0 with
CRC_OK clear. An adaptive job runs ``decode_l1`` first and, when its CRC
fails, ``decode_list`` at Lmax, with ATTEMPTS of 2 and the two bounds added.
A job with ``CHASE_T`` above zero whose last regular attempt fails its CRC
decodes patterns 0 to P − 1 in order at the list size of that attempt, each
on ``chase_apply`` of the channel buffer content and its ranking, until one
passes. ``DecodeJob`` lists the bound
of every attempt in ``attempt_bounds`` (``bound`` is their sum) and the
passing pattern in ``passing_pattern`` (−1 when none passed or none ran),
and the record carries ATTEMPTS and the CHASE byte. ``failed_record`` keeps
RAN alone of the CHASE byte for a job that ended after its attempts
started, and clears it otherwise.

``decode_list`` checks two invariants on every frame and throws when either
fails. After every candidate step the survivors must equal the min(L, 2A)
lowest keys of a full sort of the candidates, which is computed apart from
the ranking that ``list_survivors`` does. Beside the paths' own histories the
decoder keeps the pointer table of the list manager: one slot per path and
stage for alpha, left beta and right-leaf beta, written only by the path of
the same index, with rows copied from origin to survivor and the pointer
updates of the list contract. Every slot has a version count per stage, and
every read through a pointer must find the version it was taken at and the
data of the path's own history. Partial sums are read as the spine does,
from the left betas and the tail of the last leaf with the decision record
and flip positions applied. A change that drops the row copy or reverses the
tie rule makes the list groups of the model test fail.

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
   * - list bound
     - the L = 4 example of the decoder specification (28 cycles, 4 paths), a
       tree of 32 with every leaf kind (180 cycles at L = 4, 130 at L = 2,
       64 lanes), a tree of 128 with every leaf kind (265 cycles at L = 8,
       16 lanes), rate-1 of 2, leaf roots
   * - list steps
     - hand-worked lists: a REP fork whose candidates tie, two REP leaves whose
       tie is broken by the candidate index, an SPC of 4 with odd parity at
       L = 2, 4 and 8, rate-1 of 2 stopping after min(L − 1, 2) steps, leaf IF
       penalties on the leaf's alpha (u_0 = 1 where f of the alpha says 0),
       a REP penalty saturating at 65,535
   * - list ties
     - L = 8 from all-zero input and from input of −31 then +31, where every
       candidate ties and path i ends with the bits of i at positions 4 to 6;
       the shared rules on saturated and tied metrics
   * - list noiseless
     - every N from 32 to 4,096 at seven values of K, L = 2, 4 and 8, two
       magnitudes, decoded exactly with metric 0; 120 noiseless frames of
       random masks
   * - list invariants
     - 300 frames of random input on random and Bhattacharyya masks of 32 to
       2,048 bits decode without a violated invariant, results in metric order
   * - list CRC selection
     - a frame at N = 32, K = 12 with CRC-2 (0x3) at L = 8, found by a seed
       search inside the test, in which a wrong path passes the CRC ahead of
       the path sent, and the job returns it with CRC_OK
   * - list jobs
     - LIST_USED, ATTEMPTS, CRC_OK and the bound at L = 2, 4 and 8, no passing
       path, no CRC, adaptive jobs that pass at L = 1 and that retry, the
       validation row on L·N above N_MAX
   * - chase rank
     - hand-worked rankings: 32 equal LLRs (positions 0 to 3), the same
       punctured to E = 20 (12 to 15, the inserted zeros left out), saturated
       input of both signs at T = 6, a shortened frame at T = 1, 4 and 6, the
       same input punctured, combining sums with cancelling signs, a tie in
       magnitude and a weak shortened sum left out; T above E throws
   * - chase patterns
     - the vectors of patterns 0, 1, 2, 5 and 7 of an 8-entry channel with
       ranked positions 2, 4 and 5, where a zero LLR has hard decision 0
   * - chase fields
     - the CHASE_T and CHASE_P bits, P = 64 from 63, every Chase row of the
       validation table, CHASE_P ignored at T = 0, Chase fields in an encode
       descriptor, Chase at L = 1 in a build without lists, the CHASE byte
       through the record packing and ``record_from_image`` with the
       CRC_PASS at 0x14 and the reserved bytes 0x18 to 0x1F, ``failed_record`` with and without
       attempts
   * - chase jobs
     - frames of (1024, 512) with CRC-11 found by a seed search inside the
       test, rebuilt from ``decode_l1``, ``decode_list``, ``chase_rank``,
       ``chase_apply`` and the CRC: a job whose regular attempt passes, at
       L = 1 (T = 4, P = 16) a pattern k above 0 passing and no pattern
       passing, the regular codeword with ``OUT_CODEWORD`` when none passes,
       at L = 4 (T = 3, P = 8) a pattern above 0 passing, and the same frame
       as an adaptive job at Lmax = 4 (ATTEMPTS, LIST_USED, CHASE, CRC_OK,
       output and the bound of each attempt); with ``CHASE_T`` of 0 and
       ``CHASE_P`` of 63 the record, output and bound equal those without
       Chase at L = 1 and 4
   * - galois
     - 247 encode cases from N = 8 to 32,768 (K of 1, 2, N/2, N − 1, N and
       random; full length, shortened and punctured; CRC lengths 0 to 24
       with junk above bit C − 1; random non-contiguous masks) equal the
       galois reference, which also finds x_A equal to the information bits

galois computes u·F^⊗n with dense Kronecker powers up to N = 1,024 and as
A^T·U·B with U the payload reshaped to a matrix for longer codes.

List manager testbench
----------------------

``make test-list`` runs ``pcp_list`` alone under Verilator in the default
build and, with a shorter run, in the reduced layout build (16 lanes, N_MAX
of 4,096). The testbench plays the sequencer. It issues every step once per
active path with one to four beats a path, raises the pointer update on a
path's first beat, returns each node result 12 cycles after the path's last
beat and raises the list command on the last beat of the last path. The next
step is issued in the cycle in which the list phase must have ended, and the
expected outputs come from the testbench's own C++ model of the unit
contract, written from the list rules of the decoder specification. It runs
list sizes up to 32, rate-1 and SPC leaves with 31 candidate steps, tied
metrics, the row copy and aborts in every cycle of a step and of the copy.

Every cycle ``busy_o`` must match the phase window. Outside a phase,
``active_o``, the pointer rows and records of the active paths and the flip
positions of every slot with a node result must match, and whenever
``order_valid_o`` is set ``order_o`` must rank the active paths by (metric,
path index) with every result before the previous cycle applied. Metrics
are seen only through the survivors and ``order_o``, which must be valid by
the third cycle after the last node result of a job. Node results are drawn small,
zero, saturated (2^19 − 1), wide or mixed, and the lrb lists are sorted with
random positions inside the node.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - jobs
     - stimulus
   * - leaf kinds
     - REP and leaf IF chains that take A from 1 to L, rate-1 of 2 to 256
       and SPC of 4 to 256 each repeated, rate-0 results between forks, at
       L = 2, 4, 8, 16 and 32
   * - forking roots
     - SPC, rate-1 and REP-then-SPC roots at L = 16 and 32, where path 0
       alone runs the node step and every survivor takes its whole row
   * - trailing rate-0
     - N = 32 with K = 1 and u_0 the information bit, whose trailing rate-0 leaves reorder the
       paths after the only fork, at L = 2, 16 and 32
   * - ties
     - every result zero, and every result saturated so that every metric
       reaches 65,535, at L = 8, 16 and 32
   * - back to back
     - forking leaves of one beat a path, each issued in the cycle the
       previous phase ends
   * - abort
     - abort in every candidate step of a rate-1 phase at L = 8 and in every
       cycle of a REP step, then a rate-0 result that must be ignored; at
       L = 16 and 32 in every cycle of the first, a middle and the last
       candidate step, of the row copy and of the wait
   * - schedules
     - 60 compiled random masks of 32 to 256 bits at random L up to 32 (15 in
       the reduced build), and three of N = 1,024 at L = 16 and 32 (one in the
       reduced build), REP-SPC expanded as the sequencer does it

A failing job prints its name, the seed (``LIST_SEED``) and its first
mismatches with the cycle, the value seen and the value expected.

The same target runs ``dv/list/ptr_tb.cpp`` on ``pcp_list_ptr`` alone, in
both builds. Inside ``pcp_list`` every row at or past ``rows_i`` is its own
origin, so a copy that wrote such a row would not be seen there. The unit's
registers start from random values, which the first reset must clear. The
testbench keeps its own reference of the pointer table, written from the
ports. A start points every stage of row p at slot p, and a set points the
columns that its op writes at stage − 1 of its path at that path. A copy
gives each row below ``rows_i`` the pointers of its origin as they were
before the cycle, the whole row for ``copy_row_i`` and the stages s with
s mod 4 equal to ``group_i`` for ``copy_col_i``. No other row changes. The
stimulus keeps to the unit's assertions (no set or start during a copy,
``rows_i`` from 1 to 32, and at most 8 rows with origins below 8 for
``copy_row_i``). In three copies of four the rows at or past ``rows_i``
name random origins, and in the rest their own. The whole table is
compared with the reference in every cycle, and after each complete copy
every row is compared with the row that its origin held before the copy.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - case
     - stimulus
   * - ``reset_clears``
     - asynchronous resets between sets and copies, held over three edges
       with every command raised, each followed by a start
   * - ``set_ops``
     - every op at every stage of every path, on rows that copies have
       filled from other slots, with sets that are not valid in between,
       then a start
   * - ``copy_row_short``
     - whole-row copies at every ``rows_i`` from 1 to 8, back to back and
       between sets, some of them permutations of the rows
   * - ``copy_col_groups``
     - column copies at every ``rows_i`` from 1 to 32, with the groups in
       order, shuffled, or stopped after one to three groups as an abort
       leaves them
   * - ``inactive_rows_held``
     - both copies at every ``rows_i`` they allow, after a start that leaves
       every row distinct, with every row at or past ``rows_i`` naming
       another row as its origin
   * - ``random_ops``
     - 40,000 random operations (8,000 in the reduced build): starts, sets,
       idle cycles, both copies and copies of a single group

Each case prints ``[PASS]`` with its checks and cycles, or ``[FAIL]`` with
the seed and its first mismatches. ``make test-list CASES=...`` runs the
named cases of this testbench alone, in the default build.

Node decoder testbench
----------------------

``make test-nodes`` runs ``dv/nodes/pcp_node_l1_tb.sv``, which holds the five
node decoders of L = 1 (REP, SPC, REP-SPC, rate-1 and leaf IF) on one beat
input, in the default build (run ``l1``) and the layout build (``l1_pnr``),
beside the runs of the list node decoders. The C++ testbench
``dv/nodes/node_l1_tb.cpp`` drives the beat in its c3 stage with the
operands of a node, and with junk in every field that the decoders do not
read and in every lane outside the node. Its reference is written from the
node rules of the decoder specification. The REP decision is the sign of the
sum at full width, and the SPC record is the parity of the hard decisions
with the lowest index of the smallest magnitude. REP-SPC is the REP rule on f
of the two halves followed by the SPC rule on g, and the leaf IF writes the
hard decision of f.

A packed beat carries G = 2 · LANES / N_v frames, frame k of the beat in slot
path + k and in its own lane group of both half words. The last beat of a
step may hold fewer frames, with junk in the lanes above them. Packed beats
are issued for nodes of up to LANES, and unpacked nodes of every length up to
N_MAX issue their beats back to back.

The testbench checks the following in every cycle:

* the rate-1 and leaf IF writes in the cycle of the beat and the REP-SPC
  write one cycle later, with every field (valid, pack, path, span, stage,
  word) and the data bit of every lane that the node or its frames own; the
  right half of a leaf IF write may be left out
* each REP and SPC record in its slot exactly 5 cycles after its last beat,
  and not a cycle earlier
* no record of any other slot changing, including the records that no node
  has written, which keep the value that reset left

State that reset does not clear starts random. The testbench module
asserts that the stimulus keeps to the packing rule (a packed beat is one
beat of a node of at most LANES, with its slots below 32) and that every
packed write stays inside its slots. The operand styles are uniform, ±127,
values of −3 to 3, one magnitude for every lane, the channel range ±31, a few
strong values among weak ones, zeros, a weak second half and weak values in
the last beat only.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - group
     - stimulus
   * - unpacked, every length
     - each kind at every length it takes (REP-SPC at 8, leaf IF at 2), every
       operand style, one to three nodes back to back in slots from 0
   * - packed, every G
     - each kind at every length up to LANES with F of 2, 3, G − 1, G,
       G + 1, 2G − 1, 32 and a random count, every operand style
   * - ties and saturation
     - equal magnitudes, small values, ±127 and zeros, unpacked in a random
       slot and packed with frames of mixed styles
   * - SPC parity per frame
     - 40 packed SPC steps whose frames have odd and even parity in patterns
       of their own
   * - REP sums near zero and full scale
     - sums of −1, 0, +1, ±127 · N_v and one step inside them at every length,
       and packed steps that mix these sums
   * - record cycle
     - 300 REP and SPC nodes, packed and unpacked, each changing the record of
       its slot, so that the cycle in which it shows is seen
   * - idle cycles between packed beats
     - 120 packed steps with one to three idle cycles between their beats
   * - one slot in consecutive cycles
     - 200 runs of two to five REP and SPC nodes on one slot, back to back
   * - nodes cut short
     - 100 nodes of 4 · LANES and above stopped before their last beat,
       which must leave no record, each followed by a whole node in the
       same slot
   * - other beats between nodes
     - f, g and rate-0 beats and beats not valid with node fields set, which
       must write nothing
   * - random steps
     - 600 random steps, packed and unpacked, back to back or with gaps

Every cycle whose writes match counts one check, as does every record, and a
failure prints the cycle, the beat and the lane or slot with the value seen
and the value expected. The testbench first compares the widths of the ports
with the field layouts it assumes and fails at once when they differ.

Packed jobs in the decode core testbench
----------------------------------------

``make test-core`` runs the decode core testbench ``dv/core/core_tb.cpp`` in
four processes. The runs ``default`` and ``pnr`` (with ``+quick``) decode jobs
of one frame, and the runs ``packed`` and ``packed_pnr`` pass ``+packed`` to
the same two models and decode packed jobs only. The testbench plays the
front end, the profile cache and the selector. A packed job's token carries
F − 1 in its frame count, and its channel buffer holds the frames in the
packed layout of the decoder specification. Each frame is expected as
``decode_l1`` of that frame alone, and the job's bound is the model's
``bound_packed``.

The selector model reads one codeword for each frame, frame f at rank f, and
every bit must equal the model's, with the bits past N zero where N is below
LANES. The job's last token must carry the tag, the status, the frame count,
ATTEMPTS and LIST_USED of 1, and one path. A job that runs without an
interlock stall must report decode cycles equal to the packed bound, and any
other at least the bound. An aborted job's token must leave the core within
16 cycles of the abort.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - jobs
     - stimulus and checks
   * - every length
     - N = 32 to 4,096 at F = 2, 3, 7, 31 and 32 where the packed limit
       allows, noiseless and noisy frames from 0 to 4 dB on random and
       Bhattacharyya masks; the testbench's own walk of the packed charges
       must total the model's bound for every job
   * - leaf roots (DR-40)
     - REP, SPC and rate-1 roots at N = 32 and 64 with F = 2, 3 and 32,
       mixed and weak LLRs; at least one REP root job must hold frames of
       both decisions
   * - last SPC leaves (DR-39)
     - noisy frames at N = 32 to 128 whose last leaf is an SPC node of 4 or
       8, drawn again until every job holds frames that flip the leaf and
       frames that do not; the flip of each frame is found by walking the
       right spine from the channel and the decoded codeword, and must agree
       with the SPC rule
   * - node blocks
     - masks of aligned blocks of each length from 2 to LANES, each of which
       must show every node kind that can occur at that length
   * - aborts
     - an abort at the load of the token and at every cycle of a job of
       N = 4 · LANES with F = 3 and of N = 32 with F = 32, each followed by a
       packed, L = 1 or list job that must be exact; the aborts that land in
       packed steps, in steps issued once a frame and in rate-0 leaves are
       counted from the decode cycles of the aborted token
   * - back to back
     - a packed job of 32 frames at N = 32, an L = 32 job at N = 1,024 and an
       L = 1 job at N = 32,768, every LLR saturated, in both orders (default
       geometry only)
   * - mixed back to back
     - 40 packed and single-frame jobs (16 with ``+quick``) at any frame
       count and list size, codeword reads held back by up to 1,500 cycles,
       and one packed job passed through as INVALID; at least one packed job
       must wait for a codeword release
   * - held codeword
     - a job behind one whose codeword the selector holds, with the packed
       job in front, behind or on both sides; a packed job and a job behind
       one must each be seen waiting for the release

Each job counts one check, as does each case that must be reached, which
prints what it saw.

Front-end testbench
-------------------

``make test-fe`` runs the LLR front end with its channel buffer memory,
combining write-back, ranking, frame split and placement
(``dv/fe/pcp_llr_fe_bench.sv``) in the default and the layout build. The
testbench serves the input read as the DMA does, one stream of
ceil(F · E / 16) beats with the last one short, and ends the stream at once
after an error or a cancel. After each job's token it reads the buffer
through the decoder's port and compares every frame with the model's front
end of that frame alone, placed by the packed layout.

The first part runs every N from 32 to 4,096 (to N_MAX in the layout build)
at E of N, N − 1, N/2 + 3 and a random value, with and without puncturing,
and N = 32 at every E from 1 to 17, each at F = 1, 2, 3, the largest F that
fits and a random count, with the read and the hand-over always ready. A load
of F frames may take at most the cycles of one frame plus (F − 1) ·
(N / 16 + 1). The second part runs 600 random jobs (150 with ``+quick``)
under read backpressure, one in 16 with an error on a random beat, which must
end DMA_ERROR, and one in 16 with an abort at a random cycle, which must end
ABORTED or leave an exact buffer. The run fails unless it has seen a frame
end that shares a beat with the next frame's end, a frame that crosses a
beat, a last frame that ends inside its beat, a failed read and an aborted
load.

Accuracy
--------

``make accuracy`` runs outside make test. Each row runs in a worker process
of its own, the longest first, up to ``ACCURACY_JOBS`` at once (the core
count by default), so the target takes about the time of its longest row.
It prints each row's run time, the total and the number of workers.
``ACCURACY_ROWS`` takes ``all`` or a list of ``check``, ``plain`` (L = 1 and
4), ``chase`` and ``large`` (L = 16 and 32). The ``check`` row tests the
floating-point list decoder itself: it must match a plain per-frame list
decoder on a (64, 40) code at every L from 1 to 32, decode noiseless frames
exactly, and lose fewer frames as L grows. For each code it draws 10,000 frames per Eb/N0 point
(steps of 0.25 dB), decodes them with the fixed-point model and with a
floating-point min-sum decoder in NumPy on the same received values, and
interpolates the Eb/N0 at FER 10⁻² on a logarithmic scale. The requirement
is a gap of at most 0.2 dB. A frame is in error when the decoded codeword
differs from the one sent.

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

At L = 4 the codes carry an 11-bit CRC (polynomial 0x621, initial value
0) among their K information bits, and Eb/N0 counts only the K − 11 payload
bits. The fixed-point side is the model's decode job at ``LIST_SIZE`` 4 with
``OUT_CODEWORD``. The floating-point reference is a bit-by-bit SCL decoder
with four paths, min-sum f, the path metric penalty max(0, −x) for a
decision against the LLR x, a rate-0 subtree charged as one node (which
equals the bit-by-bit sum under this penalty), and the same CRC-aided
selection in rank order. The gap therefore holds the quantization and the
node rules at L > 1, including the limited flips of rate-1 and SPC leaves.

.. list-table::
   :header-rows: 1

   * - code (L = 4, CRC-11)
     - design Eb/N0
     - FER 10⁻², fixed point
     - FER 10⁻², floating point
     - gap
   * - (1024, 512)
     - 2.5 dB
     - 2.04 dB
     - 2.02 dB
     - 0.02 dB
   * - (1024, 860)
     - 4.0 dB
     - 3.84 dB
     - 3.83 dB
     - 0.01 dB
   * - (2048, 1723)
     - 4.25 dB
     - 3.69 dB
     - 3.67 dB
     - 0.03 dB

The Chase rows decode the same CRC-11 codes at L = 1 and L = 4 with
``CHASE_T`` of 4 and ``CHASE_P`` of 16, as decode jobs of the model with
``OUT_CODEWORD``. The floating-point reference runs the same attempt
sequence on y. It ranks the positions by abs(y) with ties to the lower index,
gives the ranked positions of pattern j the value ±10⁶ by the rule of the
decoder specification, and selects as the regular attempt does. The FER
without Chase is taken from the same fixed-point jobs, because a regular
attempt that fails its CRC has returned a wrong codeword. A wrong codeword
with CRC_OK set counts as a frame error, and the last column gives the
number of such frames over every point of the row. A Chase row ends at the
first point where the three rates are below 10⁻².

.. list-table::
   :header-rows: 1

   * - code (CRC-11, T = 4, P = 16)
     - L
     - FER 10⁻², fixed point
     - FER 10⁻², floating point
     - gap
     - FER 10⁻² without Chase
     - gain
     - wrong with CRC_OK, fixed point
   * - (1024, 512)
     - 1
     - 2.76 dB
     - 2.70 dB
     - 0.06 dB
     - 2.81 dB
     - 0.05 dB
     - 13 of 50,000
   * - (1024, 860)
     - 1
     - 4.51 dB
     - 4.47 dB
     - 0.04 dB
     - 4.63 dB
     - 0.12 dB
     - 21 of 50,000
   * - (2048, 1723)
     - 1
     - 4.31 dB
     - 4.27 dB
     - 0.04 dB
     - 4.35 dB
     - 0.04 dB
     - 35 of 50,000
   * - (1024, 512)
     - 4
     - 1.99 dB
     - 1.98 dB
     - 0.01 dB
     - 2.04 dB
     - 0.05 dB
     - 21 of 40,000
   * - (1024, 860)
     - 4
     - 3.76 dB
     - 3.74 dB
     - 0.02 dB
     - 3.84 dB
     - 0.08 dB
     - 50 of 40,000
   * - (2048, 1723)
     - 4
     - 3.65 dB
     - 3.64 dB
     - 0.02 dB
     - 3.69 dB
     - 0.04 dB
     - 62 of 30,000

The points of the L = 4 rows draw the same frames as the rows without
Chase, and the FER without Chase crosses 10⁻² at the same Eb/N0 as in the
table above.

The rows of list sizes 16 and 32 use the same CRC-11 and the same
floating-point list decoder with 16 or 32 paths.

.. list-table::
   :header-rows: 1

   * - code (CRC-11)
     - L
     - FER 10⁻², fixed point
     - FER 10⁻², floating point
     - gap
   * - (2048, 1723)
     - 16
     - 3.45 dB
     - 3.43 dB
     - 0.02 dB
   * - (1024, 512)
     - 32
     - 1.61 dB
     - 1.60 dB
     - 0.01 dB
   * - (1024, 860)
     - 32
     - 3.48 dB
     - 3.45 dB
     - 0.03 dB

Every figure of this section is from one run of ``make accuracy`` with
``ACCURACY_JOBS=4`` on four cores of a machine shared with other jobs. Its
16 rows passed in 3,796 s, the longest, (1024, 860) at L = 32, taking
3,361 s, and the rows 14,867 s in all.

Top-level data tests
--------------------

``make test-data`` builds ``build/data/vl/Vpcp_top`` from ``dv/data`` and
runs every test of the data suite on seed 1 (``DATA_SEED``
selects another). Each test starts from reset, places its rings at random
64-bit bases, builds descriptors, masks and inputs, predicts each job with
the model and compares STATUS, FLAGS, LIST_USED, ATTEMPTS, CHASE, TAG,
RING_INDEX, reserved bytes, every output byte and the guard bytes around the
output.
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
   * - ``error_bound_encode_mask`` to ``error_bound_input_list``
     - an N = 32,768 job with SLVERR on an early burst of one read client
       (the encoder's mask or payload, the decoder's mask, LLR input or
       combining buffer, or the second entry of an LLR scatter list), and
       an abort written 9 cycles after the last beat of the failed
       transfer's bursts at the master port, with CPL_EN clear so that the
       job is still in flight. The record must carry DMA_ERROR and the
       model's other fields, nothing may be written to the job's buffers,
       and a job behind it must be exact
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
     - 360 jobs each of every kind on fixed seeds, with error responses,
       aborts, STOP and resets, described under Random traffic below
   * - ``list_codes``
     - (1024, 512), (1024, 860) and (2048, 1723) at L = 2, 4 and 8 with CRC
       lengths 8, 16 and 24, AWGN frames near FER 10⁻² at L = 1 and
       noiseless frames
   * - ``list_every_n``
     - every N from 32 to 4,096 at L = 8, three values of K each, noiseless
       and AWGN
   * - ``list_leaf_roots``
     - REP, SPC and rate-1 roots (K = 1, N − 1 and N) at L = 8, at N = 32 and
       N = 4,096
   * - ``list_rate_matching``
     - odd E by shortening and E by puncturing at L = 4, every N to 4,096
   * - ``list_tied_metrics``
     - L = 8 with every path metric tied, from all-zero input at three
       lengths and from negative saturated input on an N = 4,096 code whose
       information bits come first, so that its rate-0 right half takes
       every path to 65,535
   * - ``list_wrong_path_passes_crc``
     - at L = 4 and 8 with CRC lengths 1 to 3, frames found with the model on
       a fixed seed in which a wrong path passes the CRC ahead of the path
       sent, once at rank 0 and once below a rank that fails
   * - ``list_right_child_forks``
     - REP, rate-1 and SPC leaves of 2 to N/2 at the right end of the code,
       each a right child after a fork, at L = 2, 4 and 8
   * - ``list_back_to_back``
     - twenty queued jobs switching L (1 to 8), N, CRC length, polynomial,
       initial value and profile, every input byte saturated
   * - ``list_abort_sweep``
     - an L = 8, N = 128 job aborted at steps of about 1 % of its bound over
       its decode, each followed by an L = 4 job that must be exact; an abort
       written within half the bound of the last LLR beat must end the job
       ABORTED
   * - ``list_out_codeword``
     - ``OUT_CODEWORD`` at L = 2, 4 and 8 and five lengths; the information
       bits of the written codeword re-encode to the same codeword
   * - ``list_l32_every_n``
     - every N that L = 16 and L = 32 allow, noiseless and AWGN frames
   * - ``list_l32_leaf_roots``
     - SPC (K = N − 1), REP (K = 1) and rate-1 (K = N) roots at N = 1,024 and
       L = 32 and at N = 2,048 and L = 16, so 31 candidate steps start from a
       single path
   * - ``list_l32_repspc_forks``
     - REP-SPC nodes whose REP and SPC halves both fork, at L = 16 and 32
   * - ``list_l32_codes``
     - noisy (2048, 1723) at L = 16 and (1024, 512) and (1024, 860) at
       L = 32 with an 11-bit CRC
   * - ``list_l32_rate_matching``
     - shortened and punctured codes at L = 16 and 32, among them a
       shortened (1024, 512) at L = 32
   * - ``list_l32_trailing_rate0``
     - N = 32, K = 1 with u0 the information bit and no CRC at L = 2, 8
       and 32, where the trailing rate-0 leaf reverses the metric order
   * - ``list_l32_tied_metrics``
     - L = 32 with every LLR saturated, so that every path metric ties
   * - ``list_l32_wrong_path_passes_crc``
     - frames found with the model in which a wrong path passes a short CRC
       ahead of the path sent at L = 32
   * - ``list_l32_adaptive``
     - adaptive jobs at Lmax 16 and 32 that pass at L = 1, pass on the retry
       and fail both attempts
   * - ``list_l32_chase``
     - Chase jobs at L = 16 and 32 whose patterns pass and fail
   * - ``list_l32_abort_sweep``
     - an L = 32 job aborted at every cycle of a window that spans candidate
       steps and the row copy, each followed by a waiting job that must be
       exact
   * - ``list_l32_back_to_back``
     - an L = 32 job at N = 1,024 followed by an L = 1 job at N = 32,768
       with every LLR saturated, and the reverse, the second as early as the
       interlocks allow
   * - ``list_l32_validation``
     - L = 16 at N = 4,096, L = 32 at N = 2,048, list sizes 0, 3 and 64,
       Lmax 32 without a CRC, and L = 16 and 32 in the build without list
       decoding
   * - ``adaptive_outcomes``
     - adaptive jobs on (1024, 512) with a 16-bit CRC at Lmax of 2, 4 and 8
       (N of 512 where L·N would exceed N_MAX), with frames found by the
       model on a fixed seed that pass at L = 1, that fail at L = 1 and pass
       at Lmax, and that fail both attempts, each with and without
       ``OUT_CODEWORD``; a (128, 64) frame whose wrong L = 1 codeword passes
       a 3-bit CRC and completes without a retry. The job model is checked
       against the flow rebuilt from ``decode_l1`` and ``decode_list``
   * - ``adaptive_dr14``
     - job n, (2048, 1723) with the 11-bit CRC at Lmax = 8, fails its first
       CRC while job n + 1 (plain L = 1, adaptive, or L = 4) has loaded, and
       a plain job follows (DR-14). Job n + 1 must finish its load within
       half the L = 1 bound of job n's last LLR beat, so reads take 1 to 12
       cycles here
   * - ``adaptive_abort_sweep``
     - a (512, 256) job with CRC-8 at Lmax = 4 whose frame retries and
       passes, aborted at 80 steps from its last LLR beat to 200 cycles past
       the start of its result write and at every second cycle around both
       selections, then six times inside its load; each is followed by an
       adaptive (128, 64) job at Lmax = 8 that retries and must be exact
   * - ``adaptive_reset_in_retry``
     - block and memory reset together at three points of the retry of a
       (512, 256) job at Lmax = 8; the block must be idle with no burst for
       500 cycles, and after the rings are set up again the same frame and a
       plain job must be exact
   * - ``adaptive_mixed_back_to_back``
     - 28 queued jobs of N from 32 to 2,048 changing at every job, adaptive
       jobs of each outcome at random Lmax between plain jobs at L = 1 and
       L > 1, some with ``OUT_CODEWORD``
   * - ``chase_pattern_passes``
     - (256, 136) with CRC-8, T = 4 and P = 16 at L = 1, 2, 4 and 8, adaptive
       at Lmax = 4 and (T = 5, P = 32) at Lmax = 8, and T = 1 and T = 6 at
       L = 1, on frames found by the model whose last regular attempt fails
       and whose pattern passes with the sent codeword, every other one with
       ``OUT_CODEWORD``; then a (128, 72) frame that passes on a pattern of 32
       to 63. Every Chase test checks the job model against the attempt
       sequence rebuilt from ``decode_l1``, ``decode_list`` and a ranking and
       pattern written in the test
   * - ``chase_all_patterns_fail``
     - (128, 72) with CRC-8 and P = 2^T at T = 1 to 6 across L = 1 to 8 and
       adaptive, every pattern failing; CHASE 0x80 and the output of the
       same frame with Chase off
   * - ``chase_wrong_path_passes``
     - (128, 64) with a 3-bit CRC at L = 1, 4 and 8, a pattern whose wrong
       path passes the CRC, with and without ``OUT_CODEWORD`` (DR-32)
   * - ``chase_saturated_ties``
     - N = 32 at L = 8 with every input byte at or beyond ±31, so that every
       magnitude ties, at E of 32, 27 and 31 and punctured to 24, with wrong
       signs mostly on the lowest transmitted positions; a pattern passes
   * - ``chase_combine_out_codeword``
     - combining Chase jobs at L = 1, 2, 4 and adaptive Lmax = 8, buffers in
       one piece and behind a list, a pattern passing or every pattern
       failing, then ``OUT_CODEWORD`` alone for each outcome; the buffer
       must hold the sums, never pattern values
   * - ``chase_validation``
     - junk in descriptor bytes 0x0D and 0x38 to 0x3F of L = 1, L = 4,
       adaptive and punctured jobs with Chase off, ``CHASE_P`` with T = 0,
       T = 6 with P = 64 and T equal to E; then T = 7, C = 0, P above 2^T,
       T above E and Chase bits in encode descriptors, each INVALID with no
       access but the descriptor read and the record write (DR-30)
   * - ``packed_frames_byte``
     - junk of 0x03, 0x1F and 0xFF in descriptor byte 0x0D of L = 1, list,
       adaptive, Chase, combining, ``OUT_CODEWORD``, scatter-list and encode
       jobs, first with PACK_EN clear, where each must equal the model's
       result of a clean descriptor, then with PACK_EN set, where each
       descriptor that the build rejects must match the model (DR-42)
   * - ``packed_one_frame``
     - the same job kinds with PACK_EN clear and set and ``FRAMES`` of 0,
       records, outputs and combining buffers compared with each other and
       with the model
   * - ``packed_validation``
     - 34 descriptors with PACK_EN set, each packed check alone and several
       together, INVALID before UNSUPPORTED, encode jobs of more than one
       frame UNSUPPORTED, and packed decode UNSUPPORTED in the build without
       list decoding; every rejected descriptor does no access but its
       descriptor read and record write, and a descriptor that the build
       accepts is left to the packed decode tests; also on the layout build
   * - ``packed_frames_byte_enabled``
     - byte 0x0D of 0x03 on a decode with a 63-byte result buffer, with
       ``OUT_CODEWORD``, shortened with scatter lists, at L = 4, adaptive and
       with Chase, with an error response on any read past the job's own
       input; with PACK_EN clear each job has one frame, and with PACK_EN set
       the four frames must match the model (DR-42)
   * - ``packed_noiseless_every_n``
     - noiseless packed jobs at every N from 32 to 4,096 with F of 2, 3, 7,
       31 and 32 where the packed limit allows, random K, with and without a
       CRC
   * - ``packed_leaf_roots``
     - REP, SPC and rate-1 roots at N = 32 and 64 with F = 2, 3 and 32,
       noisy and noiseless frames side by side (DR-40); also on the layout
       build
   * - ``packed_spc_flips``
     - noisy frames whose last leaf is an SPC node of 8, of 4, or of 4 inside
       a REP-SPC node, at N = 32 to 128 with F of 4, 7 and 32, each frame
       found by the model so that the leaf flips in some frames and not in
       others (DR-39)
   * - ``packed_crc_mixed``
     - noisy jobs at N = 32 to 1,024 whose frames pass and fail their CRC in
       a mixed pattern, so that CRC_OK is clear, beside jobs whose frames all
       pass or all fail
   * - ``packed_rate_matching``
     - E below 16 so that a beat holds several frames, odd E by shortening,
       puncturing, ``OUT_CODEWORD`` and scatter lists whose entries end inside
       frames; each codeword output re-encodes to zero frozen bits
   * - ``packed_aborts``
     - a (256, 128) job of 16 frames aborted in its load, at seven points of
       its decode and in its selection, each with a job of 32 frames behind
       it; ABORTED with no result byte written, OK or ABORTED in selection
   * - ``packed_dma_errors``
     - 20 frames of (128, 64) with a read error in frame 0 and in the last
       frame, an error on an input list entry, a zero-length input entry,
       a write error in frame 0 and in the last frame, and an error on a
       result list entry, each with a job behind it that must be exact
   * - ``packed_back_to_back``
     - a packed job of 32 saturated frames at N = 32, an L = 32 job at
       N = 1,024 and an L = 1 job at N = 32,768 back to back under memory
       stress, in both orders
   * - ``packed_reset``
     - reset of block and memory in the load, at two points of the decode
       and in the selection of a packed job of 32 frames, and STOP until IDLE
       then a reset of the block alone, each with an access in the first
       cycle after reset and exact jobs afterwards
   * - ``packed_layout_frames``
     - 32 frames at N = 32, 64 and 128, the most that an N_MAX of 4,096
       allows, with and without a CRC and ``OUT_CODEWORD``; also on the
       layout build
   * - ``chase_abort_each_pattern``
     - (256, 136) jobs whose eight (L = 1) or six (L = 4) patterns all fail,
       aborted at about five points per attempt from the last LLR beat to the
       end of the job, each followed by a plain job; ABORTED must report an
       ATTEMPTS count within the job's, CHASE 0x80 exactly when a pattern
       started, no output write, and every pattern must be hit. The same
       sweep on a combining job from 24 cycles after its reads end must
       complete OK with the sums every time (DR-31)
   * - ``chase_ranking``
     - ten codes: full length, shortened, punctured and combining, at
       L = 1 to 8 with T of 5 or 6 and P = 2^T, half with magnitudes from a
       set of three so that ranks tie; each frame passes on a pattern above
       zero (DR-33)
   * - ``chase_dr34_back_to_back``
     - a (1024, 540) job at L = 4 that passes on pattern 2 or later,
       followed at once by an N = 512 or 2,048 job whose frame the model
       decodes differently when that pattern is forced onto it, and by a
       third job, with reads of 1 to 8 cycles (DR-34)
   * - ``chase_record_cycles``
     - the same frame with Chase off and on, at L = 1, 2 and 4 and adaptive;
       the decode cycles per pattern must be within 5 % and 16 cycles of the
       regular attempt's, and SELECT_CYCLES must grow by at least one cycle
       per pattern
   * - ``chase_reset``
     - block and memory reset at four points of the patterns of a (256, 136)
       job at L = 4, and STOP during its patterns until IDLE followed by a
       reset of the block alone; the first register read is taken in the
       first cycle after reset, and the same jobs must be exact afterwards
   * - ``comb_transmissions``
     - transmissions 1 to 4 of one frame combined into a zeroed buffer at
       N = 32, 256, 1,024 and 4,096, AWGN from −1 to 2 dB, one code with
       ``OUT_CODEWORD`` and an input scatter list; the record, the result and
       every byte of the buffer are checked after each job
   * - ``comb_saturation``
     - stored bytes over the whole signed range against input bytes at and
       beyond ±31, so that sums clamp at both ends, three jobs
   * - ``comb_rate_matching``
     - shortened codes with odd E and punctured codes, three transmissions
       each; removed positions add +31 and 0 to their stored bytes
   * - ``comb_scatter_odd``
     - buffers in 2, 5 and 9 pieces at odd addresses with odd lengths, a
       piece of one byte, a piece across a 4 KB boundary and a last entry
       longer than the buffer, whose extra bytes must stay untouched; a
       buffer in one piece across a 4 KB boundary
   * - ``comb_failures``
     - after a first transmission, jobs that fail through a combining list
       that ends early, an input list that ends early, SLVERR on the LLR
       input, SLVERR on the combining read, and an abort with the combining
       read or the LLR read held; each leaves the buffer untouched with no
       combining write, and the same transmission resubmitted is added once
       (DR-6)
   * - ``comb_abort_sweep``
     - an N = 256 combining job aborted every 11 cycles from 0 to 700 cycles
       after its doorbell; ABORTED must leave the buffer untouched, and the
       resubmission must give the sums of one addition (DR-6)
   * - ``comb_order_dr7``
     - ring indices 10 to 12: job 10 combines into B with its write
       responses held for 3,000 cycles, job 11 does not combine, job 12
       combines into B and must read B only after the responses (DR-7)
   * - ``comb_back_to_back_dr13``
     - two jobs on one buffer with the LLR reads of the first held, so that
       its write-back has not begun, and the second must not read the
       buffer (DR-13); then six queued jobs on two buffers, one job without
       combining among them, with a slow write channel
   * - ``comb_write_error``
     - SLVERR on one beat of the write-back, in a buffer of one piece and
       of three pieces, ends DMA_ERROR with COMB_UNDEFINED; after software
       rewrites the buffer the next job is exact
   * - ``comb_record_flags``
     - one job for each outcome of the combining flags: SLVERR on the result
       write after the write-back (DMA_ERROR, COMB_WRITTEN, the sums in the
       buffer), SLVERR on the LLR input (DMA_ERROR, no flag, the buffer
       untouched), SLVERR on a write of the write-back, and SLVERR on, or a
       zero length in, the second list entry as the write-back reads it
       (DMA_ERROR or SG_ERROR, COMB_UNDEFINED, the pieces behind that entry
       untouched); each is followed by an exact job on the same buffer
       (DR-23)
   * - ``review_dr23_result_write_error``
     - a (1024, 512) combining job, buffer in one piece and behind a list,
       whose result writes answer SLVERR after every write-back burst has
       answered OKAY; DMA_ERROR with COMB_WRITTEN and the buffer holding the
       sums (DR-23)
   * - ``review_dr23_input_read_error``
     - SLVERR on the LLR input of a combining job; DMA_ERROR with both
       combining flags clear, no write-back burst and the buffer untouched
       (DR-23)
   * - ``review_dr23_writeback_list_error``
     - the second read of the second combining list entry, which belongs to
       the write-back walk, answers SLVERR and is held until the first
       piece's write-back has begun; DMA_ERROR with COMB_UNDEFINED, every
       byte of the buffer old or new (DR-23)
   * - ``review_dr23_writeback_write_error``
     - SLVERR on one byte of the write-back, buffer in one piece and behind
       a list; DMA_ERROR with COMB_UNDEFINED, every byte old or new (DR-23)
   * - ``review_dr23_abort_sweep``
     - a (512, 256) combining job aborted at every cycle from 0 to 299
       cycles after its doorbell and every 9 cycles from there to 1,398;
       ABORTED must report both flags clear with the buffer untouched, OK
       must report COMB_WRITTEN with the sums; both outcomes must occur
       (DR-23)
   * - ``review_dr24_early_end``
     - encode jobs A, B and C back to back at N = 32,768 (K = 29,492) and
       N = 1,024 (K = 600), C = 24, B with another mask; B ends early
       through SLVERR at 300/512 of its payload, ENC_ABORT once half its
       payload beats have arrived with the rest held, or a mask with one
       frozen bit too many; A and C exact against the model and the galois
       reference, B's status, no write burst into B's output and its buffer
       unchanged (DR-24)
   * - ``review_independent_walkers``
     - three rounds of two N = 2,048 encode frames with payload and output
       lists and two (1024, 512) combining jobs with input, combining and
       result lists, pieces of 16 to 64 bytes, read latency of 20 to 80
       cycles, WREADY 25 %, AWREADY 40 % and BVALID 30 %; every output and
       sum exact with no hang
   * - ``review_walkers_writes_held``
     - two N = 2,048 encode frames with payload and output lists and a
       (1024, 512) combining job with every buffer in pieces of 16 to 64
       bytes, WREADY held low for 6,000 cycles after the first encode
       output burst; no record meanwhile, at least one payload read of the
       second frame and a read of every LLR piece of the combining job, then
       every output and sum exact
   * - ``cover_hole_comb_wait_abort``
     - job A combines into B with its write responses held, and job B2
       combines into B behind it, so B2 waits (DR-7, DR-13); B2 is aborted
       0 to 600 cycles into the wait, in half the runs with a third job on
       B queued and aborted as well; no LLR or combining read of the
       waiting jobs, every aborted job ABORTED with neither combining flag,
       A OK with ``COMB_WRITTEN``, B holding A's sums, and each resubmission
       added once
   * - ``cover_hole_comb_read_end_abort``
     - the same two jobs with A's responses released after 200 cycles and
       the fast memory, so that every run repeats the timing of a
       calibration run; the abort of B2 is swept one cycle at a time from
       30 cycles before to 10 cycles after the end of B2's reads, ABORTED
       leaving A's sums and OK leaving B2's, and both outcomes must occur
   * - ``cover_hole_comb_wb_backpressure``
     - four rounds of two combining jobs on two N = 1,024 buffers among
       N = 4,096 decodes with ``OUT_CODEWORD`` and two N = 4,096 encodes,
       with AWREADY, WREADY or both held low in stretches of 40 to 600
       cycles, and both held for such a stretch whenever a write-back
       address (ID 1) would meet a free AW channel; every result and buffer
       exact, every combining record with ``COMB_WRITTEN``, and at least
       100 cycles of AW and of W backpressure on the write-back bursts
   * - ``cover_hole_cpl_backpressure``
     - 144 jobs in batches of 12 behind one doorbell, each batch seven
       N = 32 decodes, four N = 32 encodes and one N = 4,096 encode, with
       AWREADY and WREADY held low in stretches of 1 to 64 cycles, or of
       100 to 1,500 cycles in every other batch; every record exact in the
       ring, CPL_PROD equal to the job count, and at least 200 cycles with
       a W beat of a completion record held
   * - ``cover_points``
     - runs last and fails unless every cover point below was hit

Every list test takes its lengths from the build, so that L·N never exceeds
N_MAX. ``make test-data`` also builds the layout configuration (16 lanes,
N_MAX of 4,096) and runs every list test but ``list_codes`` on it, with L·N
up to 4,096, together with ``packed_validation``, ``packed_leaf_roots`` and
``packed_layout_frames``. The two runs end in one closing line.

The packed decode tests (``dv/data/test_packed_decode.cpp``) first read CAP
and fail unless bit 19 is set exactly where the model accepts packed decode,
which is every build with list decoding. Each job is predicted by the model's
packed decode, and before it is queued the model's result of every frame must
equal the same frame decoded alone as a job of one frame, and a noiseless
frame without puncturing must decode to its codeword. Beyond the record
fields, every frame's result bytes and CRC_PASS bit are compared with the
model, and the bytes around the result buffer must be unchanged. A job that
fails or is aborted before its write-back must leave its result buffer
untouched. The ratio of ``CYCLES`` to the packed bound is printed for every
job. In the build without list decoding every such job must complete
UNSUPPORTED, as the model predicts, with its result buffer untouched.

Every combining job is checked beyond the model. When its record is read,
the buffer holds the model's sums, its guard bytes and the bytes past a long
last entry are unchanged, and no combining write response is outstanding.
Its write-back begins after its last LLR and combining read has ended. No
combining read (ID 3) is accepted while a combining write burst (ID 1) is
outstanding. A job that fails, or that the build does not support, writes no
combining burst. COMB_WRITTEN is expected on every combining job that
completes OK and on no other job of these tests but ``comb_record_flags``'s
failed result write, and COMB_UNDEFINED on the failed write-backs only. The
tests set both flags from the record rules of the interface specification
and the fault they inject.

The reduced builds run as two suites of make test, ``data-nolist`` with the
list, adaptive and packed tests, ``chase_pattern_passes``, ``chase_all_patterns_fail``,
``chase_abort_each_pattern``, ``chase_reset`` and ``random_traffic_1``, and
``data-nocombine`` with the combining and packed tests, ``chase_combine_out_codeword``,
``chase_ranking`` and ``random_traffic_2``. The model takes the build's options
from the same defines, so a job that needs the missing feature expects
UNSUPPORTED and every other job is exact. These tests are linked into the
reduced binaries of the top-level testbench, so each configuration is
compiled once.

The abort variants of ``stage_errors`` aim at a stage by timing, so either
ABORTED or OK is accepted there. The decode abort is written 200 cycles after
the last LLR beat. For the select abort a codeword job ahead of it is stuck
in write-back with the W channel held, so the job waits for the selector
after its decode, and the abort is written 1.25 bound lengths after its last
LLR beat. Errors in the compile and load stages expect DMA_ERROR with
LIST_USED and ATTEMPTS of 0, and a write-back error expects DMA_ERROR with
both of 1, because the decode ran.

The adaptive abort and reset tests place their writes from a calibration of
the same frame, run once as a plain L = 1 job and once as the adaptive job
without an abort. The first gives the decode and select cycles of the first
attempt, the second those of both attempts and the cycle of the first
result write after the last LLR beat. The retry cannot start later than that
write less its decode cycles, nor end earlier than the two attempts' decode
cycles after the last LLR beat, and an abort between these points, 32 and 64
cycles inside them, must report ATTEMPTS of 2 and LIST_USED of Lmax. An
abort within half the first attempt must end the job ABORTED with at most
one attempt, as must one written with two or more LLR beats still to come,
and one written 64 cycles after the first result write must leave the
job OK. Every ABORTED adaptive record must report 0 and 0, 1 and 1, or 2 and
Lmax, CRC_OK clear and CYCLES within 16 cycles of the attempts it reports, and
an abort written 24 cycles or more after another must not find the job at an
earlier point.

Random traffic
~~~~~~~~~~~~~~

The random traffic tests (``dv/data/test_random.cpp``, with the code and
frame generators in ``dv/data/random_stimulus.h`` and the record, buffer and
burst checks in ``dv/data/random_checks.h``) send one stream of jobs
of every kind through small rings that wrap, on fixed seeds. The memory
draws its latencies and its read and write backpressure from the seed. The
suite seed (``DATA_SEED``) moves every stream when it differs from 1.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - stimulus
     - content
   * - decode
     - L = 1 at any N, L = 2 to 32 and adaptive jobs with Lmax of 2 to 32
       at N up to 4,096 with L·N within N_MAX (about 6 % of list draws at
       each of L = 16 and 32, most of them at N = 32 to 256), random K, E by shortening or
       puncturing, CRC lengths 0 to 24 with random polynomials, reliability,
       shuffled and periodic masks, profile IDs reused with flushes; Chase on
       30 % of the jobs with a CRC up to N = 8,192, T of 1 to 6, P up to 2^T
       where N ≤ 256 and L ≤ 2, up to 8 to N = 2,048 and up to 3 beyond
   * - frames
     - noiseless, saturated with a few flipped signs, BPSK over AWGN at −1
       to 6 dB Eb/N0, or random bytes, so that CRC failures and adaptive
       retries occur
   * - combining
     - four buffers, each bound to one code and payload, taking up to three
       queued retransmissions at a time at any L; software starts a buffer
       afresh with zeros, an earlier reception or random bytes
   * - encode
     - random N, K, E, CRC and masks, and bursts of long frames
   * - packed
     - where CAP bit 19 reads set, a quarter of the plain decode draws become
       packed jobs of 2 to 32 frames at N = 32 to 256 within the packed
       limit, at L = 1 with random K, E, rate matching, CRC,
       ``OUT_CODEWORD`` and scatter lists, with PACK_EN set for the stream;
       their results are compared with the model's packed decode as a whole,
       and a stream with bit 19 set fails when it queued no packed job
   * - buffers
     - scatter lists on the input, result and combining buffers, junk in the
       reserved and unused descriptor fields, buffers that straddle 4 KB
   * - failures
     - descriptors that fail validation, K off the mask, SLVERR or DECERR on a
       few bytes of one mask, input, result, combining buffer or scatter
       list, a combining list entry that fails on the write-back's walk
       (an error response, a zero length or an early last flag), a failed
       descriptor read, failed record writes, aborts by ring index at random
       cycles, and aborts aimed at jobs that have failed or will fail
   * - control
     - a completion consumer that lags until the ring is full, STOP until
       IDLE then resume, STOP until IDLE then a reset of the block alone,
       and a reset of the block and the memory together in mid-traffic

Every record, every output byte and the guard bytes around it are compared
with the model. A combining job whose buffer has an earlier job in flight is
predicted when that job's record is read, because the record's COMB_WRITTEN
and COMB_UNDEFINED flags tell what the buffer then holds. The buffer is
compared byte for byte whenever no job on it is in flight. A buffer marked
undefined, or one that a job lost to a reset may have written, is written
again by software before its next job. The jobs without a record at a
reset are dropped, and every other job must complete exactly once.

The invariants below are asserted on every frame.

* A noiseless frame without puncturing or combining returns the bits sent,
  with CRC_OK set when it has a CRC. On a mask that is not domination
  contiguous a list may select another path that passes the CRC, so such a
  frame is exempt when its information bits do not carry the CRC.
* An ``OUT_CODEWORD`` result re-encodes to zero frozen bits, and on a
  reliability mask without rate matching its information bits re-encode to
  the same codeword.
* No job writes its result without OK, unless an injected error hit its
  result, result list or sums. No decode job whose K differs from the mask
  reads its LLRs, and every burst lies in a buffer of its client.
* The list manager's assertions are compiled in (``--assert``), and any
  assertion in the design fails the test.
* ``irq_o`` follows every record write response and every W1C.
* At IDLE after STOP every fetched job has its record, and the consumer
  indices stay still while STOP holds, also with jobs rung after STOP. A
  halted descriptor ring stops on its failed entry, raises its cause and
  resumes there once the enable bit is cleared and set again. A halted
  completion ring raises CPL_RING_ERR and keeps CPL_PROD still, and after
  CPL_EN is cleared and set every job still has exactly one record, in
  order.

Where the specification allows two outcomes, both are accepted and counted.
An abort that may meet the end of the descriptor read, or that comes after
the job's inputs have arrived, accepts ABORTED or the job's own status, and
a combining job then holds its old contents or the new sums to match. An
abort before every input beat has arrived must end the job ABORTED with
LIST_USED and ATTEMPTS of 0. An aborted job reports 0 and 0, 1 and 1
(L = 1 and adaptive), L and 1 (list) or Lmax and 2 (adaptive). A failed
result write reports the attempts the model gives, a failed result list or
write of the sums any prefix of them, and any other failed read none. A
Chase job may also end with the list size of its last regular attempt and
any count from its regular attempts to the model's ATTEMPTS, with CHASE 0x80
exactly when the count passes its regular attempts and 0 otherwise.
A combining job queued behind another job on its buffer accepts either
outcome of any abort, because its bursts cannot be told from that job's by
address.

Aborts are also aimed at jobs with an injected error. For a read error, an
abort written more than 4 cycles before the error response reaches the port
must end a fetched job ABORTED. This margin is the testbench's allowance for
the block's internal latency, not a figure of the specification. One written
more than 8 cycles after the last beat of the failed transfer's bursts must
leave the job's own status, and either outcome is accepted in between. The
failed transfer's bursts are the reads of its client in its buffer and,
for a buffer behind a scatter list, the reads of the list's entries,
including any burst accepted after the error response. The interface specification presents the
failed beat at the client port once these have returned and gives the DMA no
further delay, so the beat is taken to be valid in the cycle after the last
of them, and the 8 cycles are the specification's bound from that cycle.
For the late aborts the record is held back with CPL_EN clear, so that the
abort still finds the job in flight. An abort of a halted
ring's failed entry must have no effect. The write-back list fault breaks one
entry of a combining list on its second read, the write-back's, after the
load has read every entry once. The record must report DMA_ERROR, or
SG_ERROR for a zero length or an early last flag, with COMB_UNDEFINED, and
every byte of the buffer must then hold its old value or its sum.

Part of the Chase jobs are aimed at their patterns. For 40 % of them the
frame is built from the ranking rule: the T ranked positions get the lowest
magnitudes, and the positions that pattern j forces get wrong signs, so
pattern j sees every sign right. The model decodes up to six such frames
with Chase off and keeps the first whose regular attempts fail. The codeword
sent carries its own CRC even on masks that are not domination contiguous.
Part of the aborts are timed into the patterns: the decode ring is drained,
a Chase job with a long code and every pattern it may take runs alone, and
the abort is written at the last input beat plus the bounds of its regular
attempts plus 35 to 80 % of the bounds of its patterns. A plain job counts
as aborted in its patterns when it ends ABORTED with ATTEMPTS above its
regular attempts. A combining job, which cannot be aborted after its load,
counts when its record is OK with RAN set and the abort was written inside
its patterns by those bounds. A stream fails when no pattern passed, when no
aimed abort ended a plain job in its patterns, or, in builds with
combining, when no abort was shown inside a combining job's patterns. The
bounds used are the testbench's reading of the specification (decoding
starts after the last input beat, and an attempt takes at least its bound),
and the 64 cycles allowed from a combining job's last read beat to its
write-back are the testbench's figure.

A list of 16 or 32 corrects the ranked errors of such a frame alone, so at
those sizes the frame also carries wrong signs just above the ranked
magnitudes, one more on each of up to eight trials, until the model finds
the regular attempts failing and a pattern passing. Until a stream has had
such a job pass on its pattern, every decode job without ``COMBINE`` drawn
at L or Lmax of 16 or 32 with a CRC is aimed at a passing pattern. After that, 40 % of these aims
take a noisy frame that the model confirms fails the regular attempts
instead. Adaptive retries run on noisy frames that fail at L = 1.
Descriptors with L = 16 or 32 past the list rule complete INVALID. A stream
of the default or nocombine build fails when it has no OK list job at
L = 16 or at L = 32, no OK adaptive job that retried at each Lmax of 2, 4,
8, 16 and 32, no OK Chase job at L = 16 or 32 that ran patterns, or none
there whose frame was aimed at a pattern and passed on one. A missing kind
is topped up with up to four forced jobs late in the stream before that
check, so the check shows that each kind completes, not the share that the
draws give it.

Aborts are also aimed at the list phases of L = 16 and 32 jobs. The three
draws after the first run of aborts aimed at patterns are replaced by aimed
jobs, each of which runs alone on a drained decode ring. The first two are
list jobs at L = 16 or 32 without ``COMBINE``, one aimed at a candidate step and
one at a row copy. The testbench walks the decoder specification's list
charges over the model's compiled records, which places every candidate
step and copy in decode cycles from the attempt's first step, and the walk
must total the model's bound. A step or copy that ends at least 32 cycles
before the attempt does is drawn, and the abort is written at its decode
cycle after the last LLR beat plus 16 cycles. These 16 cycles are the
testbench's figure. The aborted records of the first runs reported CYCLES
14 to 16 below the abort's distance from the last LLR beat. The job must end
ABORTED, since an OK record fails the timing check below. Its record must
carry CHASE and FLAGS of 0, and its CYCLES must not pass the abort's
distance from the last LLR beat by more than 19: 4 cycles for the abort to
reach the core and the 16 in which the specification lets an aborted job
leave it, less the cycle in which the last beat arrives. The abort
counts as shown in its window when the record reports LIST_USED of L,
ATTEMPTS of 1 and CYCLES from the window's first cycle to 16 cycles past its
last. This is as fine as the record can place it, so an abort shown in a
row copy may have reached the core in the candidate step before it.

The third aimed job is a decode job without ``COMBINE`` at any L. Once its
last LLR beat has arrived, the memory holds every AW. When the job's result
write request appears at the port, its write-back has begun, and an abort
written 0 to 20 cycles later must leave it OK. As for every OK job without
``COMBINE`` that an abort reached after its inputs had arrived, the abort
must then have been written no earlier than 4 cycles before the last LLR
beat plus the record's CYCLES. An aim that falls short is tried once more
in its slot, and again in place of a draw after the last run of aborts
aimed at patterns. A stream fails when no abort was shown in a candidate
step or in a row copy (in builds with list decoding), or when no OK job was
checked against an abort written after its last input beat.

``make random-long`` runs the three tests on 16 further suite seeds
(``RANDOM_LONG_SEEDS``), one process per seed, with up to ``JOBS`` at once.
It is not part of make test.

Cover points
~~~~~~~~~~~~

A cover point is counted when the model predicts the case and the block's
record agrees. The 91 points below are counted by the ``cover_points`` test
at the end of the data suite, and ``make coverage`` reads its count from the
suite's run on the default build.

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
   * - list
     - an OK decode at L = 2, 4, 8, 16 and 32, CRC_OK set and clear with a
       CRC at L > 1, a list job ABORTED, an L = 32 job ABORTED, a Chase
       pattern passing at L = 16 and at L = 32

Performance
-----------

``make perf`` runs the performance tests of the same binary outside
make test, with memory that answers without delay. The decode run
queues eight (32768, 29492) frames at L = 1 and reports the worst ratio of
``CYCLES`` to the bound (target 1.1) and the information throughput at
333 MHz from the spacing of the first and last records (target 1 Gbit/s).
Information throughput counts the K − C payload bits of a frame.
The encode run queues eight N = 32,768 frames with four decode jobs loading
beside them and reports coded bits per cycle from the spacing of the first
and last encode records (target 32). The list run queues eight (2048, 1723)
frames with an 11-bit CRC at L = 4 and reports the worst ratio of ``CYCLES``
to the list bound (target 1.15).

The long-list run queues (2048, 1723) frames at L = 16 and (1024, 512)
frames at L = 32, each with an 11-bit CRC, and reports the worst ratio of
``CYCLES`` to the list bound (target 1.15) and the information throughput at
333 MHz. The adaptive long-list run decodes 2,000 (1024, 512) frames with the
11-bit CRC at 2.80 dB, where the L = 1 frame-error rate is 10⁻², as adaptive
jobs at Lmax = 32 and as plain L = 1 jobs, and reports the average ``CYCLES``
ratio, which has no target.

The Chase decode run repeats the decode run with an 11-bit CRC, T = 4 and
P = 16, on eight frames that the model decodes at once, and reports the same
ratio and the information throughput (targets 1.1 and 1 Gbit/s). The Chase
pattern run decodes one frame with Chase off and on, (32768, 29492) at L = 1
with four patterns and (2048, 1723) at L = 4 with eight, all failing, and
reports the decode cycles that the patterns add per pattern over the bound of
a pattern attempt (targets 1.1 and 1.15).

The adaptive run decodes 2,000 (2048, 1723) frames with the 11-bit CRC at
4.35 dB, once as adaptive jobs at Lmax = 8 and once as plain L = 1 jobs, and
reports the average ``CYCLES`` of the adaptive jobs over that of the L = 1
jobs (target 1.3) and the cycles per frame from the first doorbell to the
last record. At 4.35 dB the L = 1 frame-error rate of these frames is 10⁻².
``make adaptive-ebn0`` finds this point with the model, bisecting Eb/N0 over
10,000 frames a point on the frames and construction of the data suite, in
about 35 seconds. The adaptive run takes about two and a half minutes on one
core. Adaptive jobs cost cycles end to end beyond their retries, because the
next job is kept out of the core until the selector has checked the first
attempt's CRC.

The packed decode run (``perf_packed_decode``) queues four packed jobs of 32
noisy frames each at 3 dB, for (32, 16) with a 6-bit CRC and for (64, 32),
(128, 64), (256, 128) and (1024, 512) with an 11-bit CRC, then the same 128
frames as jobs of one frame. It
reports the worst ratio of ``CYCLES`` to the packed bound (target 1.1) and
frames per 1,000 cycles from the doorbell to the last record, for the packed
jobs and for the single jobs (target 160 for the packed jobs at N = 32). The
run fails when CAP bit 19 is clear, when a job is not OK with the model's
record and output, or when a target is missed.

The rate runs measure short jobs, for which the fetch, the completion writer
and the DMA rather than the decode core set the pace. They queue 64 jobs of
one length behind a single doorbell, decode jobs at L = 1 and encode jobs with
K = N / 2 at N = 32, 256 and 1,024, and report jobs per 1,000 cycles from the
spacing of the first and last record writes. Each length runs once with the
memory's default latency of one cycle and once with every read and write
answered after 40 cycles. The scatter-list run loads the
8 KB input of an N = 8,192 decode job once from a plain buffer and once from
128 pieces of 64 bytes, with every read and write answered after 40 cycles,
and reports the cycles from the first input or list read to the last input
beat. These figures have no target. The runs fail only when a job does not
complete OK with the model's record and output, or when the record writes do
not number one per job.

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
   * - (2048, 1723) with an 11-bit CRC at L = 4, decode cycles over the list bound, worst of 8 frames
     - 1.005 (3,030 of 3,016)
     - 1.15
   * - encoder, N = 32,768, with decode loads beside it
     - 45.1 coded bits a cycle (726 cycles a frame)
     - 32
   * - short decode jobs at L = 1, N = 32, 256 and 1,024, jobs per 1,000 cycles, memory latency of one cycle
     - 20.9, 8.85, 2.87
     - 
   * - the same with a memory latency of 40 cycles
     - 9.44, 6.32, 2.87
     - 
   * - short encode jobs, N = 32, 256 and 1,024, jobs per 1,000 cycles, memory latency of one cycle
     - 57.5, 56.4, 34.4
     - 
   * - the same with a memory latency of 40 cycles
     - 17.8, 17.7, 14.9
     - 
   * - 8 KB decode input at a latency of 40 cycles, cycles from the first read to the last beat
     - 5,677 in 64-byte pieces, 552 from a plain buffer
     - 
   * - (2048, 1723) with an 11-bit CRC, adaptive at Lmax = 8 and 4.35 dB, average decode cycles over those at L = 1, 2,000 frames
     - 1.062 (496.9 over 468.0, 13 frames retried)
     - 1.3
   * - the same frames end to end, cycles a frame
     - 562.2 adaptive, 481.1 at L = 1
     - none

``make random-long`` ran the three random traffic tests on suite seeds 2 to
17, 48 streams of 360 jobs, on the RTL of release 1.1, and all 48 passed.
It ran four seeds at a time beside other runs on an 8-core machine and took
about 25 minutes. The counts below are the sums over the streams, and are of
that release's traffic. The traffic with the list-phase and late aborts and
every Lmax was run on seeds 2 to 5 only, where its 12 streams passed (see
the README).

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - jobs and events
     - count
   * - decode jobs, combining jobs included
     - 9,323
   * - decode jobs OK at L = 1, 2, 4 and 8
     - 2,844, 806, 781, 886
   * - adaptive jobs OK, and those retried
     - 1,863, 1,107
   * - OK decode jobs whose CRC failed
     - 2,664
   * - Chase jobs OK at L = 1, in lists and adaptive, those that ran patterns,
       and those that passed on one
     - 579, 474, 564, 811, 117
   * - encode jobs
     - 9,178
   * - combining jobs, and those queued behind another on their buffer
     - 2,814, 621
   * - combining records with the sums written, undefined, untouched
     - 2,132, 98, 485
   * - descriptors that failed validation
     - 1,206
   * - error responses on a mask, input, input list, result, result list,
       combining read, combining list, combining write and the write-back's
       list walk
     - 124, 175, 143, 160, 138, 45, 37, 79, 112
   * - write-back list walks broken, of which reported COMB_UNDEFINED
     - 63, 62
   * - failed write-backs that left old and new bytes
     - 76
   * - noiseless frames decoded exactly, codeword outputs re-encoded
     - 750, 1,432
   * - aborts, of which must abort, either, after write-back began, no effect
     - 4,396, 1,488, 547, 312, 1,215
   * - jobs under an either-outcome abort that ended ABORTED, with their own
       status
     - 323, 210
   * - aborts aimed at jobs with an injected error (own status kept,
       ABORTED, either), and at a halted ring's failed entry
     - 600 (255, 263, 45), 170
   * - STOP until IDLE, resets of the block alone, of block and memory,
       jobs lost to them
     - 253, 48, 48, 577
   * - failed descriptor reads, failed record writes
     - 244, 217
   * - cycles
     - 24.7 million

The decode core's own testbench finds the decode cycles of every job that
does not wait for the selector equal to the bound. The default build of
``make test-data`` ran every data test in 146 seconds on a shared, loaded
machine after its build. Its three random traffic tests take about 40 seconds of
one core when run alone.

Gate-level test
---------------

``make gates`` synthesizes the reduced top of the layout configuration (16
lanes, N_MAX of 4,096) into one netlist and runs it in two testbenches with
the ASAP7 cell models and the behavioural models of the memory macros. The
cell models carry no delays, so these runs check the logic of the netlist and
its start from reset, not its timing.

The first testbench is the top-level C++ harness built on the netlist, with
every register starting from a random value. It runs ``gates_list_decode``
(``dv/gates/test_gates.cpp``), which queues the five decode jobs below on one
ring and compares every output byte and every completion record field with
the model, as the data tests do. Every mask is the Bhattacharyya construction
designed at 2.0 dB.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - job
     - frame
   * - (128, 48) with an 11-bit CRC at L = 1
     - noisy, 2.0 dB
   * - (128, 48) with an 11-bit CRC at L = 4
     - noisy, 2.0 dB
   * - (128, 48) with an 11-bit CRC at L = 1, Chase with T = 3 and P = 8
     - noisy, 2.0 dB; the regular attempt fails and a pattern above 0
       passes with the sent codeword
   * - (128, 64) with a 16-bit CRC at L = 32
     - noisy, 1.5 dB; L = 1 and L = 16 miss the sent codeword and L = 32
       returns it with CRC_OK
   * - (256, 128) with an 11-bit CRC at L = 16, codeword output
     - noisy, 1.5 dB; L = 1 and L = 8 miss the sent codeword and L = 16
       returns it with CRC_OK

L·N of the two list jobs is 4,096, the largest that the configuration
accepts. The frames of the Chase and list jobs are found by running the model
on seeded noisy frames until one meets the condition in the table, so every
run decodes the same frames. Because the halved list misses the sent
codeword, the result of each list job depends on paths ranked in the lower
half of its list. Beyond the comparison with the model, the test checks that
the model's records of these jobs show what the table asks. The block's
records of the list jobs must show CRC_OK, one attempt and LIST_USED of 32
and 16, and that of the Chase job CRC_OK, the passing pattern and two more
attempts than the pattern's number.

The second testbench (``dv/gates/pcp_reset_x_tb.sv``) runs the netlist from
X in the four-state simulator. Reset is held for 8 cycles with every input
idle, and the run fails if a handshake output or ``irq_o`` is unknown in any
of the 64 cycles after its release.

In the last run, on the RTL of this tree, synthesis gave 909,046 cells, of
them 188,107 registers and 47 fakeregfile_128x64 macros, and met the 3.0 ns
clock by 3 ps by its own estimate. The test passed with 74 checks in 6,249
cycles, the same count as the RTL of the layout configuration gives for the
same seed, and the start from X passed all 64 checks. On 2 cores of a shared
machine the whole target took 248 s: synthesis 164 s, the start from X 6 s,
the harness build 65 s with the compiler cache of an earlier build (101 s
without it) and the test 11 s. In a copy of that netlist with one bit of list slot 31's
path metric held at a constant, the L = 32 job ended with CRC_OK clear and a
wrong output, and the other four jobs still passed.

Proofs, coverage and mutants
----------------------------

``make formal`` proves ordering, exclusive ownership, no loss and bounded
progress on small configurations of the FIFO, the round-robin arbiter, the
job tracker, the profile cache, the DMA buffer, the read-channel credits, the
completion writer, the list manager, the channel buffers of the LLR front
end with its frame split and its ranking of the least reliable positions,
and the slots of the REP and SPC records of the node decoders, and checks the DMA
write side and the hold of combining reads to a bounded depth. Every other proof is a full proof, by PDR or by k-induction. Each has a cover run that shows its
constraints still reach the interesting cases.
``make formal-sim`` runs the same properties as concurrent assertions under
random stimulus, and fails when its stimulus reaches a cover too rarely.

The completion writer is proved with its four records and four writes in
flight, free done tokens, free CPL_EN and write responses of any status.
Software is modelled by a ring of 2, 4 or 8 records whose place and size stay
fixed, and a CPL_CONS that moves forward one record at a time up to CPL_PROD.
A write response comes only for a write whose last beat has been sent.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - property
     - statement
   * - ``req_order_a``, ``req_held_a``
     - each record write is raised while CPL_EN is set and CPL_HALT is clear,
       at the ring index after the previous one, or at CPL_PROD after a failed
       response, and only for a record held
   * - ``beat_issued_a``, ``beat_record_a``
     - every beat follows its request, and the first beat carries the tag and
       ring index of the record taken for that ring index
   * - ``count_a``, ``count_place_a``
     - CPL_PROD advances, and the CPL cause is raised, exactly for an OKAY
       response to a write issued since the last failure, and that write was
       at CPL_PROD. CPL_RING_ERR is raised exactly for a failed response to
       such a write. Both hold whether CPL_EN is set or cleared.
   * - ``halt_a``
     - CPL_HALT is set by a counted failure while CPL_EN is set, and cleared
       by clearing CPL_EN
   * - ``take_a``, ``comb_done_a``
     - a done token is taken only with CPL_EN set, CPL_HALT clear, fewer than
       four records held and room in the ring, and a decode token only once
       its combining write-back has ended
   * - ``free_a``
     - each counted record frees its job once, with its ring index, and a
       decode record retires its channel buffer once in the next cycle
   * - ``resp_taken_a``, ``open_a``
     - every write response is taken when it arrives, and at most four
       writes are open

The list manager is proved in the smallest build, N = 32 with 8 lanes, at
list sizes of 32 (``prove_full``) and 16 (``prove_half``). Node results,
candidate metrics and penalties are free. The
sequencer is modelled by rounds: after a start, every active path issues the
same step once, in path order, and a list phase is commanded only between
rounds and only while the unit is idle. The pointer property keeps a live bit
for each path, kind (alpha, left beta, right beta) and stage. A step of path
p sets p's own bits for what it writes and clears them for every other path
that points at p's slot there, and the row copy at the end of a list phase
copies the bits with the pointer rows, so no row may name a freed or
unwritten slot once the copy has ended. The sorter's outputs are cut free
in these tasks and their order is assumed. The sorter is proved alone
(``list_sort``) on 8 candidates with a list of up to 4, in both its short
and its long pipeline (``prove_small``, k-induction with bitwuzla). The same
proof on 64 candidates at L = 32 did not finish within 600 s and is not run
by ``make formal``. The leaf-slot operands selected a cycle ahead of each
candidate load are checked by an assertion in simulation only.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - property
     - statement
   * - ``survivors_a``
     - at every candidate step the valid candidates are the 2A candidates of
       the A active paths, min(L, 2A) survive, and the survivors are the
       lowest keys (metric, index) in rank order
   * - ``rows_moved_a``
     - each survivor takes the pointer row of the path it came from
   * - ``ptr_point_a``, ``ptr_live_set_a``, ``ptr_live_rows_a``
     - a step points what it writes at the issuing path's own slot, the
       issuing path's other pointers are live, and between rounds every
       pointer of every active path is live
   * - ``phase_span_a``
     - a list phase is busy from the cycle after its command for RES_LAT plus
       CAND cycles a candidate step, with the step counts of the leaf rules
       in the decoder specification
   * - ``abort_drain_a``, ``abort_still_a``
     - from CAND cycles after an abort until the next start the unit is idle,
       writes no path table and takes no node result

The channel buffers are proved in the LLR front end with its channel buffer
memory and combining write-back, in the smallest build that the front end
allows, N = 64 with 16 lanes. Jobs, read beats, write responses and aborts are
free. A buffer handed to the decode core with a job's token is held past the
front end until a retire names it. Only such a buffer is retired, once its
combining write-back has ended, and only such a buffer is read by the decode
core. That a counted record retires its buffer exactly once is proved with the
completion writer (``free_a``).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - property
     - statement
   * - ``load_owned_a``
     - every channel buffer write goes to the buffer of the job in the front
       end, never to a buffer held past it, so a buffer is never loaded while
       its job decodes or selects
   * - ``take_free_a``, ``hand_over_a``
     - a job takes only a buffer that is neither owned nor held past the
       front end, and a buffer is handed over once per job
   * - ``comb_read_a``
     - a combining read is requested only when no combining write-back is in
       progress and none of its writes awaits a response

The same proof covers the frame split and placement of packed loads. Its
build of N_MAX 64 takes jobs of N = 32 with two frames, with E, puncturing
and the frame count free within the packed limit. Every byte of every frame
is taken once from the two beats held, and the load ends with every beat of
the job taken. Every half word slot of every frame is written once, in order
and inside that frame's region of the buffer. The cover run reaches two
frame ends in one beat, a frame that crosses a beat, a last frame that ends
inside its beat and a packed token at the front end's output.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - property
     - statement
   * - ``split_window_a``
     - every chunk of a frame is taken from the two beats held
   * - ``split_frame_bytes_a``, ``split_job_bytes_a``
     - each frame ends after exactly E bytes, and the last frame with F · E
       bytes taken
   * - ``split_beats_a``
     - the load ends with exactly ceil(F · E / 16) beats taken
   * - ``place_order_a``, ``place_frame_a``
     - each chunk is written to the next slot of its half, inside the slots
       of its own frame
   * - ``place_count_a``, ``place_tail_a``
     - a frame's last chunk completes its N positions, and the job's last
       chunk goes to the job's last slot
   * - ``place_region_a``
     - every write lands inside the slots of the job

The REP and SPC records of the L = 1 node decoders (``node_rec``) are proved
on ``pcp_node_rep`` and ``pcp_node_spc`` with N_MAX of 32. Beats and operands
are free within the packing rule: a packed beat is the one beat of a node of
at most LANES, starts at a slot that is a multiple of its frames a beat, and
stays below slot 32, and a beat of one frame has a span of zero and a word
below the node's word count. No operand is −128, which the f and g array
cannot produce. The reference keeps each beat for the 5 cycles that its
record takes to show, and reduces each group over its own pair of half
segments: the sign of the full-width sum, the parity of the signs and the
lowest index of the smallest magnitude.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - property
     - statement
   * - ``rep_own_slots_a``, ``spc_own_slots_a``
     - a REP or SPC record changes only in the slots of the beat that
       completed it, 5 cycles before, which are the slots from path to
       path + span of a packed beat and the path of the last beat of a node
       of one frame
   * - ``rep_by_group_a``, ``spc_by_group_a``
     - each slot of a packed beat, and the slot of a node of one frame that
       fits one beat, takes the reduction of its own group

The slot properties are a full proof by k-induction of depth 8 with
bitwuzla at 8 lanes, so that packed beats of 2 to 8 frames and every slot
are reached. The value properties are a bounded proof of depth 7 with
bitwuzla at 4 lanes, because the solver time grows fast with the depth. The
cover run at 8 lanes reaches a packed REP beat of 8 frames, a packed SPC beat
whose first two frames differ in parity, and a packed SPC beat that ends at
slot 31. ``make formal-sim`` runs the same properties under random stimulus.

The ranking of the least reliable positions (``pcp_llr_rank``) is proved at
N = 32 with 16 lanes, so that each load has two chunks. Loads go to either
buffer one at a time, each after a clear, with the chunks in order, up to two
idle cycles in a load, and a drop at any cycle. The frame, E, PUNCTURE and
the target buffer are free at every start, and every LLR but −32 can occur.
The reference takes a window of the frame and its transmitted positions. A
set matches it when its first min(6, count) slots hold positions of the
window in increasing key (abs(l_i), i), each with its own magnitude, the
other slots are empty, and every transmitted position left out has a higher
key than the last slot of a full set.

It is a full proof by k-induction of depth 2 with bitwuzla, which took 238 s
on one core. The induction step holds because every stage in flight is
checked against its window: each pair and half set, the chunk set, and the
held set against the chunks merged so far. The windows are checked at one free
position that stays the same for the whole run and stands for every position,
so that each step reasons about a single frame entry. ``make formal-sim``
checks every position. A copy of the ranking that gives a tie in magnitude
to the higher position, or that drops lane 13 of every chunk, fails the proof
and also fails from reset within six cycles.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - property
     - statement
   * - ``rank_a``
     - after each merge into a buffer's set, the set matches the reference
       over the chunks merged so far
   * - ``ended_a``, ``drain_a``
     - a load ends only once every chunk is merged, and at most four cycles
       after its last chunk
   * - ``stay_a``
     - a buffer's set changes only when the buffer is cleared or a chunk is
       merged into it

The DMA write side is checked in ``pcp_dma_wr`` with its four channels, their
scatter-list walkers, burst splitters and write buffers, at the real sizes
except for two limits. These are parameters of ``pcp_dma_wr``: ``OPEN_MAX``,
the transfers open per client (4 in the shipped build), and ``OUTSTANDING``,
the write bursts outstanding (8). The proof sets them to 2 and 4, so that both
limits are reached early in the run. Two clients are active, the completion writer
and the combining write-back, so requests from both meet at the address
arbiter, the data channel and the response path. Requests, beats, list
entries, done handshakes, AWREADY, WREADY and write responses are free, under
these contracts only:

* a request or beat that is raised stays raised and unchanged until it is
  taken, a request has a length other than zero, and the next request is
  raised only once the last beat of the previous one has been taken
* a transfer of L bytes has exactly ceil(L / 16) beats, and only its final
  beat is marked last
* a list fetch is granted only when asked for, one at a time, and an entry
  returns only to the client with a fetch in progress
* a write response comes, in order on its ID, only for a burst whose address
  has been taken and whose last data beat has been written

The properties name the transfer of each burst by the slot that the channel
queued it with, so a channel that gives a burst the slot of the wrong open
transfer is caught only when that slot is closed (``issue_open_a``).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - property
     - statement
   * - ``w_owned_a``, ``w_beats_a``
     - every W beat follows an issued AW, and WLAST is set exactly on the
       beat whose index equals that AW's AWLEN, so each burst carries
       AWLEN + 1 beats
   * - ``burst_limit_a``, ``w_room_a``
     - at most ``OUTSTANDING`` write bursts are outstanding from their AW to
       their response
   * - ``open_limit_a``
     - at most ``OPEN_MAX`` transfers are open per client
   * - ``done_open_a``, ``done_input_a``
     - a done report is raised only for an open transfer, never for the
       transfer whose beats are still being taken
   * - ``done_answered_a``
     - the done report of the oldest open transfer is raised only once every
       issued burst of that transfer has its response, so reports come in
       request order, one per transfer
   * - ``issue_open_a``
     - a burst is issued only for a transfer that is open
   * - ``comb_busy_a``
     - the busy signal of the combining client is raised while it has an
       open transfer or an issued burst without its response

The write side is a bounded proof of depth 17 from reset, with ABC's bmc3.
A full proof by k-induction would need invariants that tie the property
model to the channels' own counters and queues, and these have not been
written. The cover run reaches a done report with DMA_ERROR at step 7, a
combining done report while the completion writer has bursts outstanding and
another combining transfer is open at step 9, and a burst issued while both
clients have bursts outstanding at step 10. Two open transfers of the
completion writer hold back its next request for a second cycle at step 10
(``open_limit_c``), and four outstanding bursts hold back a further burst for
a second cycle at step 14 (``burst_limit_c``). Both limits are therefore
reached and held within the depth, and ``burst_limit_a``, ``w_room_a`` and
``open_limit_a`` are checked at them. A copy that lets a third transfer open
fails the proof. The shipped limits, and any fault that needs more than 17
cycles from reset, are left to ``make formal-sim``, which runs the shipped
build and whose stimulus holds 8 bursts outstanding, and 4 combining
transfers open, in most of its cycles.

The hold of combining reads is checked in ``pcp_dma``, with the same two
write limits set through its parameters ``WR_OPEN_LIMIT`` and
``WR_BURST_LIMIT``. A combining write is outstanding from the cycle its
client raises the request until its done report is taken, and each of its
bursts from its grant at the write address arbiter until its response. A
combining read is issued when the read address arbiter grants a burst of the
combining read client, because the address queue passes grants to the port in
order. The proof script replaces the channels of every other client, and the
data buffers of the two combining clients, with free inputs, so the rest of
the DMA is checked against any behaviour of those parts. Client inputs, AXI
ready signals and read data are free, under two contracts only:

* a write response comes only for a write burst that has been granted and has
  not yet had its response
* a read beat with the scatter-list fetch ID is a last beat

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - property
     - statement
   * - ``comb_hold_a``
     - a combining read burst is granted only while no combining write
       request is raised, no combining transfer is open and no combining
       write burst awaits its response

The hold is a bounded proof of depth 19 from reset, with ABC's bmc3. Its
cover run reaches, at step 9, a combining read burst waiting while a
combining write burst awaits its response (``comb_held_c``), a combining read
granted in the cycle after a combining done report (``comb_freed_c``), and two
open combining transfers holding back a third request for a second cycle
(``open_limit_c``). Four outstanding combining bursts hold back a fifth for a
second cycle at step 17 (``burst_limit_c``). A k-induction run at depth 3
fails in its step. A full proof would need invariants on the write channel's
transfer slots and queues, on its scatter-list walker and on the read
engine's list-fetch owners. A copy whose hold leaves out the busy signal of
the combining write client fails both the proof and ``make formal-sim``. The
simulator run drives the completion writer, the combining write-back, the
LLR read and the combining read, with combining writes in one phase of three,
and a memory that answers in order. It fails when fewer than 100 combining
read bursts, 100 combining writes or 100 cycles of a combining read held
behind a combining write burst occur.

The run times below are those of ``make formal`` in a clean-clone run of
``.ci/run`` on 8 cores while other jobs shared the machine. Those of the
``dma_wr`` and ``dma`` bounded proofs are from a run of ``make formal`` with
two jobs, on 8 cores that carried a load of about 14. The two cover runs are
reached with btormc, and their times are the CPU times of single runs on
8 cores that carried a load of about 30, where smtbmc with yices took 128 s
and 107 s back to back. The list tasks build their model without the two
check passes of prep, which leave the netlist unchanged and took 49 s of the
130 s of CPU time of the list manager's front end.

.. list-table::
   :header-rows: 1
   :widths: 22 26 22 30

   * - proof
     - engine
     - depth
     - run time on one core
   * - ``queue_cpl`` prove
     - smtbmc with yices
     - k-induction, 3
     - 22 s
   * - ``list`` prove_full
     - smtbmc with bitwuzla
     - k-induction, 3
     - 197 s
   * - ``list`` prove_half
     - smtbmc with bitwuzla
     - k-induction, 3
     - 113 s
   * - ``list_sort`` prove_small
     - smtbmc with bitwuzla
     - k-induction, 2
     - about 330 s
   * - ``llr_fe`` prove
     - smtbmc with yices
     - k-induction, 4
     - under 1 s
   * - ``dma_wr`` bmc
     - ABC bmc3
     - bounded, 17
     - 128 s
   * - ``dma_wr`` cover
     - btormc
     - 20
     - 71 s
   * - ``dma`` bmc
     - ABC bmc3
     - bounded, 19
     - 70 s
   * - ``dma`` cover
     - btormc
     - 24
     - 67 s

Coverage
~~~~~~~~

``make coverage`` measures line and branch coverage of the RTL under
Verilator and, in the same run, counts the design's cover properties and the
test plan's cover points. Every Verilator model that ``make test`` runs is
built with coverage, and each run below leaves its log and data in
``build/coverage/<suite>/<build>``, so the target normally builds and runs
nothing and only merges and reports. A run whose log, closing line or data
is missing, or that is older than a source file or the coverage flags, is
run again by its suite first.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - run
     - model and tests
   * - ``top/default``, ``top/nolist``, ``top/nocombine``
     - the top-level testbench, every test on the default build and the
       build-dependent tests of make test on the SC-only and no-combining
       builds
   * - ``data/default``
     - the whole data suite, ``cover_points`` last
   * - ``data/pnr``
     - the list tests of make test on the layout configuration
   * - ``data/nolist``, ``data/nocombine``
     - the list and adaptive tests, and the combining tests, with one
       traffic seed each, on the reduced top-level models
   * - ``core``, ``enc``, ``list``
     - the decode core, encoder and list manager testbenches at the default
       and the layout geometry, for ``core`` also its packed runs
       (``core/packed``, ``core/packed_pnr``), and for ``list`` also the
       pointer table testbench (``list/ptr-default``, ``list/ptr-pnr``)
   * - ``prof``, ``dma``
     - the profile compiler and DMA testbenches, which make test compiles
       with the simulator, compiled with Verilator on the default and layout
       parameters and on the default and no-combining builds

The node decoder testbenches (``nodes/default``, ``nodes/pnr``,
``nodes/l1``, ``nodes/l1_pnr``) are built without coverage, and the report
takes no data from the front-end testbench (``fe/default``, ``fe/pnr``)
either: with its data, three exclusions of the front end and the combining
write-back were reported as hit, and the cause was not examined.

A line is hit when a line point that spans it has a count above zero in any
run. The branches are the arms of every ``if``, ``else if``, ``else`` and
case item, and both outcomes of every ``if`` and conditional operator.
Points of the same line in different builds are added, so code that only the
SC-only or no-combining build elaborates is counted from the runs of those
builds. Continuous assignments carry no point.

The target fails when lines or branches fall below 90 % in total, when a
cover property or a test plan cover point is never hit, or when a run leaves
no log, no closing line or no coverage data. A test plan cover point that
cannot be hit is listed in ``coverage/exclusions.txt`` as ``cover "POINT"
REASON``. Every other entry there names a file and a piece of its text,
``FILE "TEXT" REASON``, or a span of lines, ``FILE "FIRST" .. "LAST"
REASON``, with blanks squeezed and line ends read as blanks. The text must
occur exactly once, so an edit above an entry does not move it, and the
target fails when an entry matches no point or when any point under it is
hit.

The report prints the figures per unit and in total. It writes the uncovered
lines and branches to ``build/coverage/uncovered.txt`` and the annotated
sources to ``build/coverage/annotated``.

In the last run of ``make coverage``, on seed 1 after the merge of the
interrupt and queue changes, every cover property (32) and every test plan
cover point (91) was hit, with the 20 exclusions of
``coverage/exclusions.txt`` (97.0 % of lines and 95.2 % of branches without
them). The default top-level suite ran as three processes for that run, and
its test ``irq_change_while_pending`` failed.

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - branches
   * - common
     - 69 of 69 (100.0 %)
     - 45 of 45 (100.0 %)
   * - core
     - 825 of 825 (100.0 %)
     - 519 of 530 (97.9 %)
   * - dma
     - 192 of 192 (100.0 %)
     - 165 of 165 (100.0 %)
   * - enc
     - 227 of 227 (100.0 %)
     - 273 of 273 (100.0 %)
   * - fe
     - 65 of 67 (97.0 %)
     - 122 of 128 (95.3 %)
   * - prof
     - 161 of 163 (98.8 %)
     - 184 of 187 (98.4 %)
   * - regs
     - 209 of 209 (100.0 %)
     - 167 of 169 (98.8 %)
   * - select
     - 173 of 173 (100.0 %)
     - 151 of 154 (98.1 %)
   * - total
     - 1,921 of 1,925 (99.8 %)
     - 1,626 of 1,651 (98.5 %)

The lines missed are the abort of a combining job that waits for an earlier
write-back (``pcp_llr_fe``) and one arm of the profile walker. Among the
branches missed are the front end's load states with their streams already
ended, the combining write-back waiting for its request to be taken, and the
completion record beats held by the DMA.

``make mutants`` applies each deliberate fault of ``dv/mutants/mutants.tsv``
to a copy of the repository and runs the test named in its row, which must
fail with its closing line printed. A row names a suite, and for the suites
whose harness runs tests by name (``test-data``, ``test-top``, ``test-dma``,
``test-prof`` and the pointer table testbench of ``test-list``) also the cases that kill the fault and a cycle limit for
each case (``test-data:decode_small:400000``). Such a run builds only the
default configuration, and the testbench stops a case at its limit, which
counts as a failure. The limits are about four times the cycles that the
cases take on the unchanged design. Every test named in the table must pass
on the unchanged design.

The rows of the suites that run on Verilator share one copy, in which
``dv/mutants/schema.py`` puts every fault behind its row's number: a
procedural assignment becomes ``if (pcp_mutant_q == 27) <faulty line> else
<line>``, a continuous assignment the same choice in an ``always_comb``
block, and an ``if`` condition a choice between the two conditions. Each
mutated module reads the number once, from the environment variable
``PCP_MUTANT``, so every model of that copy is built once and each row is a
run with its number set. With no number set the copy is the unchanged design
line for line. A row of another shape (a line that continues an expression,
or a line in a package), every row of the suites that run on the
simulator, and the DMA's rows, whose cases run on the simulator's build, get
a copy of their own, with the fault applied as text.

A test with cases first runs on the shared copy with no number set, or on an
unchanged copy for the other suites. A whole suite is taken from
``make test`` when that run passed and no source has changed since, because
the run would be the same, and otherwise it runs in the same way as a test
with cases. The rows run side by side, one per core, and a compiler cache shares the
unchanged parts of the builds between the copies.
The decode core testbench ends a mutant run at the first set of jobs with a
failure (``+fail_fast``), as the top-level, data and encoder testbenches end
at their first failing case.

The top-level tests of the review findings DR-23 to DR-29 were each run
against a planted fault that breaks the finding's fix (rows ``m067`` to
``m073``). Row ``m070`` sets IDLE for one cycle while the re-read is owed.
It first survived ``review_dr26_stop_reread_idle``, whose back-to-back STATUS
reads sample one cycle in several, and was killed once the case ran at eight
phases of those reads. Since the DMA presents a failed read at once and stays
busy while it discards the beats that it held, the one cycle falls where
those reads miss it again, so the row now names the queue testbench, whose
``test_stop_reread_idle`` samples IDLE in every cycle. Every other row of the
review findings is killed by its review case.

Not covered here
----------------

Reset and the register and ring
behaviour are tested by the top-level register and ring tests. The top-level race tests
(``dv/top/test_races.cpp``) place a register write at every cycle around the
hardware event it meets (a doorbell and a descriptor read, a W1C write and a
cause, an abort and the start of write-back, a flush and a profile lookup,
STOP and a fetch, an enable bit and a ring error) and check the outcome that
the interface specification gives for each cycle.

The interrupt tests (``dv/top/test_irq.cpp``) record every record write
response, every register write with the edge at which its response was
raised, and every change of ``irq_o``. A signal that changes at edge e holds
its new value from cycle e on. While the CPL cause of the first record of each
run is set, IRQ_ENABLE is cleared and set again, and ``irq_o`` must change one
edge after each response is raised. The W1C that follows must make ``irq_o``
fall one edge after its response is raised, as the interface specification
gives. The run is then replayed through the coalescing rules of
the interface specification, and every change of ``irq_o`` must fall on the
edge the rules give. Every later W1C is replayed as clearing the cause as
many edges after its handshake as that first one. The edge from a record
response to the CPL cause is measured on the first record and held for the
whole run, because the specification does not fix it. It requires only that
the delay from the response to the count is the same for every record, which
the replay checks.

For the full-ring condition the replay keeps its own CPL_PROD, CPL_CONS and
ring size from what crosses the ports. CPL_PROD advances on every OKAY
response to a record write, and a run with any other record response fails
the check, because the replay does not model the failure rules. CPL_CONS and
CPL_SIZE_LOG2 follow the register writes, with their strobes, and a
CPL_SIZE_LOG2 write made while CPL_EN is set is ignored. A
``COALESCE_COUNT``, ``COALESCE_TIMEOUT`` or CPL_CONS write is used from the
cycle in which its response is raised, as the interface specification
states.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - case
   * - ``irq_coalesce_registers``
     - reset values, read-back, the 16 bits of ``COALESCE_COUNT`` and byte
       strobes
   * - ``irq_count_only``
     - counts of 2, 3, 5, 0, 1 and 16, records alone and in bursts of up to 7
   * - ``irq_timeout_only``
     - timeouts of 1, 2, 3, 37, 500 and 4,000 cycles with records arriving
       inside the window, and a count of 0 or 1 that overrides the timeout
   * - ``irq_count_and_timeout``
     - count 4 and timeout 300 with random record spacing, whichever ends
       first
   * - ``irq_change_while_pending``
     - a count lowered to the records waiting and below them, a count raised
       over them, W1C and a CPL_EN toggle while records wait, a timeout
       lowered below the time waited, a timeout cleared, a write of one byte,
       a ring of 16 filled under a count of 20 with no timeout, a full ring
       with every record signalled, and records stalled behind it that count
       once the ring is drained
   * - ``irq_w1c_meets_record``
     - a W1C of CPL at seven edges around a record that reaches the count,
       and around one that does not
   * - ``irq_count_write_meets_record``
     - a ``COALESCE_COUNT`` write that takes effect at seven edges around the
       record that reaches the old or the new count (3 to 5, 5 to 3, 3 to 2,
       4 to 0)
   * - ``irq_cons_write_meets_full_ring``
     - a CPL_CONS write whose new value is first used at seven edges around
       the record that fills a ring of 16 under a count of 20 and no
       timeout, so that the ring is full only against the old value
   * - ``irq_timeout_write_meets_timeout``
     - a ``COALESCE_TIMEOUT`` write that takes effect at seven edges around
       the end of the old or the new timeout (200 to 400, 400 to 200, 200 to
       0, 200 to 199, 199 to 200)
   * - ``irq_lagging_handler``
     - 300 decode, encode and invalid jobs under memory stress, the settings
       changed every 500 to 6,500 cycles, and a handler that answers up to
       6,000 cycles late and reads records only after an interrupt; every
       job's record must be read

The review tests (``dv/top/test_review.cpp``) run the completion ring, IDLE,
prefetch and coalescing cases of the interface specification as the review
worked them. Expected counts come from the model's ``count_responses`` and
``cpl_cause``. STATUS and DEC_CONS are read back to back through the register
port with its random delays off, one read every four to five cycles, since
the block shows no state on its ports between reads.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - case
   * - ``review_dr25_cpl_en_cleared``
     - CPL_PROD of 10, records 10 to 13 in flight with their responses held,
       CPL_EN cleared, SLVERR on record 11, responses let through one at a
       time; after each, CPL_PROD, IRQ_STATUS and CPL_HALT against the model,
       then CPL_EN set again and records 11 to 13 rewritten at their indices
       with CPL_PROD ending at 14 (DR-25)
   * - ``review_dr25_cpl_en_set``
     - the same with CPL_EN set throughout, so CPL_HALT is set by the failure
       and cleared with CPL_EN before the restart (DR-25)
   * - ``review_dr26_stop_reread_idle``
     - STOP during a held read of decode indices 8 to 11 whose first beat of
       index 8 answers SLVERR once, ARREADY at 2 % for 300 cycles after the
       failure; IDLE must read clear until job 8's record response, index 8
       is read again alone, and no read is issued after IDLE was read set
       (DR-26)
   * - ``review_dr27_slot_reuse``
     - a decode ring of 4 at DEC_CONS 4 and DEC_PROD 8 with SLVERR once on
       the first beat of index 6, fast memory and memory with random read
       latency; software fills every slot as soon as DEC_CONS passes it, 16
       jobs with distinct tags must each complete once at their own index,
       and no DEC_CONS read before the re-read has ended may pass the index
       read again (DR-27)
   * - ``review_coalesce_full_ring``
     - COALESCE_COUNT of 64, no timeout, a completion ring of 8 and 24 jobs;
       irq_o must rise with the eighth record counted in each round of eight,
       and software clears the cause and frees the ring on each interrupt
