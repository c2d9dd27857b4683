Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan, and a second reading of the plan followed.
The descriptor prefetch, the completion writes in flight, the open write
transfers, the encoder's overlapped frames and the combining write-back were
reviewed after they were built, against the requirements and the
specifications without the RTL (DR-23 to DR-29). The plan of Chase
post-processing was reviewed in the same way before its design (DR-30 to
DR-34), and so was the plan of list sizes of 16 and 32 (DR-35 to DR-37) and
that of packed short codes (DR-38 to DR-42).
Each finding below was worked as a concrete case and fixed in the plan or the
design. The last column names the test or run that covers the case, with the
make target that runs it. A finding whose cover has not run yet says so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - (32768, 29492) at L = 1: selection reads 32,768 bits at 64 per cycle inside the counted decode cycles, which the bound does not charge, so the 10 % margin is lost.
     - high
     - Decode cycles end at the last node step. Selection is counted apart and overlaps the next job's decode behind an interlock on the partial sums.
     - ``perf_decode`` (``make perf``): back-to-back (32768, 29492) frames, decode cycles against the bound, end-to-end throughput. ``test-core`` checks the decode cycles of every lone job against the bound exactly.
   * - DR-2
     - Dependent f steps on single-port alpha banks: the tail writes of one step collide with the head reads of the next, about 3 cycles per step and 1,000 per frame.
     - high
     - 1R1W alpha and beta banks, a write-to-read bypass and a per-path scoreboard of written words.
     - ``test-core``: dependent f and g chains of every length from 2 to N/2 at L = 1, checked against the model, and the cycle ratio in ``perf_decode``. At L = 2, 4 and 8 the chains run inside the random, constructed and block-mask list jobs of ``test-core``, with no dedicated chain test, and ``perf_list_decode`` (``make perf``) measures the (2048, 1723) L = 4 ratio.
   * - DR-3
     - A right child whose own right child is internal has no step to fuse its combine into, and the root spine alone costs hundreds of uncharged cycles.
     - high
     - Beta is banked by stage. A consumer reads one word per stage along the right spine and XORs them, and the g step stores the consumed left-child beta once.
     - ``right_spines``, ``k_max_32768`` and ``random_masks`` in ``test-data``, and the spine and random-mask jobs of ``test-core``.
   * - DR-4
     - PROFILE_FLUSH while job A (ID 3, mask M1) decodes, then job B (ID 3, mask M2): B hits M1's entry and completes OK with wrong data.
     - high
     - The flush clears every tag at once. A pinned slot stays readable by its job and returns to the pool at retire.
     - ``flush_while_pinned`` (``test-data``), ``profile_hit_and_flush`` (``test-top``) and the flush tests of ``test-prof``.
   * - DR-5
     - A four-slot job fails during its load and never reaches selection, so its slots stay pinned and the next job waits forever. Two failed jobs keep both channel buffers.
     - high
     - Every job passes one retire step. A tag becomes valid only after its last record and mask word.
     - ``four_slot_job_errors`` (``test-top``), ``stage_errors`` (``test-data``), and the ``prof_cache`` proof of ``make formal``.
   * - DR-6
     - A combining job fails halfway (short scatter list, SLVERR or abort) after a streaming read-add-write has updated half of the buffer, so a resubmission adds the transmission twice.
     - high
     - Write-back only after every read returned OKAY, from the sums in the channel buffer. Abort waits for the write-back, and a write error flags the buffer undefined.
     - ``comb_failures`` (``test-data``): a short combining list, a short input list, SLVERR on the LLR input and on the combining read, and aborts with either read held, each leaving the buffer untouched and the resubmission added once. ``comb_abort_sweep`` aborts a combining job at every 11 cycles of its life, and ``comb_write_error`` covers the write error.
   * - DR-7
     - Job 10 combines into buffer B with delayed write responses, job 11 does not combine, and job 12 reads B behind job 11 only, so it reads stale sums.
     - medium
     - The DMA holds combining reads while any combining write-back is pending.
     - ``comb_order`` (``test-dma``) for the hold of combining reads in the DMA, and ``comb_order_dr7`` (``test-data``) for jobs 10 to 12 with the write responses of job 10 held.
   * - DR-8
     - The block alone is reset while a result burst is half written and reads are outstanding, and stale beats and responses are taken for new bursts.
     - high
     - STOP and IDLE. The block alone is reset only while IDLE, otherwise with the interconnect. A response with no matching burst is dropped and asserted on.
     - ``stop_idle_reset_block``, ``reset_all_mid_traffic``, ``first_access_after_reset`` and ``drop_unknown_id`` (``test-top``), ``reset_mid_traffic``, ``unknown_read_id`` and ``unknown_write_id`` (``test-dma``).
   * - DR-9
     - Job n's long result is still being written behind encoder traffic when short job n + 1 reaches selection and overwrites the single result buffer.
     - medium
     - Selection waits until the previous write-back has handed its last beat to the DMA.
     - ``long_write_back`` (``test-data``).
   * - DR-10
     - The encoder needs each mask word twice, 511 words apart, and reading it twice fills the read channel together with the decoder's load.
     - medium
     - A 511-word mask delay line beside pass 1.
     - ``perf_encode`` (``make perf``) with decodes loading beside the encoder, and the throughput runs of ``test-enc``.
   * - DR-11
     - The bound charges N_v/64 per step without saying which node's length, and the two readings differ by half for (32768, 29492).
     - medium
     - The bound charges ceil(N_v/LANES) for the node the step enters, as the decoder specification states.
     - The bound examples of ``test-model`` on small hand-worked trees, and the ratio in ``perf_decode``.
   * - DR-12
     - The scatter-list walker prefetches the entry after the last one, whose address is unmapped, and fails a valid job.
     - low
     - The walker never reads past an entry with the last flag.
     - ``sg_last_at_region_end`` (``test-dma``) and ``scatter_last_entry`` (``test-top``).
   * - DR-13
     - Two successive combining jobs on one buffer: the first has issued none of its write-backs yet, so a count of outstanding bursts is zero and the second reads the old sums.
     - high
     - Combining reads wait for every earlier combining job's last write response or its end without a write-back, counted per transfer, not per burst.
     - ``comb_order`` (``test-dma``) for the hold while a write-back transfer is requested and not done, and ``comb_back_to_back_dr13`` (``test-data``) for two jobs on one buffer with the LLR reads of the first held, so that its write-back has not begun.
   * - DR-14
     - An adaptive job fails its CRC after the next job has started in the core, and the retry has neither a core nor a place to save the other job's state.
     - high
     - While a job can still retry, the next job is kept out of the core until its CRC passes or its retry ends.
     - ``adaptive_dr14`` (``test-data``): job n fails its first CRC while job n + 1 has loaded, both exact in completion order; the adaptive back-to-back jobs of ``test-core``, which check that the next job waited for the decision.
   * - DR-15
     - Job n (N = 1,024, E = 1,023) ends in a length-2 leaf on its right spine, and job n + 1 (N = 32) writes its first leaf while selection of job n still reads the low stages.
     - high
     - Every partial-sum write of job n + 1, registers included, waits for the selector's release of job n.
     - ``select_interlock`` (``test-data``), and the back-to-back jobs of ``test-core`` with the release held back.
   * - DR-16
     - A compile in progress when PROFILE_FLUSH is written sets its tag afterwards, so a later job with the same ID and a new mask hits the old profile.
     - high
     - A flush marks a compile in progress as private to its job, and its tag never becomes valid.
     - The flush-during-compile tests of ``test-prof`` and the ``prof_cache`` proof of ``make formal``.
   * - DR-17
     - An abort bit names no job, so a write that races the engine's progress can end the next job instead of the intended one.
     - medium
     - The abort register carries the job's ring index. Only that job is ended, and not once its write-back has begun.
     - ``abort_race_writeback``, ``abort_queued_job``, ``abort_unknown_index`` and ``abort_in_load`` (``test-top``), the abort sweep of ``test-enc``, and the ``queue_track`` proof of ``make formal``.
   * - DR-18
     - Two sibling leaves of 128 under a 256 left child: the g step needs L[i] XOR R[i] from one stage bank in one cycle.
     - medium
     - Each stage keeps the left-child beta and the right-leaf beta apart, readable in the same cycle.
     - ``sibling_leaves`` (``test-data``) with sibling leaves of 128, 256 and 512 under a left child, and the random-mask jobs of ``test-core``.
   * - DR-19
     - L = 2, a REP leaf of length 8 as a right child with metrics 0 and 60: both survivors come from path 0, and path 1's copied row points at slot 0, whose stored leaf holds path 0's decision, so a forked path reads its origin's bits.
     - high
     - The leaf stores each path's hard decisions in its own slot before the list step. Each survivor carries a decision record (REP or leaf-IF bit, flipped positions, parity flip) that is applied on every read of that leaf through its pointer, and the g step that consumes the leaf stores the corrected partial sum in the path's own slot.
     - ``list_right_child_forks`` (``test-data``) with REP, rate-1 and SPC right children of 2 to N/2 at L = 2, 4 and 8; the right-child leaf jobs of ``test-core``; the record and row checks of ``test-list``; the pointer-table shadow in the model's ``decode_list`` (``test-model``).
   * - DR-20
     - Job n (N = 2,048, L = 4) is in selection when job n + 1 (N = 1,024, L = 8) starts, so job n's logical stage 10 would be read from the bank that L = 8 maps it to, and the selector would see job n + 1's settings.
     - high
     - The codeword port latches N, L, the left-beta pointer rows, the tail pointer, the decision records, the flip positions and the rank order when the decode ends. The selector keeps its own CRC engine and job fields.
     - ``list_back_to_back`` (``test-data``): 20 queued jobs switching L, N, CRC polynomial and profile with saturated input; the back-to-back list jobs of ``test-core``, which fail unless a list job was held by the interlock.
   * - DR-21
     - Job n at L = 8 is aborted one cycle into a candidate step, and job n + 1 initializes its metrics while job n's step retires into the same tables.
     - medium
     - After an abort the core issues no step, the list manager finishes the step in progress and skips the rest, and the sequencer's drain waits for every beat, node result and list phase before the next job starts.
     - The abort at every cycle of an L = 8 job in ``test-core``, each followed by a waiting job whose result and cycles must match the model; ``list_abort_sweep`` (``test-data``); the abort cases of ``test-list``.
   * - DR-22
     - N = 4,096 with an SPC, REP or rate-1 root at L = 8 was thought to need physical stage bank 15.
     - none
     - None needed. A leaf at stage s is held as the two halves of stage s − 1, so the root leaf is logical stage 11 in physical bank 14.
     - ``list_leaf_roots`` (``test-data``) and the rate-1, REP and SPC root jobs at N = 4,096 and L = 8 of ``test-core``.
   * - DR-23
     - Combining job J reads and writes back its sums with OKAY, then its result write gets SLVERR. Job J' fails on its LLR read and leaves the buffer untouched. Both records read DMA_ERROR with COMB_UNDEFINED clear, so software cannot tell whether to resubmit. A COMB_SG write-back whose second entry read fails leaves a partly written buffer with COMB_UNDEFINED clear.
     - high
     - The record carries COMB_WRITTEN when every write and list entry read of the write-back returned OKAY, and COMB_UNDEFINED when the write-back started and did not complete OK. A later failure keeps COMB_WRITTEN, and the two flags are never set together.
     - ``review_dr23_result_write_error``, ``review_dr23_input_read_error``, ``review_dr23_writeback_list_error``, ``review_dr23_writeback_write_error`` and ``review_dr23_abort_sweep`` (``test-data``), each comparing FLAGS and the buffer with the model, and ``comb_record_flags`` (``test-data``).
   * - DR-24
     - Encode jobs A, B and C at N = 32,768 back to back. B has entered 300 of its 512 words when its payload read fails, ENC_ABORT names it or its mask count differs from K. The pass pipeline waits for B's missing words, so A's tail never leaves and every later encode job hangs. If B's partial frame is instead dropped, its mask words stay behind and C is zeroed with B's mask.
     - high
     - A frame whose input ends early is completed with filler words at one word a cycle, its mask words are drained, and nothing of it is written.
     - ``review_dr24_early_end`` (``test-data``): the three causes at N = 32,768 and N = 1,024, A and C against the model and the galois reference, B's status and its output buffer unchanged with no write burst into it. The early-end tests of ``test-enc`` add the mask read error at N_MAX, 256, 32 and mixed lengths, with cancelled reads held for 3,000 cycles so that a halted pass pipeline shows.
   * - DR-25
     - CPL_PROD = 10 with records 10 to 13 in flight. Software clears CPL_EN, and the responses are OKAY, SLVERR, OKAY, OKAY. One rule gave CPL_PROD = 11, another counted every OKAY after CPL_EN was cleared and gave 13, with the record at 11 stale and 12 and 13 written twice later.
     - high
     - Once a record write fails, no later response in flight counts, whether CPL_EN is set or not.
     - ``review_dr25_cpl_en_cleared`` and ``review_dr25_cpl_en_set`` (``test-top``): responses let through one at a time, CPL_PROD, the causes and CPL_HALT after each against the model, then records 11 to 13 written again at indices 11 to 13 and CPL_PROD at 14.
   * - DR-26
     - STOP is set during a read of decode indices 8 to 11, and the first beat of index 8 returns SLVERR. Until the re-read of index 8 is issued nothing is in flight, so IDLE is set, and software may reset the block alone while the re-read's AR is out.
     - medium
     - IDLE also requires the descriptor reader to be idle with no re-read owed.
     - ``review_dr26_stop_reread_idle`` (``test-top``): STATUS read back to back, the address channel slowed after the failure to widen the window, IDLE clear until job 8's record response, no read issued after IDLE was seen set. ``test_stop_reread_idle`` (``test-queue``) samples IDLE in every cycle of the same case at the queue's ports.
   * - DR-27
     - Ring of 4, DEC_CONS = 4, DEC_PROD = 8, one read of indices 4 to 7. Index 6's first beat fails while index 5's beats are still buffered in the DMA, so only index 4 is accepted. If DEC_CONS counted arrival at the port, software would reuse slot 1 for index 9 and the re-read of 5 would run descriptor 9 twice and descriptor 5 never.
     - high
     - DEC_CONS advances only as each descriptor is accepted into the prefetch queue.
     - ``review_dr27_slot_reuse`` (``test-top``): software polls DEC_CONS back to back and fills each freed slot at once, 16 jobs with distinct tags each run once at their own index, and no DEC_CONS read before the re-read has ended passes the re-read index. The failing beat is placed by timing, so whether index 5's beats were still buffered is inferred from the re-read of index 5.
   * - DR-28
     - One walker serving every client could make a client that waits for buffer space, write backpressure or its own entry hold back another client's walk, a possible deadlock between an encode frame's payload list and the output list of the frame before it.
     - high
     - Every client has its own walker, and the entry reads of all walkers share read ID 7.
     - ``review_independent_walkers`` (``test-data``): encode frames with payload and output lists beside combining jobs with input, combining and result lists, pieces of 16 to 64 bytes, read latency of 20 to 80 cycles and a slow write channel, every output and sum exact with no hang. ``review_walkers_writes_held`` (``test-data``) refuses every write beat for 6,000 cycles and requires the next encode frame's payload list and a combining job's whole input list to be walked meanwhile.
   * - DR-29
     - COALESCE_COUNT larger than the completion ring with the timeout at zero. The ring fills and stalls both engines before the count is reached, so the CPL cause never fires and software that waits for the interrupt hangs.
     - high
     - The CPL cause is also set when at least one record is not yet signalled and the completion ring is full.
     - ``review_coalesce_full_ring`` (``test-top``): COALESCE_COUNT of 64 on a ring of 8, three interrupts each with the eighth record.
   * - DR-30
     - A (2048, 1723) L = 4 descriptor of the previous release, with zero reserved fields. If Chase were off at T = 0 only with P = 1, P = 0 would make every such job INVALID, and fields placed in the ignored bytes 0x0D or 0x38 would switch on from the junk that software may leave there.
     - high
     - T in FLAGS bits 9:7 and P − 1 in bits 15:10, which software already writes as zero. All zeros is off, and the Chase fields are checked only when T is above zero. A capability bit and VERSION 1.1 show the feature.
     - Every earlier test runs unchanged (``make test``). ``chase_validation`` (``test-data``): each Chase limit (T = 7, C = 0, P above 2^T, T above E, the fields in an encode descriptor) completes INVALID, CHASE_P with T = 0 is ignored, and junk in bytes 0x0D and 0x38 with Chase off changes nothing.
   * - DR-31
     - A combining job at N = 1,024, L = 4, T = 4, P = 16 whose write-back has finished before the regular CRC fails. An abort during pattern 5 would give ABORTED, which says the buffer is untouched, so software resubmits and the transmission is added twice.
     - high
     - Abort follows the rule of every combining job: none after the load has ended, patterns included. A job without combining ends ABORTED once its in-flight steps have retired, and writes nothing.
     - ``chase_abort_each_pattern`` (``test-data``): an abort at each pattern of a combining Chase job and of a plain Chase job, the record, the combining buffer and the output against the model.
   * - DR-32
     - L = 8, P = 64, C = 11: up to 520 paths are checked after the regular attempt, so about 22 % of the frames that no pattern corrects return CRC_OK with a wrong payload, against 0.4 % without Chase.
     - medium
     - The interface specification states the false-pass rate against C, L and P, and firmware chooses. make accuracy counts a wrong payload with CRC_OK set as a frame error and reports its rate.
     - ``chase_wrong_path_passes`` (``test-data``): a pattern passes on a wrong path, bit-exact to the model. The Chase rows of ``make accuracy`` report the rate of wrong payloads with CRC_OK set.
   * - DR-33
     - A combining job at N = 32,768 whose regular attempt fails. A two-pass search of the channel buffer for the least reliable positions takes about 1,056 cycles, competes with the job's own write-back for the buffer's read port, and is a loop that searches a RAM.
     - medium
     - The front end ranks the T least reliable transmitted positions while it loads the buffer, one set per buffer, with no search, no port contention and nothing to abort.
     - ``test-rank``: the ranking stage against an independent reference on random, all-equal, saturated, shortened, punctured and combined frames. ``chase_ranking`` (``test-data``): pattern attempts on such frames against the model. The ranking proof of ``make formal`` at N = 32.
   * - DR-34
     - Job n (N = 2,048, L = 4) passes on pattern 2 and re-reads rank 1 for about 40 cycles while job n + 1 (N = 1,024) starts its root f step on the other buffer. An override that still held job n's positions and pattern would force job n + 1's LLRs at matching positions.
     - medium
     - The sequencer latches the buffer, the pattern enable and j at each attempt's first step and tags every channel read with them, and the override acts only on tagged reads of its own attempt, with an assertion that it never touches the other buffer.
     - ``chase_dr34_back_to_back`` (``test-data``): a Chase job followed by a job of another N that starts as early as the interlock allows, bit-exact to the model. The override proof of ``make formal``.
   * - DR-35
     - K = N − 1 at N = 1,024 and L = 32, so the root is an SPC node. Path 0 alone writes its hard decisions into its own slot, and 31 candidate steps make survivors 1 to 31 from origin 0. A copy of only the stages above the leaf would leave survivor k pointing at its own unwritten slot at the root, so the selector would read the previous job's bits. The same holds at the first fork of every list job, and at later forks for the leaf's own storage and its sibling's beta.
     - high
     - The copy at the end of each forking leaf moves each survivor's whole pointer row, every stage, from its composed origin.
     - ``list_l32_leaf_roots`` and ``list_l32_repspc_forks`` (``test-data``): SPC, REP and rate-1 roots at N = 1,024 and L = 32 and at N = 2,048 and L = 16, and REP-SPC nodes that fork in both halves, bit-exact to the model. The list manager's assertion that no row names a slot its attempt has not written, in every simulation. The row copy proof of ``make formal`` at N = 32.
   * - DR-36
     - A rate-1 root at N = 1,024 and L = 32 has 31 candidate steps. A record of flipped positions would hold 31 positions of 10 bits, and moving 32 such records through a 32-way choice each step costs about 310,000 two-input multiplexers. Every path's ranked list also stays live through the list phase (about 17 kbit at L = 32), so the sorter is not the only part that grows with L².
     - medium
     - A record is a mask over the candidate steps plus the slot whose ranked positions it refers to. The ranked-position table is listed in the path memory as state that grows with L².
     - ``test-list``: rate-1 and SPC leaves with 31 and 32 candidate steps at L = 32 against the testbench's reference. The cells of the list manager and the node decoders in ``make synth``.
   * - DR-37
     - N = 32, K = 1 with u0 the information bit, C = 0, L ≥ 2. The leaf at [0, 1] forks, and the trailing rate-0 leaf [16..31] reverses the metric order. The specification said that a trailing rate-0 metric update is not waited for, so a selector that latched the order at the end of decode would return the wrong path. The RTL already drained the list pipeline before it latched the order, so the fault was in the specification, and at 32 paths the order is a 32-entry ranking.
     - medium
     - A list decode ends after the last metric update lands, the selector reads the paths by (metric, path index), and the decoder specification states that the drain cycles are not decode cycles.
     - ``list_l32_trailing_rate0`` (``test-data``): the case at L = 2, 8 and 32, and ``list_l32_rate_matching``, a shortened (1024, 512) at L = 32, bit-exact to the model. Hand-worked order cases in ``test-model``.
   * - DR-38
     - Packed encode of 32 frames at N = E = 32,768 with IN_SG, whose payload list has a zero-length entry in frame 2. Frame 0 leaves the second pass about 15,000 cycles before the payload read ends, and 32 frames cannot be held on chip. An output request that waits for the read deadlocks the pipeline for F ≥ 3, and one opened at frame 0 leaves 122,880 bytes owed on an open write transfer after the SG_ERROR, so the job never completes.
     - high
     - The output is one transfer opened when frame 0 reaches rate matching. A later read or list error completes it with zero bytes, the job ends DMA_ERROR or SG_ERROR, and the output buffer is undefined. An abort after it opens has no effect.
     - Not run yet: the packed encode path is not built, and packed encode jobs complete UNSUPPORTED (``packed_validation`` and ``pack_en_jobs`` check that). The planned cover is the case as stated, errors in the first and last frame at N = 32, and an abort before and after the output opens.
   * - DR-39
     - Packed decode of 4 frames of (32, 16) whose last leaf is SPC(8). One node beat decides all four frames and makes four parity flips, but L = 1 keeps one flip record, so three frames leave with odd parity and differ from the same frames decoded alone. Noiseless frames never flip.
     - high
     - Every per-path record of L = 1 becomes one per slot. The SPC flip is written and applied per lane group and latched in the codeword view.
     - ``packed_spc_flips`` (``test-data``): noisy packed jobs at N = 32 to 128 ending in SPC leaves of 8, of 4 and of 4 inside a REP-SPC node, with the flip in some frames only, against the model frame by frame. The SPC last-leaf jobs of the ``packed`` and ``packed_pnr`` runs of ``test-core``, each with frames that flip and frames that do not. The per-slot SPC record checks of ``test-nodes`` (runs ``l1`` and ``l1_pnr``), and the record proof ``node_rec`` of ``make formal``, which proves that a record changes only in the slots of its beat.
   * - DR-40
     - Packed decode of 4 frames of (32, 31), an SPC root. The low word holds each frame's positions 0 to 15 in lanes 16k to 16k + 15 and the high word positions 16 to 31 in the same lanes, so a reduction over 32 adjacent lanes mixes frames 0 and 1. REP and SPC roots at N = 64 behave the same way.
     - medium
     - Frame k of a packed beat owns lanes k·N_v/2 to (k+1)·N_v/2 − 1 of both half words, and every node reduction runs over that pair of half segments (decoder specification, Packed jobs).
     - ``packed_leaf_roots`` (``test-data``, default and layout builds) and the leaf root jobs of the ``packed`` and ``packed_pnr`` runs of ``test-core``: REP, SPC and rate-1 roots packed at N = 32 and 64 with F = 2, 3 and 32 against the model. The packed beats of every G in ``test-nodes`` (runs ``l1`` and ``l1_pnr``), checked group by group. The record proof ``node_rec`` of ``make formal``, whose bounded task checks that each slot of a packed beat takes its own group's reduction.
   * - DR-41
     - Packed encode of 32 frames of (32, 16) with C = 6. The 10 payload bits of a frame are CRC pieces of 8 and 2 bits, so a CRC table rebuilt per piece costs 2 cycles a frame and leaves exactly 16.0 coded bits per cycle with no cycle for reseeds, fill or drain. The selector pays 2 to 4 cycles a frame the same way.
     - medium
     - The CRC engines build the tables of a full word and of the tail length (K − C) mod LANES once per job and reseed per frame without a rebuild.
     - The decode half is built. The selector's tables are covered by the packed decode tests of ``test-data``, whose CRC_PASS bits are checked frame by frame, and by ``perf_packed_decode`` (``make perf``), whose packed jobs of 32 frames at N = 32 must reach 160 frames per 1,000 cycles. The encode half is not built, so it is not run yet.
   * - DR-42
     - A driver written for release 1.2 leaves 0x03 in descriptor byte 0x0D, which that release ignores. A decode at N = 1,024 with a 63-byte result buffer would become a job of 4 frames that passes validation, reads 3,072 bytes past its input and writes 189 bytes past its result buffer.
     - medium
     - CTRL bit PACK_EN (reset 0) enables the FRAMES field. While it is clear the byte is ignored as before.
     - ``packed_frames_byte`` and ``packed_one_frame`` (``test-data``): junk of 0x03, 0x1F and 0xFF in byte 0x0D on every job kind with PACK_EN clear gives the result of a clean descriptor, and the same descriptors with PACK_EN set give the model's result. ``packed_frames_byte_enabled`` (``test-data``): byte 0x03 on a decode with a 63-byte result buffer and on other decode kinds, with an error response on any read past the job's input, gives one frame with PACK_EN clear and the model's four frames with it set. ``pack_en_regs`` (``test-top``) and the queue testbench's packed checks (``test-queue``).
