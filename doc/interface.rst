Interface specification
=======================

Porcupine-SCL encodes and decodes polar codes for jobs that software places in
descriptor rings in system memory. The block has one clock, one active-low
asynchronous reset, an AXI4-Lite slave for its registers, a 128-bit AXI4 master
for every memory access and a level interrupt. Every code parameter travels
with the job, so any power-of-two length N from 32 to N_MAX, any dimension K
and any frozen set can follow each other without reconfiguration.

Software fills decode and encode descriptors, advances a producer index, and
reads 32-byte completion records from a completion ring that the block fills.
The code conventions, the fixed-point rules and the decoder's exact behaviour
are given in the decoder specification (``decoder.rst``) and the encoder
specification (``encoder.rst``).

Ports
-----

All ports are synchronous to ``clk_i``. Inputs are sampled and outputs are
driven on the rising edge.

.. list-table::
   :header-rows: 1
   :widths: 24 8 10 58

   * - port
     - dir
     - width
     - function
   * - ``clk_i``
     - in
     - 1
     - clock, 333 MHz in the reference flow
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low; released synchronously inside the block
   * - ``s_axil_awvalid_i``, ``s_axil_awready_o``, ``s_axil_awaddr_i``
     - 
     - 1, 1, 12
     - AXI4-Lite write address; ``s_axil_awprot_i`` (3) is ignored
   * - ``s_axil_wvalid_i``, ``s_axil_wready_o``, ``s_axil_wdata_i``, ``s_axil_wstrb_i``
     - 
     - 1, 1, 32, 4
     - AXI4-Lite write data
   * - ``s_axil_bvalid_o``, ``s_axil_bready_i``, ``s_axil_bresp_o``
     - 
     - 1, 1, 2
     - AXI4-Lite write response
   * - ``s_axil_arvalid_i``, ``s_axil_arready_o``, ``s_axil_araddr_i``
     - 
     - 1, 1, 12
     - AXI4-Lite read address; ``s_axil_arprot_i`` (3) is ignored
   * - ``s_axil_rvalid_o``, ``s_axil_rready_i``, ``s_axil_rdata_o``, ``s_axil_rresp_o``
     - 
     - 1, 1, 32, 2
     - AXI4-Lite read data
   * - ``m_axi_ar*``
     - out
     - 
     - AXI4 read address: ``arid`` (4), ``araddr`` (64), ``arlen`` (8), ``arsize`` (3), ``arburst`` (2), ``arcache`` (4), ``arprot`` (3), ``arvalid``, input ``arready``
   * - ``m_axi_r*``
     - in
     - 
     - AXI4 read data: ``rid`` (4), ``rdata`` (128), ``rresp`` (2), ``rlast``, ``rvalid``, output ``rready``
   * - ``m_axi_aw*``
     - out
     - 
     - AXI4 write address: ``awid`` (4), ``awaddr`` (64), ``awlen`` (8), ``awsize`` (3), ``awburst`` (2), ``awcache`` (4), ``awprot`` (3), ``awvalid``, input ``awready``
   * - ``m_axi_w*``
     - out
     - 
     - AXI4 write data: ``wdata`` (128), ``wstrb`` (16), ``wlast``, ``wvalid``, input ``wready``
   * - ``m_axi_b*``
     - in
     - 
     - AXI4 write response: ``bid`` (4), ``bresp`` (2), ``bvalid``, output ``bready``
   * - ``irq_o``
     - out
     - 1
     - level interrupt, high while any enabled cause is set

Every AXI4 port name carries the ``_i`` or ``_o`` suffix of its direction, for
example ``m_axi_arvalid_o`` and ``m_axi_rdata_i``. The master issues INCR
bursts of full 16-byte beats (``arsize`` and ``awsize`` of 4), with ``arcache``
and ``awcache`` of 4'b0011 and ``arprot`` and ``awprot`` of 3'b000. A burst
carries at most 256 bytes and never crosses a 4 KB boundary. Every burst
address is aligned to 16 bytes, and a burst ends no later than the next
256-byte boundary of the address space. The master has no
lock, QoS, region or user signals.

AXI4-Lite
~~~~~~~~~

The register port accepts one write and one read at a time. A write needs
both its address and its data, which may arrive in either order or together.
Byte strobes are honoured for every read-write register. The two low
address bits are ignored. An access to an offset that holds no register is
answered OKAY, a read of it returns zero and a write to it has no effect. The
port never answers SLVERR or DECERR.

AXI4 master IDs
~~~~~~~~~~~~~~~

Each client of the DMA has its own ID, so the memory may reorder and
interleave data across clients while each client's bursts return in order.

.. list-table::
   :header-rows: 1

   * - ID
     - read client
     - write client
   * - 0
     - descriptor fetch
     - completion records
   * - 1
     - decoder frozen mask
     - combining buffer write-back
   * - 2
     - LLR input
     - decode result
   * - 3
     - combining buffer read
     - encoder output
   * - 4
     - encoder frozen mask
     - 
   * - 5
     - encoder payload
     - 
   * - 7
     - scatter-list entries
     - 

The master keeps at most 16 read bursts and 8 write bursts outstanding. It
issues a read burst only when the receiving client has buffer space for all
of it, so ``m_axi_rready_o`` stays high outside reset. It issues a write address only when every beat of that burst
is buffered. Write strobes are clear for every byte outside the buffer being
written. A read or write response whose ID matches no outstanding burst is
taken and dropped, and an assertion reports it in simulation, because it can
only follow a reset of the block alone that broke the rule in Reset.

DMA clients
~~~~~~~~~~~

Every unit reaches memory through a client port of the DMA. A client asks
for a transfer of one buffer, given by its address, its length in bytes and
its scatter flag, and the DMA splits the transfer into bursts. Each port is a
set of valid and ready handshakes.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - group
     - read client
     - write client
   * - request
     - ``req_valid``, ``req_ready``, ``req`` (address, length, scatter flag)
     - ``req_valid``, ``req_ready``, ``req`` (address, length, scatter flag)
   * - data
     - ``beat_valid``, ``beat_ready``, ``beat`` (16 bytes, byte count, last,
       status)
     - ``beat_valid``, ``beat_ready``, ``beat`` (16 bytes, last)
   * - end
     - the last beat, which carries the status
     - ``done_valid``, ``done_ready``, ``done_status``
   * - cancel
     - ``cancel``, held until the last beat
     - none

A read client has one transfer open at a time. It may raise its next request
once the last beat of the previous transfer has been accepted.

A write client packs its buffer into 16-byte beats and marks the final beat
last. It may raise its next request once the previous transfer's last beat
has been accepted. At most 4 transfers are open per client, and done reports
return in request order, one for each transfer. A transfer is open from the
cycle in which its request is accepted to the cycle in which its done report
is accepted. The DMA holds ``req_ready`` low while 4 transfers are open and
while the beats of the previous transfer are still being placed into bursts,
for example while its scatter list is being read, so a raised request must
stay raised.

The bursts of every transfer of one client carry that client's ID, so they
are issued, written and answered in request order. A done report is given
only after the write response of every burst of its transfer. Its status is
OK, DMA_ERROR after a non-OKAY response to one of the transfer's bursts or
list entries, or SG_ERROR for a list that fails the rules in Scatter lists.
After an error the transfer issues no further burst or list entry read, and
its remaining beats are accepted and discarded. An error ends only its own
transfer, so the transfers before and after it on the same client complete
with their own status.

A transfer fails at the first response that ends it, which is a non-OKAY
read beat or write response to one of its bursts or list entries, or the
response to a list entry that breaks the rules in Scatter lists. Addresses
that the DMA had already queued can still follow that response at the master
port, but no burst or list entry read of the failed transfer is presented
there for the first time later than 2 cycles after the cycle in which the
response is taken. The bound is the same for read and write transfers. The
DMA holds up to two addresses for each address channel, so the bound can be
passed only on a channel that is backed up. If the channel has held an
address back (valid without ready) before the second cycle and has had an
address valid in every cycle since, one more address of the transfer can be
presented, in the cycle after the address valid in the second cycle is
accepted.

A failed read transfer reaches its client as the last beat, which carries
the status and no data. The DMA presents that beat no later than 4 cycles
after the last beat of the transfer's bursts and list entry reads in flight
has been taken at the master port, whatever beats it still holds for the
client, and the beat takes the place of any beat that the client had not yet
accepted. The held beats are discarded after it, and the client's next
transfer waits until they are. A failed write transfer reaches its client as
its done report. Except in a read of several descriptors, a response other
than OKAY to a burst or a list entry raises the error of the job or ring that
owns the transfer no later than 8 cycles after that last beat or done report
is first valid at the client port, whether or not the client is ready to
take it and whatever the job's data path is doing. This bound holds for every
client: the descriptor, frozen mask, payload, LLR, combining and list entry
reads, and the record, result, output and combining write-back writes.

Registers
---------

Registers are 32 bits wide. Reset values are given in hexadecimal. RW
registers read back what was written, RO registers ignore writes, WO registers
read as zero, and W1C bits are cleared by writing one.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - offset
     - name
     - access
     - reset
     - contents
   * - 0x000
     - ``ID``
     - RO
     - 5043_5031
     - identity
   * - 0x004
     - ``VERSION``
     - RO
     - 0001_0002
     - major version in bits 31:16, minor in 15:0
   * - 0x008
     - ``CAP``
     - RO
     - build
     - LANES in 7:0, log2 N_MAX in 11:8, log2 of the largest list size in 15:12 (5, or 0 without list decoding), list decoding accepted in bit 16, soft combining accepted in bit 17, Chase post-processing accepted in bit 18 (set in every build), packed decode accepted in bit 19, packed encode accepted in bit 20
   * - 0x010
     - ``CTRL``
     - RW
     - 0000_0000
     - bit 0 DEC_EN, bit 1 ENC_EN, bit 2 CPL_EN, bit 4 STOP, bit 5 PACK_EN
   * - 0x014
     - ``CMD``
     - WO
     - 0000_0000
     - bit 0 PROFILE_FLUSH
   * - 0x018
     - ``STATUS``
     - RO
     - 0000_0001
     - bit 0 IDLE, bit 1 DEC_HALT, bit 2 ENC_HALT, bit 3 CPL_HALT
   * - 0x020
     - ``DEC_ABORT``
     - WO
     - 0000_0000
     - ring index of the decode job to abort in bits 15:0
   * - 0x024
     - ``ENC_ABORT``
     - WO
     - 0000_0000
     - ring index of the encode job to abort in bits 15:0
   * - 0x030
     - ``IRQ_STATUS``
     - W1C
     - 0000_0000
     - bit 0 CPL, bit 1 DEC_RING_ERR, bit 2 ENC_RING_ERR, bit 3 CPL_RING_ERR
   * - 0x034
     - ``IRQ_ENABLE``
     - RW
     - 0000_0000
     - one enable per ``IRQ_STATUS`` bit
   * - 0x038
     - ``COALESCE_COUNT``
     - RW
     - 0000_0000
     - records per CPL cause in bits 15:0, see Interrupts
   * - 0x03C
     - ``COALESCE_TIMEOUT``
     - RW
     - 0000_0000
     - cycles from the first record not yet signalled to the CPL cause in bits 31:0, see Interrupts
   * - 0x040
     - ``DEC_BASE_LO``
     - RW
     - 0000_0000
     - decode ring base address, bits 31:6 (bits 5:0 read as zero)
   * - 0x044
     - ``DEC_BASE_HI``
     - RW
     - 0000_0000
     - decode ring base address, bits 63:32
   * - 0x048
     - ``DEC_SIZE_LOG2``
     - RW
     - 0000_0000
     - log2 of the number of descriptors in bits 3:0, at most 15
   * - 0x04C
     - ``DEC_PROD``
     - RW
     - 0000_0000
     - producer index in bits 15:0, written by software
   * - 0x050
     - ``DEC_CONS``
     - RO
     - 0000_0000
     - consumer index in bits 15:0, advanced by the block
   * - 0x060 to 0x070
     - ``ENC_*``
     - 
     - 
     - encode ring, laid out as the decode ring
   * - 0x080
     - ``CPL_BASE_LO``
     - RW
     - 0000_0000
     - completion ring base address, bits 31:5 (bits 4:0 read as zero)
   * - 0x084
     - ``CPL_BASE_HI``
     - RW
     - 0000_0000
     - completion ring base address, bits 63:32
   * - 0x088
     - ``CPL_SIZE_LOG2``
     - RW
     - 0000_0000
     - log2 of the number of records in bits 3:0, at most 15
   * - 0x08C
     - ``CPL_PROD``
     - RO
     - 0000_0000
     - producer index in bits 15:0, advanced by the block
   * - 0x090
     - ``CPL_CONS``
     - RW
     - 0000_0000
     - consumer index in bits 15:0, written by software

CAP bit 19 is set only in builds in which packed decode jobs work, which are
the builds with list decoding. CAP bit 20 is set only in builds in which
packed encode jobs work. The packed encode path is not built in this release,
so bit 20 reads 0 in every build. PACK_EN enables the ``FRAMES`` field of the
descriptors (see Packed jobs).

Unused bits read as zero. ``BASE`` and ``SIZE_LOG2`` writes are ignored while
the ring's enable bit in ``CTRL`` is set. A ``SIZE_LOG2`` value above 15 is
stored as 15, after the strobes are applied. Writes to CMD, IRQ_STATUS,
DEC_ABORT and ENC_ABORT act only on bytes whose strobe is set. An abort write
acts when strobe 0 or 1 is set, and index bytes with a clear strobe are taken
as zero.

Rings
-----

A ring is an array of 2^SIZE_LOG2 entries at its base address. Indices are
16-bit counters that wrap at 65,536, and index i refers to entry i mod
2^SIZE_LOG2. A ring holds PROD − CONS entries (mod 65,536), and software must
keep that count at or below the ring size.

Descriptor rings
~~~~~~~~~~~~~~~~

While DEC_EN is set, STOP is clear and DEC_HALT is clear, the block reads
descriptors from DEC_CONS on whenever DEC_CONS differs from DEC_PROD and it
has room for another job. Room is counted in the ring's prefetch queue, which
holds four descriptors whose jobs have not started, and in the engine's eight
jobs in flight. One read carries up to four consecutive descriptors, as many
as DEC_PROD − DEC_CONS, the room and the ring's end allow. A read never
continues past the ring's last entry, so the descriptors after it come with
the next read, from entry 0. A read that the room has shortened is issued only
once the prefetch queue holds fewer than two descriptors, which keeps reads
long while the next job's descriptor is already on chip.

DEC_CONS advances by one as each descriptor of a read is accepted into the
prefetch queue, in the cycle after its last beat is accepted there, and the
entry may then be reused by software. DEC_CONS therefore counts the
prefetched descriptors too. A descriptor whose beats have arrived at the AXI4
port but are still buffered in the DMA is not yet accepted, and DEC_CONS does
not count it. The encode ring works the same way with
ENC_EN and ENC_HALT. The two rings share one descriptor reader with one read
in progress at a time. When both have descriptors to fetch, the reads
alternate between them, starting with the decode ring after reset.

If a descriptor read ends with any response other than OKAY, the descriptors
of that read that reached the queue in full are accepted and run as jobs.
These can stop short of the failed entry, because beats that the DMA still
buffers when a later beat fails are dropped. When the read carried several
descriptors, the block therefore reads the first descriptor that was not
accepted again, alone, even when STOP has been set or the enable bit cleared
in the meantime, since this read completes the one in progress. The re-read
uses the BASE and SIZE_LOG2 in force when it is issued. Only a failed
read of one descriptor halts the ring, so the consumer index stops exactly on
the entry whose read failed, every descriptor before it runs, and the
descriptors behind it are read when the fetch resumes. A failed read of
several descriptors raises no cause.

When the ring halts, its HALT bit is set, its error cause is raised, and no
record is written for the failed entry. Jobs already fetched run to
completion. A read of one descriptor that fails after its ring's enable bit
was cleared, or in the cycle in which it is cleared, raises the cause but does
not set HALT.
Clearing the ring's enable bit clears its HALT bit, and setting the enable bit
again resumes the fetch at the consumer index.

A prefetched job is fetched and in flight, so it is handled like any other
fetched job. STOP and a cleared enable bit end only the reading of new
descriptors, and the prefetched jobs run and write their records. An abort
that names a prefetched job by its ring index ends it as described in Stop,
idle and abort, and it completes ABORTED when its engine takes it, unless
validation has already given it another status.

Completion ring
~~~~~~~~~~~~~~~

Every fetched descriptor produces exactly one completion record, whatever its
status. The completion writer takes a finished job only while CPL_EN is set,
CPL_HALT is clear and the job's record has a place in the ring, that is, while
CPL_PROD − CPL_CONS plus the records already taken and not yet written is
below the ring size. A full ring, or a cleared CPL_EN, stalls the engine whose
job is finishing, and that engine resumes when software advances CPL_CONS or
sets CPL_EN. A record is written only after every write response of the job's
output, and of a combining job's write-back, has returned.

The writer holds up to four records and keeps up to four record writes in
flight. Each record is written at the ring index CPL_PROD plus the number of
records taken before it and not yet counted, and the responses return in the
order of the writes. CPL_PROD advances by one, and the CPL cause is raised, for
each record in turn once that record's own write response has returned OKAY
and no response to an earlier record has failed since the last time the
records were written again. Clearing CPL_EN stops the writing of further
records, and the writes in flight complete and are counted under the same
rule.

Decode jobs complete in the order in which they were fetched, and so do
encode jobs. Records of the two engines interleave in the order in which the
jobs finish. When both engines finish in the same cycle, the decode record is
written first.

If a record write ends with any response other than OKAY, the CPL_RING_ERR
cause is raised, CPL_PROD stays on the failed record, and both engines stall
at their next record. If CPL_EN is set in the cycle in which the failed
response returns, CPL_HALT is set as well. The records before the failed one
are counted and have raised their CPL causes. Every record write issued
before the failed response returned and behind the failed record may already
be in memory, but its response, whatever it is, is taken without effect. It
raises no cause, is not counted and cannot set CPL_HALT. This rule is the same
whether CPL_EN is set or cleared. When CPL_EN is next set with CPL_HALT clear
(clearing CPL_EN clears CPL_HALT), the failed record and the records behind
it are written again in order, at the same ring indices, and the rule starts
afresh with them.

Descriptors
-----------

Decode and encode descriptors are 64 bytes, little endian, and aligned to 64
bytes by their ring.

.. list-table::
   :header-rows: 1
   :widths: 10 8 18 64

   * - offset
     - bytes
     - field
     - meaning
   * - 0x00
     - 4
     - ``TAG``
     - copied into the completion record
   * - 0x04
     - 1
     - ``N_LOG2``
     - log2 of the code length N
   * - 0x05
     - 1
     - ``LIST_SIZE``
     - decode only: L, or Lmax in adaptive mode (1, 2, 4, 8, 16 or 32)
   * - 0x06
     - 2
     - ``FLAGS``
     - see below
   * - 0x08
     - 2
     - ``K``
     - code dimension, including the C CRC bits
   * - 0x0A
     - 2
     - ``E``
     - transmitted length
   * - 0x0C
     - 1
     - ``CRC_LEN``
     - CRC length C, 0 to 24
   * - 0x0D
     - 1
     - ``FRAMES``
     - F − 1, where F is the number of frames of a packed job, read only while ``PACK_EN`` is set
   * - 0x0E
     - 2
     - ``PROFILE_ID``
     - decode only: software's name for the frozen set, the cache key with N
   * - 0x10
     - 4
     - ``CRC_POLY``
     - CRC polynomial in bits C−1:0, the x^C term implied
   * - 0x14
     - 4
     - ``CRC_INIT``
     - initial CRC register in bits C−1:0
   * - 0x18
     - 8
     - ``MASK_ADDR``
     - frozen mask, N bits packed LSB first, a set bit freezes u_i
   * - 0x20
     - 8
     - ``IN_ADDR``
     - decode: E signed LLR bytes; encode: K − C payload bits packed LSB first
   * - 0x28
     - 8
     - ``OUT_ADDR``
     - decode: the result; encode: E coded bits packed LSB first
   * - 0x30
     - 8
     - ``COMB_ADDR``
     - decode only: combining buffer of N signed bytes
   * - 0x38
     - 8
     - reserved
     - ignored

Bits of the CRC fields above C − 1 are ignored. Buffers may have any byte
address and need not be aligned.

.. list-table:: ``FLAGS``
   :header-rows: 1

   * - bit
     - name
     - meaning
   * - 0
     - ``ADAPTIVE``
     - decode: first attempt at L = 1, one retry at Lmax on a CRC failure
   * - 1
     - ``OUT_CODEWORD``
     - decode: write the N-bit codeword estimate instead of the payload
   * - 2
     - ``COMBINE``
     - decode: add the combining buffer to the input and write the sums back
   * - 3
     - ``PUNCTURE``
     - remove the first N − E positions instead of the last
   * - 4
     - ``IN_SG``
     - ``IN_ADDR`` points to a scatter list
   * - 5
     - ``OUT_SG``
     - ``OUT_ADDR`` points to a scatter list
   * - 6
     - ``COMB_SG``
     - decode: ``COMB_ADDR`` points to a scatter list
   * - 9:7
     - ``CHASE_T``
     - decode: T, the number of least reliable positions that Chase post-processing tests, 0 (off) to 6
   * - 15:10
     - ``CHASE_P``
     - decode: P − 1, where P is the number of test patterns, 1 to 2^T

An encode descriptor may set only ``PUNCTURE``, ``IN_SG`` and ``OUT_SG``. A
decode descriptor with ``CHASE_T`` of zero runs no Chase post-processing, and
its ``CHASE_P`` is ignored. The decoder specification gives the ranking, the
patterns and the order of attempts.

Every CRC check of a wrong path passes by chance with a probability of about
2^−C, and a Chase job checks more paths. A frame that no attempt decodes
correctly is returned with CRC_OK set and a wrong payload with a probability
of about 1 − (1 − 2^−C)^M, where M is the number of paths checked: L·(P + 1)
for a job at list size L, and 1 + Lmax·(P + 1) for an adaptive job. With
C = 11 the rate is shown below, so firmware chooses C, L and P together.

.. list-table:: False passes among frames that no attempt decodes, C = 11
   :header-rows: 1

   * - L
     - without Chase
     - with P = 64
   * - 8
     - 0.4 %
     - 22 %
   * - 16
     - 0.8 %
     - 40 %
   * - 32
     - 1.6 %
     - 64 %

Validation
~~~~~~~~~~

The block checks every fetched descriptor before any of its buffers is read.
A descriptor that fails a check completes with the status in the table and
does no other memory access. When several checks fail, INVALID is reported.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - condition
     - status
   * - ``N_LOG2`` below 5 or above log2 N_MAX
     - INVALID
   * - K of 0 or above N
     - INVALID
   * - E below K or above N
     - INVALID
   * - C above 24, or C not below K
     - INVALID
   * - decode: ``LIST_SIZE`` not 1, 2, 4, 8, 16 or 32
     - INVALID
   * - decode: ``LIST_SIZE`` above 1 with N above 4,096
     - INVALID
   * - decode: ``LIST_SIZE`` above 1 with ``LIST_SIZE`` · N above N_MAX
     - INVALID
   * - decode: ``ADAPTIVE`` with C of 0, or with ``LIST_SIZE`` of 1
     - INVALID
   * - a decode-only flag in an encode descriptor, ``CHASE_T`` and ``CHASE_P`` included
     - INVALID
   * - decode with ``CHASE_T`` above zero: ``CHASE_T`` above 6, C of 0, P above 2^T, or ``CHASE_T`` above E
     - INVALID
   * - ``PACK_EN`` set and ``FRAMES`` above 31
     - INVALID
   * - decode with ``PACK_EN`` set and F above 1: ``LIST_SIZE`` other than 1, ``ADAPTIVE``, ``COMBINE``, or ``CHASE_T`` above zero
     - INVALID
   * - decode with ``PACK_EN`` set and F above 1: N above 4,096, or P · N above N_MAX
     - INVALID
   * - decode: ``LIST_SIZE`` above 1 or ``ADAPTIVE`` in a build without list decoding
     - UNSUPPORTED
   * - decode: ``COMBINE`` in a build without soft combining
     - UNSUPPORTED
   * - decode with ``PACK_EN`` set and F above 1 in a build whose CAP bit 19 is clear
     - UNSUPPORTED
   * - encode with ``PACK_EN`` set and F above 1 in a build whose CAP bit 20 is clear
     - UNSUPPORTED

With the default N_MAX of 32,768 the two list checks allow L = 2, 4 and 8 up
to N = 4,096, L = 16 up to N = 2,048 and L = 32 up to N = 1,024. With an
N_MAX of 4,096 they allow L = 32 up to N = 128. The same checks apply to
Lmax in adaptive mode.

In the packed rows F is ``FRAMES`` + 1 and P is F rounded up to a power of
two. None of them applies while ``PACK_EN`` is clear, whatever byte 0x0D
holds. With the default N_MAX the packed decode limit allows F up to 8 at
N = 4,096, 16 at N = 2,048 and 32 up to N = 1,024, and with an N_MAX of 4,096
it allows F of 32 up to N = 128. Encode jobs have no limit on F · N. Every
packed encode job with F above 1 that passes the other checks completes
UNSUPPORTED in this release, because CAP bit 20 is clear, and so does every
packed decode job in the build without list decoding.

After the descriptor checks, the decoder compares K with the number of clear
bits in the frozen mask. A job whose K differs completes INVALID without
reading its LLRs. The encoder makes the same comparison after it has read the
mask, and may already have read its payload. It then completes INVALID,
writes no output, and its output buffer holds undefined data.

For shortening (E < N without ``PUNCTURE``) the mask must freeze the last
N − E positions. The block does not check this. A mask that breaks the rule
gives a codeword that is not zero at the removed positions, and the decoder
assumes that it is.

Scatter lists
~~~~~~~~~~~~~

A buffer flag set in ``FLAGS`` makes its address point to a scatter list of
16-byte entries, aligned to 16 bytes. The entries are read in order and their
lengths add up to the buffer length. The walker never reads past an entry
with the last flag, or past the entry that completes the buffer.

The walker reads the next entry as soon as the current one has arrived
without the last flag, so entry reads overlap the transfer of earlier pieces.
It holds at most two pieces whose bursts have not all been formed, and it
waits with the next entry read while it holds two. Every entry read waits for
the entry before it, so a list of small pieces moves one piece per entry read
latency.

Every client has a walker of its own, and the entry reads of all walkers
share read ID 7. A walker that waits for buffer space, for write
backpressure or for its own entry never holds back another client's walk, so
the payload list of one encode frame, the output list of the frame before it,
and the input, combining and result lists of decode jobs progress
independently.

.. list-table::
   :header-rows: 1

   * - offset
     - bytes
     - field
   * - 0x00
     - 8
     - address of the piece, any byte alignment
   * - 0x08
     - 4
     - length of the piece in bytes
   * - 0x0C
     - 4
     - bit 0 LAST, other bits ignored

An entry of length zero, or a list whose last entry ends before the buffer
does, ends the job with SG_ERROR. The bytes of a piece beyond the buffer's
length are not accessed. A non-OKAY response to an entry read ends the job
with DMA_ERROR.

Buffer lengths
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - buffer
     - length in bytes
   * - frozen mask
     - N / 8
   * - decode input
     - E
   * - decode result, payload
     - ceil((K − C) / 8)
   * - decode result, codeword
     - N / 8
   * - combining buffer
     - N
   * - encode payload
     - ceil((K − C) / 8)
   * - encode output
     - ceil(E / 8)

A packed job of F frames multiplies every length but that of the frozen mask
by F: its decode input is F · E bytes, its decode result F · R bytes, where R
is ceil((K − C) / 8), or N / 8 with ``OUT_CODEWORD``, its encode payload
F · ceil((K − C) / 8) bytes and its encode output F · ceil(E / 8) bytes.

Bit streams are packed LSB first: bit j of a stream is bit j mod 8 of byte
j / 8. The unused high bits of a written stream's last byte are zero. The
unused high bits of a read stream's last byte are ignored.

Packed jobs
~~~~~~~~~~~

A packed job carries F frames of one code shape, with one N, K, E, frozen
set, CRC and rate matching, and the block decodes or encodes all of them in
one pass. F is ``FRAMES`` + 1, from 1 to 32. ``FRAMES`` is read only while
``PACK_EN`` is set in CTRL. While ``PACK_EN`` is clear, byte 0x0D is ignored
as in earlier releases, so software may leave any value there, and every job
has one frame. A job with F of 1 behaves exactly as the same job with
``PACK_EN`` clear.

The frames follow each other in the job's buffers, and the job reads one
frozen mask for all of them. Frame f, counted from 0, starts at byte f · E of
the decode input and at byte f · R of the decode result. It starts at byte
f · ceil((K − C) / 8) of the encode payload and at byte f · ceil(E / 8) of the
encode output. Each frame of a bit stream therefore starts on a byte
boundary, and the unused high bits of a frame's last byte are written as
zero and ignored on read. A scatter list describes the whole buffer, so a
frame can cross the boundary between two entries.

A packed decode runs at L = 1. Each frame's result is exactly that of the
same frame decoded alone as a job of one frame at L = 1, and it is written
whether or not the frame's CRC passed. The record reports ``LIST_USED`` of 1,
``ATTEMPTS`` of 1, and ``CYCLES`` and ``SELECT_CYCLES`` of the whole job.
CRC_OK is set when C is above zero and every frame passes its CRC, and
``CRC_PASS`` gives the outcome of each frame.

Errors and aborts act on the whole job. An abort, a DMA error or a
scatter-list error ends it with the status that a job of one frame reports
in the same case, and an abort or a failed read leaves no frame's result in
the result buffer. The rules of Stop, idle and abort apply unchanged, with
the write-back of a packed decode beginning at its first result write.

A descriptor takes the value of PACK_EN in force when the block checks it.
The order of a PACK_EN write and the check of a descriptor already fetched
is free (see Requests that meet), so software must change PACK_EN only while
no descriptor has been published that has not yet completed.

Completion records
------------------

.. list-table::
   :header-rows: 1
   :widths: 10 8 18 64

   * - offset
     - bytes
     - field
     - meaning
   * - 0x00
     - 4
     - ``TAG``
     - the descriptor's tag
   * - 0x04
     - 1
     - ``STATUS``
     - status code
   * - 0x05
     - 1
     - ``TYPE``
     - 0 decode, 1 encode
   * - 0x06
     - 1
     - ``FLAGS``
     - bit 0 CRC_OK, bit 1 COMB_UNDEFINED, bit 2 COMB_WRITTEN
   * - 0x07
     - 1
     - ``LIST_USED``
     - list size of the last decode attempt, 0 when none ran
   * - 0x08
     - 1
     - ``ATTEMPTS``
     - decode attempts run, 0 to 66
   * - 0x09
     - 1
     - ``CHASE``
     - bit 7 RAN, bit 6 PASSED, bits 5:0 the passing pattern j
   * - 0x0A
     - 2
     - ``RING_INDEX``
     - the 16-bit ring index at which the descriptor was fetched
   * - 0x0C
     - 4
     - ``CYCLES``
     - decode: decode cycles of all attempts; encode: cycles from the job's start to its last output write response
   * - 0x10
     - 4
     - ``SELECT_CYCLES``
     - decode: cycles spent in selection; encode: zero
   * - 0x14
     - 4
     - ``CRC_PASS``
     - decode: bit f set when frame f of a packed job passed its CRC
   * - 0x18
     - 8
     - reserved
     - zero

CRC_OK is set when C is above zero and the selected path's CRC matches. It is
clear when C is zero. For a job that ends with any status other than OK,
CRC_OK is clear and the cycle counts hold what was counted until the job
ended. The cycle counters saturate at 2^32 − 1. ``CRC_PASS`` is zero for a job
of one frame, for an encode job, for C of zero and for any status other than
OK.

``ATTEMPTS`` counts every decode attempt that the core started, Chase
patterns included, so a Chase job reports at most 2 + 64. ``CYCLES`` is the
sum of the decode cycles of every attempt and ``SELECT_CYCLES`` the sum of
every selection. A selection that writes the result buffer ends in the cycle
in which its last result word is in the buffer. A selection that writes
nothing (the failing first attempt of an adaptive job, or a failing pattern)
ends in the cycle in which the CRC result of its last path is known.

``CHASE`` is zero when no pattern attempt was started. RAN is set once the
first pattern attempt has started. PASSED is set, with bits 5:0 holding j,
when pattern j passed its CRC and gave the result. A job whose patterns all
failed reports RAN alone (0x80), and so does a job that ended during its
patterns with a status other than OK.

The two combining flags tell software what a combining job left in its
combining buffer, whatever the job's status. The write-back starts in the
cycle in which the front end requests its first write of the sums, after the
last beat of the job's reads (see Stop, idle and abort).

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - COMB_WRITTEN
     - COMB_UNDEFINED
     - combining buffer
   * - 0
     - 0
     - untouched: the job is not a combining job, or it ended before its
       write-back started
   * - 1
     - 0
     - holds the new sums: every write of the write-back, and every list
       entry read of a COMB_SG write-back, returned OKAY
   * - 0
     - 1
     - undefined: the write-back started, and a write or a list entry read
       returned a response other than OKAY, or the list failed the rules in
       Scatter lists

A job whose write-back completed keeps COMB_WRITTEN when a later step fails,
so a result write that fails after the write-back completes DMA_ERROR with
COMB_WRITTEN set. A job whose write-back failed completes DMA_ERROR, or
SG_ERROR for a list fault, unless the job failed in another way too (a
failed read or result write), whose status the record then carries. The two
flags are never set together.

.. list-table:: Status codes
   :header-rows: 1

   * - code
     - name
     - cause
   * - 0
     - OK
     - the job ran to the end; the CRC result is in ``FLAGS``
   * - 1
     - INVALID
     - a field out of range, or K that disagrees with the mask
   * - 2
     - UNSUPPORTED
     - a feature left out of this build
   * - 3
     - DMA_ERROR
     - a response other than OKAY on one of the job's buffers or scatter lists
   * - 4
     - SG_ERROR
     - a zero-length entry, or a list that ends before the buffer
   * - 5
     - ABORTED
     - ended by a write to the engine's abort register

Interrupts
----------

``irq_o`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set. It
changes in the same cycle as IRQ_STATUS and one cycle after IRQ_ENABLE. Causes
stay set until software clears them.

.. list-table::
   :header-rows: 1

   * - bit
     - cause
     - set when
   * - 0
     - CPL
     - a completion record's write response has returned, subject to coalescing
   * - 1
     - DEC_RING_ERR
     - the decode ring halts on a descriptor read error
   * - 2
     - ENC_RING_ERR
     - the encode ring halts on a descriptor read error
   * - 3
     - CPL_RING_ERR
     - the completion ring halts on a record write error

The error causes are never delayed. The CPL cause can be coalesced. A record
is counted in the cycle in which its write response has returned OKAY, and it
stays not yet signalled until the CPL cause is next set. A response returns
to the completion writer a fixed number of cycles after it is taken at the
master port, the same for every record. The number is not specified. The CPL cause is set
at the end of a cycle in which any of these conditions holds:

* the records not yet signalled, those counted in this cycle included, number
  at least one and at least ``COALESCE_COUNT``
* ``COALESCE_TIMEOUT`` is not zero, and at least ``COALESCE_TIMEOUT`` cycles
  have passed since the cycle in which the oldest record not yet signalled was
  counted
* at least one record is not yet signalled, and the completion ring is full:
  CPL_PROD, with the records counted in this cycle, minus the CPL_CONS in
  force in this cycle equals the ring size

The third condition applies whatever the two registers hold. A full ring
stalls both engines until software advances CPL_CONS, so without it a
``COALESCE_COUNT`` above the records that fit in the ring, with the timeout at
zero, would hold back the cause for good.

Setting the cause signals every record counted up to and including that cycle.
A ``COALESCE_COUNT`` of 0 or 1 sets the cause for every record in the same
cycle as without coalescing, and the timeout then has no effect. A
``COALESCE_TIMEOUT`` of 0 disables the timeout, so records wait for the count.
A timeout of T sets the cause T cycles later than the oldest record alone
would have set it, so a timeout of 1 delays it by one cycle. The reset values
give one CPL cause per record.

Writes to IRQ_STATUS and IRQ_ENABLE take effect in the cycle in which
``s_axil_bvalid_o`` is raised for them, so a W1C clears its cause at the end
of that cycle, and ``irq_o`` changes in the next cycle after either write.
Writes to ``COALESCE_COUNT``,
``COALESCE_TIMEOUT`` and CPL_CONS take effect in the cycle in which
``s_axil_bvalid_o`` is raised for them, and in that cycle and every later one
the conditions are evaluated with the new values. A write neither discards
the records not yet signalled nor restarts the timeout, so a count lowered to
the number of records waiting, or a timeout lowered below the time already
waited, sets the cause in that cycle. Clearing CPL in IRQ_STATUS, or CPL_EN
in CTRL, does not change the count of records not yet signalled.

Stop, idle and abort
--------------------

Setting STOP ends the fetch of new descriptors on both rings once any
descriptor read in progress has completed. Jobs already fetched, prefetched
jobs included, run to completion and write their records. IDLE is set when
no job is in flight in either engine, no record is waiting to be written, no
AXI4 burst is outstanding and the descriptor reader is idle with no re-read
owed. A re-read is owed from the cycle in which a read of several
descriptors fails until the re-read of its first descriptor that was not
accepted has been issued, so IDLE stays clear from that failure until the
re-read has ended and any job that it brought has written its record. Clearing STOP resumes the
fetch.

A job is in flight from the arrival of its whole descriptor until its record
has been written, so an abort can name a fetched job that has not started. A write
to DEC_ABORT names a decode job by the ring index at which it was fetched. If
that job is in flight and has not begun its write-back, it ends with status
ABORTED as soon as its outstanding bursts have drained, and the job behind it
continues normally. A write that names no such job has no effect. Write-back
begins when the decoder starts writing the job's result, so an aborted job
never leaves a partial result behind a record that says OK. A combining job's
write-back begins earlier, when the front end starts writing its sums back to
the combining buffer after the last beat of its reads, so a combining job
completes ABORTED only with its combining buffer untouched. ENC_ABORT does the
same for encode jobs, whose write-back begins in the first cycle of the
encoder's output write request. An encode job aborted before that cycle
completes ABORTED without writing its output, and an abort in that cycle or
later has no effect. The record's status tells software which of the two
happened.

A failed transfer and an abort of the same job are settled by the first one
raised, and an error raised in the same cycle as the abort wins. The error
is raised within the bound given in DMA clients, so an abort written after
that bound has passed has no effect, and the job completes with the error's
status (DMA_ERROR, or SG_ERROR for a list fault). An abort written earlier
may end the job either way.

An abort of a decode job with Chase post-processing follows the same rules.
A job without ``COMBINE`` that is aborted between two attempts, or during a
pattern attempt, ends ABORTED once its in-flight steps have retired, starts
no further attempt and writes no result. A combining job cannot be aborted
once its load has ended, so an abort during its patterns has no effect, and
the job completes with its own status.

A job whose status was already set by validation keeps that status when it
is aborted. A decode job whose K differs from its mask ends INVALID if the
profile stage compared K before the abort took effect, and ABORTED otherwise.

Reset
-----

Reset clears every register and every piece of state to the values in the
register table. ``s_axil_awready_o``, ``s_axil_wready_o``,
``s_axil_arready_o``, ``s_axil_bvalid_o``, ``s_axil_rvalid_o``,
``m_axi_arvalid_o``, ``m_axi_awvalid_o``, ``m_axi_wvalid_o``,
``m_axi_rready_o``, ``m_axi_bready_o`` and ``irq_o`` are low while ``rst_ni``
is low and until it has been high at two rising edges. The first
AXI4-Lite access after reset is accepted from the first cycle in which
``rst_ni`` has been high at two rising edges, and it sees reset values.

Outstanding AXI4 bursts live in the interconnect, so the block alone may be
reset only while IDLE is set. Otherwise the block and the interconnect behind
its master port must be reset together. Rings come out of reset disabled,
with all indices at zero and the profile cache empty.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests in the same cycle
     - outcome
   * - a write of one to an IRQ_STATUS bit and that cause being set
     - the cause stays set
   * - a write of one to the CPL bit of IRQ_STATUS and a record that does not reach ``COALESCE_COUNT``
     - the cause is cleared, and the record counts as not yet signalled
   * - a write to ``COALESCE_COUNT`` or ``COALESCE_TIMEOUT`` and a record or the timeout that reaches the old value
     - the old value applies in the cycle before the write takes effect, so the cause is set
   * - a write to ``COALESCE_COUNT`` or ``COALESCE_TIMEOUT`` that takes effect in the cycle in which the new value is reached
     - the new value applies, so the cause is set in that cycle
   * - a write to DEC_PROD or ENC_PROD while a read of that ring is in progress
     - the read in progress keeps the number of descriptors it was issued for; the new value is used for the next fetch decision, from the next cycle on
   * - a write to CPL_CONS while record writes are in flight
     - the writes in flight are not affected; the new value is used from the cycle in which ``s_axil_bvalid_o`` is raised for the write
   * - clearing CPL_EN while record writes are in flight
     - the writes complete; each that returns OKAY with no failed response ahead of it advances CPL_PROD and raises CPL, and every response behind a failed one is taken without effect
   * - an abort write and the named job beginning its write-back
     - write-back wins, and the job completes with its own status
   * - an abort write and a combining job beginning the write-back of its combining buffer
     - write-back wins, the job completes with its own status, and the combining buffer is written
   * - an abort write and the named job completing before write-back (an INVALID job, for example)
     - the job's own status wins
   * - an abort write and the end of the named job's descriptor read
     - the order is free: the job ends ABORTED, or the write has no effect
   * - PROFILE_FLUSH while a job holds a profile slot
     - every tag is cleared at once; the holding job keeps reading its slots, which return to the free pool when it retires
   * - PROFILE_FLUSH while a profile is being compiled
     - the compiling job uses its profile, but the profile's tag never becomes valid, so later jobs miss
   * - PROFILE_FLUSH and a lookup
     - the flush acts first, so the lookup misses
   * - setting STOP while a descriptor read is in progress
     - the read completes and its jobs run; no further descriptor is read
   * - a write to CTRL clearing an enable bit while its ring is being read
     - the read in progress completes and its jobs run
   * - a write to PACK_EN and descriptors already fetched, in the prefetch queue or in a read in progress
     - the order is free: each such descriptor is checked with the old or the new value
   * - two abort writes naming different jobs
     - each is handled in its own cycle; the register port takes one write at a time
   * - an abort write and a Chase job's pattern attempt starting
     - the order is free: the job ends ABORTED with or without that attempt counted in ``ATTEMPTS``, and no later attempt starts
   * - an abort write and a pattern attempt's CRC pass
     - the job ends ABORTED unless its result write has begun, as for any job
   * - the next job's load into the other channel buffer and a Chase job's pattern attempt
     - each buffer keeps its own ranked positions, and the patterns act only on the reads of the Chase job's own buffer
   * - a combining job's write-back and a pattern attempt on the same buffer
     - the write-back writes the stored sums, never pattern values, because the patterns never change the buffer
   * - an abort write and a list phase of the named job, at any cycle of its candidate steps or of its pointer row copy
     - the job ends ABORTED once the phase has stopped and its bursts have drained; the next job starts from one active path with fresh pointer rows and decodes exactly
   * - the last metric update of a list decode (a trailing rate-0 leaf) and the start of its selection
     - selection waits for the update, so the paths are ranked on their final metrics

Software that reuses a profile ID for a different mask must write
PROFILE_FLUSH after every job that used the old mask has passed its profile
lookup, and before it produces the first descriptor with the new mask.
