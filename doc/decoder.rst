Decoder specification
=====================

The decoder runs fast simplified successive-cancellation decoding on a tree
schedule compiled from the job's frozen mask. This section defines its
results bit for bit and its cycle bound. The reference model follows it, and
the RTL must match the model on every frame.

Code conventions
----------------

The codeword is x = u·F^⊗n over GF(2), with F = [[1, 0], [1, 1]] and no
bit-reversal permutation. A node v of length N_v covers a contiguous range of
u. Its left child covers the first half and its right child the second half.
With β_l and β_r the children's partial sums, the node's partial sum is
β_v = (β_l ⊕ β_r, β_r). The root's partial sum is the codeword.

The frozen mask has N bits, and a set bit freezes u_i to zero. The K clear
bits form the information set A. Because the code is systematic, the K
information bits are x_A in increasing index order. Of these, the first K − C
are the payload and the last C are the CRC of the payload.

CRC
~~~

The CRC register r has C bits and starts at ``CRC_INIT``. For every payload
bit b, in order:

#. t = b ⊕ r[C−1]
#. r = (r << 1) mod 2^C
#. if t = 1, then r = r ⊕ ``CRC_POLY``

The C CRC bits are r[C−1], r[C−2], …, r[0], in this order. There is no final
inversion. For C = 0 there is no CRC.

Fixed point
-----------

.. list-table::
   :header-rows: 1

   * - quantity
     - rule
   * - input LLR byte y
     - signed, positive favours a zero bit
   * - channel LLR
     - min(31, max(−31, y)), 6 bits
   * - punctured position
     - 0
   * - shortened position
     - +31
   * - alpha inside the tree
     - 8 bits, saturated to [−127, +127]
   * - hard decision h(a)
     - 1 when a < 0, otherwise 0

For E < N, the E input bytes are the LLRs of positions N − E to N − 1 with
``PUNCTURE`` set, and of positions 0 to E − 1 without it.

For a node with alpha α of length N_v, let a_i = α_i and b_i = α_(i+N_v/2)
for i below N_v/2.

.. list-table::
   :header-rows: 1

   * - function
     - value
   * - f(a, b)
     - sign(a)·sign(b)·min(abs(a), abs(b)), where sign(0) = +1
   * - g(a, b, β)
     - sat(b + a) when β = 0, sat(b − a) when β = 1
   * - sat(v)
     - min(127, max(−127, v))

f never leaves the input range, so it needs no saturation. The left child's
alpha is f(a_i, b_i) and the right child's alpha is g(a_i, b_i, β_l[i]).

Node types
----------

The compiler classifies every node of the code tree by its slice of the mask,
in this order of precedence:

.. list-table::
   :header-rows: 1
   :widths: 14 10 30 46

   * - record
     - code
     - pattern of u (F frozen, I information)
     - decision at L = 1
   * - rate-0
     - 1
     - all F
     - β = 0
   * - rate-1
     - 2
     - all I
     - β_i = h(α_i)
   * - REP
     - 3
     - F…F I, any N_v ≥ 2
     - s = Σ α_i at full width; every β_i = 1 when s < 0, else 0
   * - SPC
     - 4
     - F I…I, N_v ≥ 4
     - β_i = h(α_i); when the parity of β is odd, β_j is inverted, where j is the lowest index with the smallest abs(α_j)
   * - REP-SPC
     - 5
     - F F F I F I I I, N_v = 8
     - the REP rule on the left child, then the SPC rule on the right child, as if the node were internal
   * - leaf IF
     - 6
     - I F, N_v = 2
     - β = (h(f(α_0, α_1)), 0)
   * - internal
     - 0
     - any other pattern
     - decode the left child, then the right child

Every node of length 2 matches one of the leaf patterns, so leaves are at
least 2 long and a profile has at most N − 1 records. Any leaf kind can be the
root: K = N gives rate-1, K = 1 with the last bit free gives REP, and K = N − 1
with u_0 frozen gives SPC.

Schedule records
~~~~~~~~~~~~~~~~

The profile is the pruned tree in preorder, one 4-bit record per node with
the codes above. An internal node's record is followed by the records of its
left subtree and then of its right subtree. Records carry no lengths or
addresses. The sequencer starts with the root at length N and rebuilds every
node's length from a depth-first stack. Sixteen records are packed into a
64-bit record word, record i in bits 4(i mod 16)+3 to 4(i mod 16).

Decoding at L = 1
-----------------

Decoding visits the tree depth first. At an internal node it computes the
left child's alpha with f (the f step), decodes the left child, computes the
right child's alpha with g (the g step), decodes the right child, and forms
its own partial sum. At a leaf it applies the rule of its type. The root's
alpha is the channel LLRs.

The result is the payload, the first K − C information bits of the root's
partial sum in increasing index order. With ``OUT_CODEWORD`` the result is the
whole N-bit codeword estimate instead. CRC_OK is set when C is above zero and
the CRC of the payload bits equals the last C information bits. The record
reports ``LIST_USED`` of 1 and ``ATTEMPTS`` of 1 for an OK job.

Decoding at L > 1
-----------------

List decoding keeps up to L paths, each a complete decoding history with its
own alpha, partial sums and path metric. Every path runs the steps of the
schedule as at L = 1, and every leaf applies a list rule that may fork each
path into two candidates, of which the L best survive.

Path metric
~~~~~~~~~~~

The path metric is an unsigned 16-bit value that starts at 0 and saturates at
65,535. The penalty of a decision on a leaf of length N_v with alpha α is the
sum of abs(α_i) over the positions i where the leaf's partial sum β_i differs
from the hard decision h(α_i). Penalties are computed at full width and added
to the metric with saturation, sat16(m + p) = min(65535, m + p).

Active paths and candidates
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Decoding starts with one active path, path 0. A candidate step turns each of
the A active paths p into two candidates, index c = 2p + b, where b = 0 keeps
the path's current decision and b = 1 takes the alternative that the leaf's
rule gives. Each candidate has a metric. The candidates are ordered by the
key (metric, c), and the min(L, 2A) candidates with the lowest keys survive.
Because every candidate index is distinct, the survivors are unique even when
all metrics are equal. The survivor of rank i in this order becomes path i,
and its history is that of the path p it came from, with the decision of b
added. A becomes min(L, 2A).

Leaf rules
~~~~~~~~~~

Let h_i = h(α_i) and m_i = abs(α_i), a value from 0 to 127. For rate-1 and SPC
leaves, the positions of a path are ranked by the key (m_i, i), and q_0, q_1,
… are the positions of the lowest keys, so q_0 is the least reliable. Ties go
to the lower index. A path that was forked inside a leaf keeps the positions
of the path whose alpha the leaf read.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - leaf
     - rule at L > 1
   * - rate-0
     - β = 0, and every path adds the penalty of β = 0. No candidate step.
   * - REP
     - one candidate step. b = 0 gives β = 0 and b = 1 gives β = 1, each with its penalty.
   * - rate-1
     - β starts at h. T = min(L − 1, N_v) candidate steps, t = 0 to T − 1. In step t, b = 0 keeps β and b = 1 inverts β at q_t and adds m(q_t).
   * - SPC
     - β starts at h. When the parity of h is odd, β is inverted at q_0 and m(q_0) is added to the metric, before any step. T = min(L, N_v) positions take part, and candidate steps run for t = 1 to T − 1. In step t, b = 0 keeps β and b = 1 inverts β at q_t and at q_0, adding m(q_t) − m(q_0) when β at q_0 differs from h at q_0 and m(q_t) + m(q_0) otherwise. The parity of β stays even.
   * - leaf IF
     - one candidate step. b = 0 gives u = (0, 0) and β = (0, 0); b = 1 gives u = (1, 0) and β = (1, 0), each with its penalty.
   * - REP-SPC
     - decoded as an internal node of length 8 whose left child is a REP leaf and whose right child is an SPC leaf, each with its own rule.

Every penalty and metric term above is non-negative, so a metric never
decreases. In a rate-1 or SPC step, a path's candidate b = 0 has the path's
metric before the step.

Candidate steps and path copy
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A leaf that has candidate steps is a forking leaf, whether or not the number
of active paths grows. Within its list phase a step changes only four things
of each survivor: its origin, which is composed across the steps so that it
always names a path as it was before the first step, its metric, its
decision record and the slot whose ranked positions the record refers to.
The record is a mask with bit t set when the path's β was inverted at q_t
(for SPC, bit 0 holds the inversion at q_0), plus the REP or leaf IF bit, so
it never holds positions. The positions stay in the ranked-position table
of the slot that ran the leaf's node step, which the record names.

After the last step, each survivor's whole pointer row is copied from its
composed origin: the alpha, left-child beta and right-leaf beta pointers of
every stage, the leaf's own storage and its sibling's beta included. No step
of the next node is issued, and nothing is read through a pointer, until the
copy has ended. At L of 8 and below the copy takes place in the write cycle
of the last step. At L = 16 and 32 it takes 4 further cycles, a quarter of
the pointer columns a cycle.

Selection
~~~~~~~~~

A list decode ends only after the last metric update has landed, that of a
trailing rate-0 leaf included, and after the last list phase and its copy.
When the last leaf has been decoded, the A surviving paths are ranked by the
key (metric, path index). Without a CRC the result is the path of rank 0 and
CRC_OK is clear. With a CRC, the paths are checked in rank order, and the
first whose payload passes the CRC gives the result, with CRC_OK set. When no
path passes, the result is the path of rank 0 with CRC_OK clear. The record
reports ``LIST_USED`` of L and ``ATTEMPTS`` of 1.

Path memory
~~~~~~~~~~~

Each path owns one slot of every per-path structure, and its pointer row
names, for every stage, the slot whose alpha, left-child beta and right-leaf
beta it reads. A slot is never freed explicitly. A slot that no row names is
free, and the next step of a path writes into the path's own slot.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - structure
     - placement at list size L (log2 L = l)
   * - alpha, nodes of 128 and above
     - the two alpha half banks. Path p's slot starts at word p·W(n), where W(n) = 2^(n − log2 LANES − 1) − 64/LANES is the number of words of one path at code length 2^n, so 16 paths at N = 2,048 and 32 paths at N = 1,024 fit.
   * - alpha, nodes of 64 and below
     - registers, 126 LLRs per slot, 32 slots, read by slot through a register
   * - beta, stages above 6
     - stage s of path p in physical bank s + l at offset p·2^s, so the largest stage at L = 32 lands in bank 14
   * - beta, stages 0 to 6
     - registers, 127 bits per slot and kind (left child, right leaf), 32 slots
   * - ranked positions
     - registers, 32 entries of position and magnitude per slot, 32 slots, written by each rate-1 and SPC node result
   * - pointer rows, metrics and records
     - registers, 32 rows in the list manager
   * - codeword view for selection
     - the order, the left-child beta pointers of every stage and the right-leaf pointer of each path, latched when the decode ends, for up to 32 paths

Adaptive decoding
~~~~~~~~~~~~~~~~~

An adaptive job has ``ADAPTIVE`` set, Lmax = ``LIST_SIZE`` of 2 to 32, and a
CRC. Its first attempt decodes at L = 1 and is selected as at L = 1. When the
CRC passes, the job completes with ``LIST_USED`` of 1 and ``ATTEMPTS`` of 1.
When it fails, a second attempt decodes the same channel LLRs at L = Lmax and
is selected by the rule above, and the job completes with ``LIST_USED`` of
Lmax and ``ATTEMPTS`` of 2, whatever the second CRC result. ``CYCLES`` is the
sum of the decode cycles of both attempts and ``SELECT_CYCLES`` the sum of
both selections. An attempt counts in ``ATTEMPTS`` and ``LIST_USED`` once the
core has started it, so a job aborted between the attempts reports 1 and 1,
and one aborted during or after the retry reports 2 and Lmax.

Chase post-processing
~~~~~~~~~~~~~~~~~~~~~

A decode job with ``CHASE_T`` above zero decodes its frame again with test
patterns when its last regular attempt fails the CRC. The last regular
attempt is the attempt at L, or the retry at Lmax of an adaptive job. An
adaptive job whose first attempt passes, or any job whose last regular
attempt passes, runs no pattern.

The front end ranks the transmitted positions of each frame while it loads
the channel buffer. Without ``PUNCTURE`` these are positions 0 to E − 1, and
with it positions N − E to N − 1, so shortened and punctured positions never
take part. Position i has the key (|l_i|, i), where l_i is the 6-bit LLR that
the channel buffer holds for it, after saturation and, with ``COMBINE``,
after the combining sum. The T positions with the lowest keys are ranked
q_0 to q_T−1 in increasing key order, so q_0 is the least reliable and a tie
in magnitude goes to the lower index. Each channel buffer holds the ranked
positions of its own frame.

Pattern j, from 0 to P − 1, decodes the channel vector l^(j). It equals l
except at the ranked positions. At q_b, with h_b = 1 when l_q_b is negative
and 0 otherwise, l^(j) is −31 when h_b XOR bit b of j is 1 and +31 otherwise.
Pattern 0 therefore keeps every hard decision and only makes the T positions
certain. The channel buffer is never changed, so the combining write-back
writes the sums l_i.

The patterns run in the order j = 0, 1, up to P − 1, at the list size of the
last regular attempt, and each is decoded and selected by the rules above.
The first pattern whose selection finds a path that passes the CRC gives the
result, and the job completes with CRC_OK set and no further attempt. When
no pattern passes, the result is that of the last regular attempt (its path
of rank 0), with CRC_OK clear. With ``OUT_CODEWORD`` the codeword estimate of
the same attempt is written. ``LIST_USED`` is the list size of the last
regular attempt, and ``ATTEMPTS`` and ``CHASE`` count the patterns as the
interface specification states.

Each pattern attempt is charged the bound of a regular attempt at its list
size, so a job with p patterns costs the decode cycles of its regular
attempts, p times the decode cycles of a pattern attempt, and every
selection. The next job is kept out of the core until a Chase job's CRC
passes or its last pattern fails, and no partial sum of an attempt is
written until the selector has made its last read of the attempt before it.

Node latencies and the bound
----------------------------

The sequencer charges each step of the schedule a number of cycles. A step
that enters a node is charged the cycles in which it issues. A node
decoder is charged its latency, the number of cycles from its first cycle to
the first cycle in which a step that uses its partial sum can start. With
W(N_v) = ceil(N_v / (2·LANES)), the charges are:

.. list-table::
   :header-rows: 1

   * - step
     - cycles at L = 1
   * - f or g step entering a node of length N_v
     - ceil(N_v / LANES)
   * - rate-0
     - 1
   * - rate-1, N_v up to 128
     - W(N_v)
   * - rate-1, N_v of 256 and above
     - max(W(N_v), 3)
   * - REP
     - W(N_v) + 4
   * - SPC
     - W(N_v) + 4
   * - REP-SPC
     - 2
   * - leaf IF
     - 1

At L > 1 every step is issued once for each of the A active paths, paths back
to back, and a leaf that forks has a list phase after the node step of its
last path. With RES_LAT = 12, the cycles from a path's last node beat to its
node result, CAND, the cycles of one candidate step, and COPY, the cycles
of the pointer row copy, the charges are:

.. list-table::
   :header-rows: 1

   * - L
     - CAND
     - COPY
   * - 2, 4 and 8
     - 4
     - 0
   * - 16 and 32
     - 6
     - 4

The sorter of a candidate step compares every pair of the 2A candidates,
which at L = 32 is 64 candidates, and needs two more pipeline cycles there.
The charges of each step are:

.. list-table::
   :header-rows: 1

   * - step
     - cycles at L > 1
   * - f or g step entering a node of length N_v
     - A·ceil(N_v / LANES)
   * - rate-0
     - A·W(N_v)
   * - REP
     - A·W(N_v) + RES_LAT + CAND + COPY
   * - rate-1
     - A·W(N_v) + RES_LAT + min(L − 1, N_v)·CAND + COPY
   * - SPC
     - A·W(N_v) + RES_LAT + (min(L, N_v) − 1)·CAND + COPY
   * - leaf IF
     - A + RES_LAT + CAND + COPY

A is the number of active paths when the step starts. A REP-SPC record is
charged as the f step, the REP leaf of length 4, the g step and the SPC leaf
of length 4 that it is decoded as. The metric update of a rate-0 leaf lands
within RES_LAT + 1 cycles. Inside the tree it is not waited for, because
only a later list phase reads the metrics. After the last leaf the decoder
waits for it before selection starts, and these drain cycles are not decode
cycles.

For example, at L = 4 with 64 lanes the tree of N = 64 whose root has a rate-0
left child and a rate-1 right child is charged 1 for the f step, 1 for the
rate-0 leaf, 1 for the g step and 1 + 12 + 3·4 = 25 for the rate-1 leaf, so
its bound is 28 cycles, and it ends with 4 active paths.

The bound of a schedule is the sum of these charges over every step of the
tree. For example, the tree of N = 64 whose root is internal with a rate-0
left child and a rate-1 right child has two steps of ceil(32/64) = 1 cycle
and the two leaves, so its bound is 1 + 1 + 1 + 1 = 4 cycles.

Decode cycles are counted from the cycle in which the job's first step is
issued to the cycle in which its last node step ends, and summed over
attempts. The requirement is decode cycles at or below 1.1 times the bound
for (32768, 29492) at L = 1, and at or below 1.15 times the bound for
(2048, 1723) with a CRC at L = 4. Select cycles run from the cycle in which the
selector takes the job to the cycle in which its last result word is in the
result buffer, and are reported apart. A job that decodes to its last node
never reports decode cycles below the bound. The tests compare the cycle fields of a record with the bound and the
timing rules, not with an exact value.

Packed jobs
-----------

A packed job decodes F frames of one code shape at L = 1 in one pass over the
schedule, as the interface specification defines it. Frame f is held in path
slot f, and its results are exactly those of the same frame decoded alone as
a job of one frame at L = 1. Every record that a job at L = 1 keeps for its
one path, the parity flip of an SPC node included, is kept once for each
slot. Packed jobs need the path slots of list decoding, so the build without
list decoding never accepts them.

Packed layout
~~~~~~~~~~~~~

The front end writes frame f's positions below N/2 from offset f · N/2 of the
channel buffer's low half, and its positions from N/2 on from offset f · N/2
of the high half. Each frame's root vector therefore has its first half in
the low half and its second half in the high half, as the root of a job of
one frame has.

A read beat of the decoder carries two half words of LANES LLRs, one from
each half. A node vector of length N_v arrives with its first half in the
first half word and its second half in the second. When several frames share
a beat, frame k of the beat owns lanes k · N_v/2 to (k + 1) · N_v/2 − 1 of
both half words, and the frames fill the beats in order.

An f or g step into a child of length N_v at least LANES issues once for each
frame, frames back to back, each as in a job of one frame. A step into a
child shorter than LANES is packed. It reads the parent of length 2 · N_v
with G = LANES / N_v frames a beat and issues ceil(F / G) beats. The node
decoders read 2 · LANES LLRs a beat, so a node shorter than 2 · LANES takes
G = 2 · LANES / N_v frames a beat, and every reduction of the node (the REP
sum, the SPC parity and its least reliable position, the f of a leaf IF) is
computed over each frame's pair of half segments alone. A node of 2 · LANES
and above issues its beats once for each frame, frames back to back.

Selection of a packed job
~~~~~~~~~~~~~~~~~~~~~~~~~

The selector takes the frames in order. It builds its CRC tables, one for a
full word and one for the tail length (K − C) mod LANES, once per job, and
loads ``CRC_INIT`` into the CRC register again for each frame. It writes each
frame's result at that frame's offset whether or not its CRC passed, and
sets bit f of ``CRC_PASS`` when frame f passes.

Packed cycle bound
~~~~~~~~~~~~~~~~~~

The bound of a packed job is the sum of the charges below over every step of
the schedule, each step being charged once for all F frames. With
W_F(N_v) = ceil(F · N_v / (2 · LANES)), the charges are:

.. list-table::
   :header-rows: 1

   * - step
     - cycles at L = 1 with F frames
   * - f or g step entering a node of length N_v
     - ceil(F · N_v / LANES)
   * - rate-0
     - 1
   * - rate-1, N_v up to 128
     - W_F(N_v)
   * - rate-1, N_v of 256 and above
     - max(W_F(N_v), 3)
   * - REP
     - W_F(N_v) + 4
   * - SPC
     - W_F(N_v) + 4
   * - REP-SPC
     - W_F(8) + 1
   * - leaf IF
     - W_F(2)

The word count of each node is that of all F frames, while the fixed latency
of a node decoder is charged once per step and not once per frame. At F = 1,
W_F is W, and W(8) and W(2) are 1, so every charge equals the charge at L = 1
and the bound is that of a job of one frame.

For example, with 64 lanes and F = 3, the tree of N = 64 whose root has a
rate-0 left child and a rate-1 right child is charged ceil(3 · 32 / 64) = 2
for the f step, 1 for the rate-0 leaf, 2 for the g step and
ceil(3 · 32 / 128) = 1 for the rate-1 leaf, so its bound is 6 cycles against
4 at F = 1. Decode cycles of a packed job are counted as for a job of one
frame, from the first step of the job to the end of its last node step.

Profile cache
-------------

The cache has four slots. A slot holds 8,192 records and a mask of up to
N_MAX bits. A profile with R records takes ceil(R / 8,192) slots, which need
not be adjacent. Its mask is held by its first slot. The key of a profile is
the pair (``PROFILE_ID``, ``N_LOG2``).

A lookup that hits pins the profile's slots and skips the mask read and the
compile. A lookup that misses reads the mask, classifies the tree, and writes
the records into slots taken from the unpinned ones. A slot that holds no
valid profile is taken first, otherwise the least recently used one. A hit
refreshes every slot of its profile, a slot taken by a compile becomes the
most recently used one, and a lookup whose K differs refreshes nothing.
Taking a slot that belongs to another profile invalidates that whole
profile. If too few unpinned slots exist, the compile waits until a job
retires. A profile's tag becomes valid only after its last record and its
last mask word have been written, so an error or abort during the compile
leaves no profile behind. The compiling job still uses its records.

The number of clear mask bits is stored with the profile. A job whose K
differs from it completes INVALID, on a hit as on a miss. A compile that fails,
or whose job's K differs from the count, returns its pins at once, so the job
carries no slots. The profile of a job whose K differs still becomes valid,
because the count belongs to the mask.

PROFILE_FLUSH clears every tag at once. A job that holds slots at that moment
keeps reading them, and a compile in progress finishes for its own job, but
neither profile can be hit again. A flush at any time from a job's lookup to the end
of its compile keeps that profile from becoming valid. Pins are released when their job retires,
whatever its status.

Decode job flow
---------------

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - fetch
     - read and check the descriptor
   * - profile
     - look up the profile, or read the mask and compile it
   * - load
     - fill a free channel buffer from the LLR input, adding the combining buffer with ``COMBINE``
   * - decode
     - run the schedule on that buffer
   * - select
     - extract the result into the result buffer, check the CRC
   * - write-back
     - write the result, then the completion record
   * - retire
     - unpin the profile's slots and free the channel buffer

Jobs enter every stage in fetch order, and every job passes every stage. A
stage that receives a job whose status is already set passes it on without
doing work, so a failed job still reaches retire and releases what it holds. A
combining job writes its sums back to the combining buffer from the end of its
load, beside its decode, and its completion record also waits for that write-
back. The next job loads while the current one decodes, and the selector works
on job n while job n + 1 decodes. Job n + 1 writes no partial sum until the
selector has made its last read of job n. The selector starts job n + 1 only
after job n's last result beat has been handed to the DMA, and it raises no
result write request for a job before the last LLR beat of that job has been
received.

An abort ends the named job in whichever of the stages before write-back it is
in, once its outstanding DMA bursts have drained, and the job continues
through the remaining stages as a failed job. A job aborted while it decodes
leaves the decode core within 16 cycles, even in the middle of a step. A
combining job can be aborted only until its write-back begins (see Soft
combining below).

In adaptive mode a job can need the core again after its first select. While
a job can still retry, the next job is kept out of the core until the
selector reports a CRC pass for it or its retry has ended, and the core is
released after the final attempt. The selector decides the retry when the CRC
check of the first attempt ends, and a first attempt that fails writes no
result. A job aborted before its retry has started completes without
starting it.

LLR front end
-------------

The front end reads E bytes, saturates them, and inserts the values of the
removed positions, so the channel buffer holds N channel LLRs. It takes one
16-byte beat of the input per cycle.

Soft combining
~~~~~~~~~~~~~~

With ``COMBINE`` the front end reads the combining buffer beside the input,
one 16-byte beat of each per cycle. Byte i of the combining buffer is the
stored value s_i of position i, a signed byte. Let c_i be the channel LLR of
position i from the fixed-point rules, including the forced values of
shortened and punctured positions. The front end places the sum

   l_i = min(31, max(−31, c_i + s_i))

in the channel buffer for every position i from 0 to N − 1, and the decoder
decodes these sums. A punctured position therefore holds the saturated stored
value, and a shortened position holds min(31, 31 + s_i). The combining read
covers all N bytes whatever E is.

When the last beat of both reads has been received with OKAY, the front end
writes the N sums back to the combining buffer, byte i holding l_i as a signed
byte. The write-back reads the sums from the channel buffer in the cycles in
which the decoder does not read that buffer, so it runs beside the decode of
the same job. Nothing is written to the combining buffer while either read is
in progress. A job whose read fails (a response other than OKAY, or a
scatter-list error) or that is aborted before its write-back begins leaves the
combining buffer untouched.

The write-back begins in the cycle in which the front end starts it, after the
last read beat. From that cycle on the job can no longer be aborted, so an
abort never leaves a partly written combining buffer. When every write of the
write-back, and every list entry read of a ``COMB_SG`` write-back, has
returned OKAY, the record reports ``COMB_WRITTEN``. The flag stays set when a
later step fails, so a result write that fails after the write-back completes
DMA_ERROR with ``COMB_WRITTEN``. If a write or a list entry read of the
write-back returns any response other than OKAY, or the list breaks the rules
in Scatter lists, the rest of the write-back is dropped and the record reports
``COMB_UNDEFINED``. The buffer then holds undefined data, and the job
completes DMA_ERROR, or SG_ERROR for a list fault. When the result write of
the same job fails as well, the record carries the status of the result write.
A job that ends before its write-back begins reports neither flag. The record
of a combining job is written only after the last write response of its
write-back.

A combining job does not start either read until every earlier combining job
has received the last write response of its write-back or has ended without
one, because the memory orders no read behind an earlier write. The hold is
counted per job, so a write-back that has not issued its first burst still
holds the next combining job. Jobs without ``COMBINE`` are not held.

Channel buffers
~~~~~~~~~~~~~~~

There are two channel buffers. A buffer is taken at load and returned at
retire, so at most two jobs hold buffers between load and retire. A combining
job keeps its buffer until its write-back has finished, because its record
and retire wait for it.
