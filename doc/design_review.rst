Design review
=============

The architecture plan was reviewed against the requirements before design
work, and read a second time later. The reworked unified memory and the
vector unit were reviewed the same way before their RTL was taken in
(rows 18 to 26), and so was the engine-tiling plan before its RTL
(rows 27 to 37, the part of it that is built is named in the
architecture document's section "Engine tiling"). The registered unified-memory readies, the write buffers,
the vector-write order, the deeper fetch-ahead and the split counters were
reviewed after their RTL was written (rows 38 to 44). The re-pipelining of
the vector unit, the accumulation memory and the unified memory for the
clock, the sequencer's idle-start floor and the abort of the distribution
networks and fetch ports were reviewed before their RTL was taken in
(rows 45 to 51). The preload path and the mode changes of the engine
tiling (rows 52 to 54), the back-to-back vector commands with the
one-digit divider stages (row 55), the DMA bursts across contiguous rows
(row 59) and the registered write permission of the unified memory's
vector port with the write banks stored in its buffers were reviewed
before their RTL. The wait of abort done for the engines and the
registered quiet flags (architecture document, section "Errors and abort")
were reviewed after their RTL was written (rows 60 to 68), against the
requirements, the specification's abort paragraphs and that section. The
first version of the write permission showed no fault in review, but its
unit test found one (row 56), and rows 57 and 58 come from the review of its
revision. The passes that take a beat through 8 or 16 vector lanes were
reviewed before their RTL (rows 69 to 74), and so was the order in which the
vector unit starts the commands it holds (rows 75 to 81). The condition on
shorter programs in row 75 comes from the unit test of the first RTL of that
order, and rows 78 to 81 from a second review of the revised rule. Row 82
comes from random batches of the unit test, and the grid rule that mends it
was reviewed in its first form, which followed only the last beat to enter,
before its RTL (rows 83 to 87). Row 88 comes from a search over such
batches. The first form of its mend, which still took the oldest command
first where its operation kept a lane unit busy, was reviewed before its RTL
was taken in (rows 89 to 95), row 96 from a reading of the revised RTL,
rows 97 to 103 from a review of the revised rule before its RTL was taken
in, and row 104 from a search over mixed batches. Each row below is a fault that was shown with a concrete
case, the fix now in the specification (for rows 27 to 37, in the plan of
the architecture document's section "Engine tiling"), and
the test or run that covers it. Tests that are not written yet are marked
as planned. A target that a covering test misses is
listed in the known issues of the README.

.. list-table::
   :header-rows: 1
   :widths: 3 30 7 35 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - A contraction leaves a core in hold entries, an in-place update rewrites it, and the next contraction naming the same blocks skips the fetch and uses stale data.
     - high
     - Hold entries are emptied when a ``CONTRACT`` starts and on abort. A command whose write regions overlap its read regions is illegal.
     - ``top_ordering`` (contraction, reload of its operand, the same contraction again), ``top_vector_order`` (contraction, in-place SGD of its operand, the same contraction again)
   * - 2
     - Drain of a 24-wide BF16 output with a 3-word pitch writes the padding word over the next row, and a reduced vector drained as a full block zeroes the words after it.
     - high
     - The writeback port has a per-word enable from the output lanes, and a word with no present lane is never written. Updates carry a lane offset in whole banks.
     - ``top_contract_os``, ``top_contract_reduce`` (outputs with N = 6, 12 and 24 and reduced vectors, guard words checked)
   * - 3
     - Streaming FP32 gradients out needs 32 B a cycle, but 8 write bursts of 16 beats cover 15.4 B a cycle at 250 cycles, and loads and stores shared one port.
     - medium
     - Separate 2-word DMA read and write ports on the unified memory, write bursts of up to 32 beats, 8 KiB in flight.
     - ``dma_bandwidth_sim`` (29.6 B a cycle read and 31.9 B a cycle written at 250-cycle latency)
   * - 4
     - A reset of the block alone, with reads outstanding, restarts ID allocation while old bursts still return.
     - high
     - ``i_rst_n`` is ARESETn and PRESETn, and the memory drops its in-flight transactions with it.
     - ``dma_reset_sim``, ``top_reset_load``
   * - 5
     - A store waits at the head behind its producer while a later command is flagged illegal, and a decoder that stops issue at once never runs the store.
     - medium
     - The illegal mark travels in index order and issue stops only when the illegal command reaches the head. Status reports the failing and the first unissued index.
     - ``cmd_illegal_sim``, ``top_illegal_after_store``
   * - 6
     - A ``PREC`` write by APB races commands already in the ring, so earlier commands fault or not depending on DRAM latency.
     - medium
     - ``CONFIG`` loads the precision fields in index order, and an APB write to ``PREC`` is refused unless the sequencer is idle.
     - ``csr_sim``, ``top_ordering``, ``top_prec_busy``
   * - 7
     - The plain fold of the address bits puts a 16-row block at stride 33 into one bank and collides at strides 31 and 48.
     - high
     - The XOR matrix is chosen by evaluating strides 1 to 64, every block shape and every base, and is recorded in the architecture document. Fetch ports keep blocks in flight.
     - ``umem_sim``, ``umem_offset_sim`` and ``top_perf_stride``, which miss the 3% figure at some strides (see the known issues)
   * - 8
     - With slot-locked issue, one late operand holds the three other slots and costs four cycles.
     - medium
     - Issue is in loop order, but a late operand costs only the cycles it is late, because two steps of one slot are always four steps apart and the PE forwards its adder output. See rows 13 and 14 for why independent slot queues were dropped.
     - ``cmd_steps_late_1_sim`` to ``cmd_steps_late_3_sim``, ``top_perf_dense``
   * - 9
     - The bank-conflict counter missed a port's own collisions, MAC-busy counted padded steps, and DMA losses counted as conflicts.
     - medium
     - Counters count issue-stage wait cycles by cause, the port's own collisions included.
     - ``top_perf_stride``, ``top_perf_stream`` read the counters. Exact expected counts for known patterns are not checked yet.
   * - 10
     - Read IDs held from AR to the last beat give under the 32 B a cycle a rank-32 stream needs.
     - medium
     - A read ID is reissued on its last beat, and streamed operands stay within 27 B a cycle.
     - ``dma_bandwidth_sim`` (29.6 B a cycle read and 31.9 B a cycle written at 250-cycle latency)
   * - 11
     - The plan did not say whether cores are 3-way or 4-way, and 4-way cores make the first intermediate 3 MiB.
     - medium
     - The reference layer uses 3-way cores of at most 32 x 12 x 32, intermediates in the unified memory.
     - ``top_ttlayer_small``, ``top_ttlayer_r32``
   * - 12
     - Bursts B1 to B15 return before B0, IDs 1 to 15 are reissued, and B16 arrives while every landing slot is full and slot 0 waits for B0. RREADY low then deadlocks the R channel.
     - high
     - An AR is issued only after landing space for its whole burst is reserved, and the landing buffer has 32 slots of 16 beats, so 16 reads stay in flight while returned bursts wait for the realigner.
     - ``dma_hold_sim`` (every 17th burst held back 1,500 cycles, all 32 slots full, no deadlock), ``top_smoke_dma_oldest_last``
   * - 13
     - A slot that runs ahead replaces a held block that a delayed slot still needs, so the delayed slot multiplies by the next k's data.
     - high
     - Steps issue in loop order, and a block is installed into its hold entry at the issue of the step that needs it, from an in-order staging queue, so no earlier step can lose it.
     - ``cmd_steps_late_1_sim`` (late blocks, step order checked), ``dnet_sim`` (random install and invalidate sequences)
   * - 14
     - With independent slot queues a late operand lets later slots update an accumulation row first, so partial sums are overwritten or added in another order.
     - high
     - Steps issue in loop order, so updates of one accumulation row reach the memory in step order, OS drains included, and results never depend on memory timing.
     - ``cmd_dense_ws_sim`` (row gap checked), ``top_contract_ws``, ``top_contract_is``
   * - 15
     - INT8 quantization of an all-zero group gives 127 / 0 = Inf and NaN codes, and an ``amax`` below about 3.7e-37 saturates every code.
     - medium
     - ``amax = 0`` gives zero codes and scale, and otherwise the group is scaled by an exact power of two before the reciprocal.
     - ``top_vector_quant`` (all-zero, tiny, NaN and infinite groups), ``vpu_sim``
   * - 16
     - Software cannot tell the second lap's barrier at slot 63 from the first, because the barrier register held the ring slot.
     - high
     - Every reported index is a free-running 32-bit command count, and ``RING_HEAD`` and ``RING_TAIL`` count the same way.
     - ``cmd_barrier_sim``, ``top_barrier_laps``
   * - 17
     - AdamW reads four tensors and writes three, but a command declares two read and two write regions, and an in-place update was illegal.
     - medium
     - ``VECTOR`` regions are derived from its operands, up to four read and three write, and an elementwise output may use exactly the addresses of one input.
     - ``cmd_vector_sim`` (regions of every operation), ``top_vector_optim`` (AdamW in place in one command)
   * - 18
     - An FP32 COPY of 64 x 1,024 elements alternates 8-word reads and writes on the vector port. A write waited for an empty dispatch register and for every queued vector read in its banks, and four tags with a six-cycle read latency allowed four accesses in six cycles, so a beat took 3 to 4 cycles against its 2 accesses.
     - high
     - The vector and DMA read ports have 8 tags, a write is presented while the dispatch register finishes, and a write word waits only for a queued vector read of the same bank row.
     - ``umem_sim`` (alternating reads and writes at 1.0 access a cycle, in-place read before write), ``top_perf_vector_adamw``, ``top_perf_vector_quant``
   * - 19
     - A DMA read that loses its bank to three other requesters returns its data after cycle 8, while the interface table said the data came ``UMEM_READ_LATENCY`` cycles after the request.
     - medium
     - The specification gives the DMA read interface in-order data with a valid, which the DMA engine already uses.
     - ``top_dma_roundtrip``, ``top_perf_stream`` (DMA reads under fetch and writeback traffic)
   * - 20
     - Abort arrives with three vector reads accepted. If the memory dropped them, the vector unit would wait for their data forever and ABORT_DONE would never be set.
     - medium
     - The specification requires the memory to serve every accepted read and to pulse done for every accepted write under abort, with the write's data dropped at the bank. The vector unit presents nothing new after abort.
     - ``vpu_sim`` (abort in mid-command), ``top_vector_abort``
   * - 21
     - Fetch A reuses overlapping words of the previous block. After an abort the restart block 0x104 was compared with the last accepted block 0x100 and took shifted words from an output register that held other data.
     - medium
     - Reuse is cleared on reset and abort, is off while abort is high, and is taken only from a previous block whose shared words were all enabled.
     - ``umem_sim`` (abort between reusing fetches, then a restart that would reuse)
   * - 22
     - DIV of 0 by 0 stored to an INT8 output writes code 0 and never reports the NaN result.
     - medium
     - A NaN result counts wherever it is stored, INT8 included, except in ``QUANT`` codes, whose group scale carries the NaN. The report is made at retirement.
     - ``vpu_sim``, ``top_vector_nan``
   * - 23
     - Under the age rule a fetch head waits behind the other fetch port's older words, and with both fetch ports tied, writeback and both DMA ports present, a vector word is granted in the sixth cycle, so the five-cycle grant assertion fires falsely.
     - low
     - The bound is six cycles per requester, and a fetch head held back by the age rule is exempt, because the oldest-request bound covers it.
     - ``umem_sim``, ``umem4_sim``
   * - 24
     - An in-place SGD on columns 0 to 127 of a 256-column buffer with its gradient in columns 128 to 255 is refused with code 4, because the operands' extents overlap although no word is shared.
     - low
     - None. The specification judges overlap on extents, which keeps the decode check to two compares an operand pair, and host software places such operands in separate tensors.
     - ``top_vector_illegal``, ``cmd_vector_1_sim``
   * - 25
     - The plan's estimate of well under 500,000 cells for the unified memory did not hold when the multiplexers were counted (about 520,000 two-input equivalents).
     - low
     - The unit is measured instead of estimated. It is listed in the README with its cell count.
     - ``make synth``
   * - 26
     - The architecture named the vector unit's quiet output ``o_quiet`` where the interface table named it ``o_idle``.
     - low
     - One name, ``o_idle``, in both documents and the RTL.
     - ``make lint`` (top level)
   * - 27
     - K split over four slots in runs of ``ceil(k-steps / 4)``: M = 12, K = 5, N = 8 on a 4 x 8 x 1 grid is one output block, and slot 3, the ``acc_last`` part, gets k 6 and 7, both absent. Its update has no present lane, so ``W`` is never drained. The planning model planned such steps wherever a split command had 5, 6 or 9 k-steps.
     - high
     - Part ``q`` of ``P`` takes k-steps ``q``, ``q + P``, ``q + 2P`` and so on, and K is split only when a command has at least ``P`` k-steps, so every part holds a present k. An empty part is outside the rules for host software, because the decoder cannot see which k are present.
     - ``python3 dv/model/fnp_tiling.py --check`` (every plan over r0, r1 and r2 of 1 to 32 and r3 of 1 and 2, no part without a k-step), ``top_tiling_os_grid`` (M = 12, N = 8 and K = 5, 6 and 9 split over four slots on 4 x 8 x 1, output checked against the model and against float64)
   * - 28
     - WS: c1 computes on slots 0 and 1 for 64 steps, c2 preloads slots 2 and 3, c3 computes on them, c4 preloads slots 0 and 1. c1 waits 20 cycles for a late A block at step 40 with no step in flight, c4's preload of slot 0 issues, and steps 40 to 63 of c1 use the next set's B.
     - high
     - A preload step of slot ``s`` issues only after every earlier compute command that reads ``s`` has issued its last step. The decoder derives the slots each compute command reads and keeps, per slot, the index of the last one.
     - ``cmd_preload_order_sim`` (pairs on slots 0 and 1 and slots 2 and 3 in turn with blocks up to 60 cycles late, every preload step checked after the last step of each earlier compute command that reads its slot), ``cmd_steps_1_sim`` to ``_3`` and ``cmd_steps_late_1_sim`` to ``_3`` (the same check on 40 random commands with preloads), ``cmd_b2b_ws_sim``, ``cmd_b2b_is_sim``, ``top_preload_order`` and ``top_preload_inflight`` (results against the model)
   * - 29
     - An OS ``CONTRACT`` that holds each B block over four slots, then a WS preload: the preload issues in the cycle of an OS step and both drive the B network, the preload empties B hold entries that the OS expander counts on, and the next OS step pops the preload's block from the staging queue. IS compute with a WS preload and WS compute with an IS preload meet the same way.
     - high
     - On each distribution network the block requests, staging entries, hold-entry invalidates and steps follow command index order. A preload overlaps only compute commands of its own mode, which use the other network, and otherwise waits in its expander and at issue for every earlier command on its network.
     - Assertions ``a_one_path_a`` and ``a_one_path_b`` in ``fnp_cmd`` (requests, blocks and steps of one network never on both paths) and ``a_networks_apart`` in ``fnp_cmd_dispatch``, on in every unit and top-level test; ``cmd_steps_1_sim`` to ``_3`` (random OS, WS and IS compute and preloads, every block fetch of each network checked in index order); ``cmd_steps_mode_sim``, ``top_preload_mix`` and ``top_preload_layout_switch`` (results against the model)
   * - 30
     - Every step fetching a new A and B block with the step and staging queues 32 deep: transposed strides 2, 17, 31 and 33 stall 3.9% to 4.2% against 0 at plain stride 2, and transposed stride 44 9.0%. The first-block rule evens out only the start of a command.
     - medium
     - The plan states that the requirement of equal cycles for transposed and plain fetches stays open for contractions that need a new transposed block each step. The planning model has a stall term scaled by each step's fetch rate, which takes ranks 32 from 94.5% to 93.5% at 9.0%.
     - ``make test-top_perf_stride`` and ``make perf-sweep-stress`` (measured, misses in the known issues), ``python3 dv/model/fnp_tiling.py --conflict-stall 9``
   * - 31
     - F1 at ranks 32 reads a new 16-word A block per slot every two steps and a 16-word band block of B every four steps for 4 used words, 12 words a cycle against the stated 6. B4's 2-row band block of B at a stride of one word is needed every step, port B's whole rate, and B4 fetches 24 words a cycle against the stated 5.
     - medium
     - The planning model counts the fetched blocks of each port from the loop order and the hold entries, 16 words each, takes the block rows with the fewest blocks where cycles tie, and holds a command to one block a cycle a port. At ranks 32 the plan fetches at most 10 words a cycle (B4) and half a block a cycle on one port, and no bank stall is stated as an assumption.
     - ``python3 dv/model/fnp_tiling.py --routes`` (words and blocks a cycle of every step), ``top_perf_ttlayer`` on the tiled RTL (92.8% combined, the per-step figures in the document "Reference TT layer")
   * - 32
     - A WS ``CONTRACT`` with PAIR whose loop gives 3 updates: update 3 is held and added to the next command's first update, and nothing defines the partner, the row and flags of the sum, or what abort does with a held half.
     - medium
     - A pair is the two indices of loop level 0, which must have a trip count of 2, no PE_REDUCE or ACC_REDUCE, no output-lanes tail and zero row, lane-offset and drain increments. The sum, earlier plus later, takes the later update's row, flags and drain address. Any other use is illegal, other updates pass the held half unchanged, and abort drops it.
     - ``top_tiling_pair`` (WS and IS with PAIR at g = 1 to 7 and p = 0, 2 and 7 - g, with ACCUMULATE and segments, results against the model), ``top_tiling_illegal`` (one illegal CONTRACT for each PAIR rule, and PAIR in OS, which is illegal because an OS step ends four updates), ``rnet16_sim`` and ``rnet128_sim`` (zero to three unpaired updates between the halves, abort with a held half), ``rnet_lanes`` proof extended to PAIR; an OS drain between the halves at the top level is not directed
   * - 33
     - An OS step at cycle t and a WS step at t + 1 are both in PE (0, j)'s four-stage MAC. The OS result must return to the slot accumulator and the WS result go to PE row 1 with an addend of 0, but the engine's mode is one register.
     - medium
     - A WS or IS step follows an OS step after ``MAC_LATENCY - 1`` (3) idle cycles, so every operation in an engine's MAC runs in one mode. The planning model counts the gap.
     - Built without the gap: the engine has no mode register, and every MAC operation takes its mode and slot from its own step in the step history, so WS or IS follows OS at once. ``cmd_steps_mode_sim`` and ``cmd_steps_mode_vlt`` (OS, WS, IS and OS back to back with 0, 12 and 12 idle cycles, a real engine on the control stream) with assertion ``a_pe_once`` in ``fnp_ce`` (no PE takes two operations in a cycle); the ``ce_sim`` case at the smallest gap is not written
   * - 34
     - IS with ``Er = Ec = 2`` and ``ec`` always lowest gives reduced lanes ``(i, ec, er)``, so the first 8-lane segment mixes rows 0 to 3 of column 0 with rows 0 to 3 of column 1.
     - low
     - OS and WS place ``ec`` below ``er``, IS places ``er`` below ``ec``, so an IS drained row is ``Ec`` segments of ``4 Er`` values. The model's route search keeps this order.
     - planned ``top_contract_is`` case with ``Er = Ec = 2`` and two segments, results against the model
   * - 35
     - At ranks 4, 32, 32, 1 the planning model planned B3 as 4 x 1 x 8, four segments of 4 BF16 lanes (half a word each), and B1 at ranks 4, 4, 4, 1 likewise, because it only tested N > 4 Ec.
     - low
     - The model applies the segment rule whole: a segment is whole words when a row has more than one, and when the drained dimension is wider than one segment.
     - ``python3 dv/model/fnp_tiling.py --check``
   * - 36
     - OS with ``G = 2`` and a drain pitch of 0 puts the four segments of one row on the same words in one writeback request, and no outcome is given.
     - low
     - With ``G`` above 0, overlapping segments are illegal: the segment spacing (``4 * pitch`` in OS, pitch in WS and IS) must be at least the words of the output lanes, and no segment may wrap past 2^16 words onto another.
     - ``top_tiling_illegal`` (segments that overlap, segments that wrap onto each other, segments not whole BF16 or FP32 words), ``cmd_fields_sim`` (pitch 0 and a spacing one word short against their legal neighbours), ``python3 dv/model/fnp_tiling.py --check``
   * - 37
     - The output-lanes limit and the lane-offset check used the group of w3 alone, the new rules used the constant 7, the cost table added to 285,000 cells and not 275,000, the writeback RAM is 64 x (4,096 + 512) bits = 288 Kbit and not 256, and B4's writeback counted 16 drained rows where only the last K part's 4 drain.
     - low
     - Output lanes up to ``LANES >> (g + G)``, the lane offset checked against the last lane of the last segment, log2 ``LANES`` in every route and reduction rule, the cost table recomputed (about 290,000 cells, 288 Kbit), and the model counts only the drained rows of the last part.
     - ``top_tiling_illegal`` (output lanes above the segment, the last segment past the row, p + g above 7, both reduction fields set), ``cmd_fields_sim`` and ``cmd_fields_small_sim`` (each rule at its limit against its legal neighbour, 128 and 16 lanes), ``python3 dv/model/fnp_tiling.py --check``
   * - 38
     - A counter's low half wraps, the carry reaches the high half two cycles later, and a LO read in between copies the old high half, so software reads 2^32 too little. A clear in that cycle could leave the carry behind.
     - medium
     - The shadow takes the high half plus the pending carry, so the pair is the value of the same cycle, and a clear also clears the carry register. The RTL was built this way; the review read only the documents.
     - ``csr_sim`` (the atomic read started in four cycles around a wrap, one of them with the carry pending)
   * - 39
     - A vector write enters the buffer behind eight outstanding reads, waits for a tag and then for each read that becomes the oldest, so the stated bound from reaching the buffer does not hold for it.
     - medium
     - Bounds restated: writeback and DMA writes are accepted within ``6 * WORDS + 8`` cycles of reaching the head of their buffer, and a vector write falls under the oldest-request bound from the cycle it becomes the vector port's oldest request, when it goes ahead of every read head.
     - ``umem_sim``, ``umem4_sim`` (``a_request_bound`` of the write ports and ``a_head_bound`` of the read ports, the vector port included), ``top_perf_vector_adamw``
   * - 40
     - With writes going first at the vector port's place in a bank, a vector read head that is not the oldest can wait behind a run of write words longer than six cycles, which the text's candidate bound promised.
     - medium
     - The six-cycle bound is stated for a port's place at a bank, which is what the RTL asserts, and exempts vector read heads that are not the oldest request. The oldest-request bound covers them.
     - ``umem_sim``, ``umem4_sim`` (``a_head_wait_bound`` per port, ``a_head_bound``)
   * - 41
     - The scoreboard compares a new entry in the cycle after its allocation. Read literally, the head could issue before the compare is registered, and a retirement in the compare cycle could set a dependency that is never cleared.
     - medium
     - An entry cannot issue while its compare is pending, the compare takes only the entries live and not retiring in the allocation cycle, and a retirement in the compare cycle is masked out. The RTL was built this way, and the text now says so.
     - ``a_retire_issued`` and the scoreboard assertions in every ``cmd`` test, ``cmd_compare_retire_sim`` and ``_vlt`` (a retirement in the compare cycle, reading scoreboard signals inside the unit)
   * - 42
     - An abort with command fetches in flight: the DMA engine discards their beats, and a count of commands in flight that only a clear turns stale would drop the first commands after the restart or keep the sequencer from going idle.
     - medium
     - An abort zeroes the count of commands in flight, and the first cycle after the abort zeroes the count of stale commands. The RTL was built this way, and the text now says so.
     - ``top_abort_traffic`` (abort and restart with the commands already fetched), ``cmd_abort_fetch_sim`` and ``_vlt`` (abort with command fetches in flight, then a restart)
   * - 43
     - The unified memory misses the clock by 394 ps with an ideal clock, from a fetch queue head through the lane choice and bank arbitration into the access register, while the text called the unit timed.
     - medium
     - Each queue keeps its head entry and free space in registers, each head's age is a register formed before the grant from the three possible next heads, and the count of older heads is a saturating AND-OR tree. The unit alone now misses by 24 ps on the path report (from the vector port's dispatch register into a fetch queue head) and meets the layout estimate by 5 ps. The miss is listed in the README.
     - ``make synth SYNTH_TOPS=fnp_umem``, ``make synth``
   * - 44
     - A clear arrives between the two beats of one command. Counted in beats, the first beat would stay in the buffer and pair with a refetched command.
     - low
     - The count is in whole commands: a command whose second beat is still on its way is counted as stale and dropped as a whole. The text now says so.
     - ``cmd_stop_clear_sim``, ``cmd_stop_clear_vlt`` (stop, clear and re-enable with bursts in flight), ``cmd_clear_beat_sim`` and ``_vlt`` (a clear between the two beats of one command)
   * - 45
     - A transposed first block that loses one bank cycle starts its first step at request + 10 against + 9 for a plain one. The documented idle-start floor of ``UMEM_READ_LATENCY + 3`` was not built and would hide nothing, since a plain block already starts at + 9.
     - medium
     - The issue stage holds the first step of a command on idle engines until ``UMEM_READ_LATENCY + 4`` cycles after its first block request, counted from the step hand-off. A transposed first block whose worst bank holds n words starts n - 2 cycles after a plain one, and the architecture document says so.
     - ``cmd_idle_start_sim``, ``cmd_idle_start_vlt`` (first blocks staged 4, 7, 8 and 10 cycles after the request give first steps at 10, 10, 10 and 12; the same test fails without the floor), ``top_perf_transpose``
   * - 46
     - Three divider digits a stage at the full-size cost of 855 ps a digit come to 2,815 ps, over the 2.78 ns clock, and the plan had no fallback for a loop stage.
     - medium
     - Two digits a stage in twelve loop stages, the final stage split in two, divider latency 15. The FMA goes to five stages for its own paths.
     - ``make synth SYNTH_TOPS=fnp_vpu`` (+5.6 ps), ``divsqrt_sim``, ``divsqrt_vlt``, ``vpu_fma_sim``, ``vpu_fma_vlt`` (bit-exact against SoftFloat), ``make synth``
   * - 47
     - The stage count follows the divider latency alone, so a latency of 11 would spread 24 digits over 9 loop stages, which does not divide.
     - low
     - The loop stages are the latency less three, and elaboration stops on a latency whose digits do not divide evenly.
     - The elaboration check, ``divsqrt_sim`` at latency 15
   * - 48
     - With the new latencies the last ``ADAMW`` store moves by 30 stages, not the few the plan named, and about eleven beats are in flight.
     - low
     - The architecture document gives the stages of the built table and the measured fill and drain.
     - ``vpu_sim`` (``ADAMW`` overhead 101 cycles), ``top_perf_vector_adamw`` (5,477 cycles, within its bound)
   * - 49
     - A writeback word granted in the cycle a fetch head wins the same bank: the write-port ready runs from the grant through the all-granted reduce and the buffer count, which the shortened fetch loop left out of its budget.
     - low
     - The ready is one wide AND after the grant, and the vector tag flag at the start of the old path is a register. The buffer count is at -11 ps in the unit's path report, inside the 24 ps miss listed in the README.
     - ``umem_sim`` (4,220 writeback requests finish while a fetch head asks for the same bank, and the test fails if none does), ``make synth SYNTH_TOPS=fnp_umem``
   * - 50
     - After an abort with blocks staged, clearing the distribution network's staging queue would leave the sequencer's staging credits short unless both sides are cleared on the same abort.
     - medium
     - The sequencer's operand credits and the network's staging queue are both cleared over the same abort level, and blocks arriving during it are dropped.
     - ``dnet_sim`` (106 aborts), ``top_abort_rerun``, ``top_vlt_abort_rerun``
   * - 51
     - Abort done waits for the DMA engine and the accumulation memory but not for the unified memory's fetch ports. A fetch block held back by bank conflicts after the abort reaches a distribution network after software clears ABORT, and the next ``CONTRACT`` installs it as its own operand.
     - medium
     - The unified memory raises ``o_fetch_idle`` once neither fetch port holds a request, a tag or an outgoing block, and the sequencer's abort waits for it beside the accumulation memory's quiet flag.
     - Assertion ``a_no_block_after_fetch_idle`` in the unified memory (a copy without the outstanding-tag term fails ``umem4_sim`` with it), ``umem_sim``, ``umem4_sim``, ``top_abort_traffic``, ``top_vector_abort``, ``top_abort_rerun``. A top-level case that clears ABORT at once while a fetch block is held back by bank conflicts is planned.
   * - 52
     - c1 is a WS compute on slot 0 whose last step issues in cycle u, and c2 an IS preload of slot 0 right after it. c2 follows c1 on the A network, fetches its block in about 9 cycles and writes PE column 0 of slot 0 at about u + 9, which the per-slot rule allows for any column, but c1's last step reads PE (3, 0) at u + 12 and gets the IS value.
     - high
     - The issue stage keeps the mode of the last step that reads each slot. A preload of the other mode waits until that step has read PE line 3 (the count is zero), and one of the same mode keeps the rule of its PE line.
     - ``cmd_preload_cross_sim`` (WS and IS pairs on slots 0 and 1 in turn, both slots read in the last two steps, blocks at once; without the fix the testbench check and the assertion ``a_preload_after_use`` in ``fnp_ce`` both fail), ``cmd_steps_1_sim`` to ``_3``
   * - 53
     - The per-slot counts of dispatched and finished compute commands and the preload counts have no abort rule. A compute on slots 0 and 1 is cut by an abort before its last step, and after the restart a preload of slots 0 and 1 waits for its ticket forever.
     - medium
     - A CTRL clear and an abort set every count to zero together with the staging credits, hold-entry tags and queues of both paths, and the specification says that no step waits for a command cut by an abort.
     - ``cmd_abort_preload_sim`` (abort with a compute on slots 0 and 1 and the next preload of those slots waiting, then the whole program again; with the counts kept through the abort it times out), ``top_preload_abort``
   * - 54
     - A WS preload waits for a block that lost a bank while WS compute steps issue every cycle beside it, and each of those cycles counts as CONFLICT although no MAC cycle is lost. A compute command that waits for its preload ticket behind such a block is not counted.
     - low
     - CONFLICT and the operand part of DMA_STALL count a cycle in which a compute step is ready except for a conflicted operand of its own or for an earlier preload whose next step waits for one.
     - ``cmd_stall_sim`` and ``top_counters_exact`` unchanged; the preload term has no directed test
   * - 55
     - Eight independent short commands (four ``ADAMW`` of 1 x 32 and 4 x 32, ``COPY``, ``ADD``, ``QUANT`` 4 x 32 and ``SQRT`` 1 x 16, 71 port accesses, bound 275 cycles) with only two command contexts: command ``i + 2`` waits for the done of command ``i``, so every second command pays a whole ``ADAMW`` drain and the sequence takes at least 456 cycles.
     - high
     - Eight command contexts, as many as the scoreboard has entries, so every ``VECTOR`` it can issue is taken at once. Tokens carry their operation and a context index into a table of scalars, formats, output walkers, scale packing, NaN flag and tag. The schedule has one decode per operation with its program built in, and the load walker stays single. Done and NaN still report in order.
     - ``vpu_sim``, ``vpu_slow_sim``, ``vpu_vlt`` (batches of eight mixed commands against 1.05 times their port-bound count plus 200, short commands behind ``ADAMW``, ``QUANT``, ``SQRT``, ``SGD``, ``COPY`` and ``MIN``, NaN in several commands, abort and reset with three commands in the unit), ``top_perf_vector_b2b``
   * - 56
     - A vector write presented as soon as a tag is free, while full bank queues still hold older reads in the dispatch register, waits behind those reads once they reach their queue heads, and the vector write port's bound of ``6 * WORDS + 8`` cycles from presentation fails (57 cycles in the four-bank unit test).
     - medium
     - The write permission is a register, set for the next cycle when a tag will be free and the dispatch register will be empty or finishing. A read accepted in the same cycle counts as finishing when its words fit the queue room left after this cycle's pushes, pops not counted, so a write is never presented earlier than the old rule allowed.
     - ``umem4_sim`` (``a_request_bound`` of the vector write port, which the first version failed), ``umem_sim`` (vector rate 1.000 a cycle), assertion ``a_write_allowed_exact`` of the read port, ``top_perf_vector_adamw``, ``top_perf_vector_quant``
   * - 57
     - A vector read of 8 words with 4 in one bank (any 8-word beat at two banks, or three words of one bank at full size) fits the queue room but needs two cycles of pushes at two words a bank, so a finishing prediction by room alone presents the write while the read is still in the dispatch register.
     - high
     - The plan now states the rule the RTL applies: a read counts as finishing only when every bank gets at most two of its words and has room for them after this cycle's pushes.
     - Assertion ``a_write_allowed_exact`` of the read port (permission implies a dispatch register that is empty or finishing) in ``umem_sim``, ``umem4_sim`` (four banks, 8-word reads with three or more words in a bank) and ``umem_vlt``, ``umem4_vlt``; ``a_request_bound`` of the vector write port
   * - 58
     - The plan did not say when a write takes its tag. If it took one when first presented, a write part way through its grants with the tag ring full would clear its own permission and leave the arbitration until a read returns.
     - low
     - A write takes its tag in the cycle of its last grant, so the permission, once set, stays set while the write is presented. The architecture document says so.
     - Assertion ``a_write_when_allowed`` of the read port (a write is accepted only with its permission), ``umem_sim`` (alternating reads and writes at 1.000 access a cycle), ``top_perf_vector_adamw``, ``top_perf_vector_quant``
   * - 59
     - A ``DMA_STORE`` of 1,024 rows of 32 bytes at a stride of 32 bytes is one run, but a limit of 16 rows a burst ends every burst after 512 bytes, so with 8 bursts in flight it moves 16 B a cycle, not the 32 B a cycle claimed for runs of short rows. Rows under 64 bytes got half their figure, and loads of 16-byte rows 8-beat bursts.
     - low
     - The store row queue is 32 rows deep like the load queue, and the row limit is 32 rows, which the deadlock argument allows at that depth. Write bursts are full length for rows of 32 bytes or more and read bursts for rows of 16 bytes or more, and the architecture document gives the figure for shorter rows.
     - ``dma_merge_sim``, ``dma_merge_vlt`` (runs of 1- to 96-byte rows, 16- and 32-byte rows among them, every burst and strobe checked against the rules), ``dma_bandwidth_sim``
   * - 60
     - The engines have no abort input, and the issue stage's timers are cleared on abort, so with the DMA and the vector unit already quiet, abort done could be set while a step issued just before the abort still had updates in the engines or the reduction network. Software then clears ABORT, and a late update lands in the accumulation memory under the next command.
     - high
     - Abort done waits 161 cycles after the abort starts before it looks at the quiet flags: the 128 cycles within which the issue stage times every update of a step (drain rows included), the reduction network's latency at 128 lanes, and 8 of margin. The wait is built from the package's parameters.
     - Assertion ``p_abort_done_still`` of the top level (no reduced update and every flag quiet while abort done is set) in every top-level test, among them ``top_abort_rerun`` and ``top_abort_conflict``, which abort with no AXI traffic outstanding; ``cmd_abort_sim``, ``cmd_abort_vlt``. No proof covers the bound.
   * - 61
     - The first text said that under abort a quiet flag, once risen, stays high. Read for the accumulation memory, whose inputs keep arriving from the engines, a latched flag would report quiet through updates still in its pipeline.
     - high
     - The accumulation memory's flag is registered every cycle from its empty state and is never latched; only the flags of units that the sequencer gives no new work are stated to stay high after the wait, and the sequencer asserts it.
     - Assertion ``a_quiet_empty`` of the accumulation memory (the flag high only when the unit is empty or an update arrives in that cycle), assertion ``a_quiet_holds`` of the sequencer, ``acc8_sim``, ``acc16_sim``, ``acc_requests`` proof (abort released only after a quiet cycle with no update)
   * - 62
     - The first text gave 8 cycles for the last rows of an output-stationary drain and the flag registers, while an OS drain of one engine takes 16 cycles, so the budget looked short.
     - low
     - The text now says that the issue stage's timers already include the drain rows of every step, and that the 8 cycles cover the accumulation memory's input register and the two flag registers.
     - Text only; ``top_abort_accumulate`` (abort with OS accumulations in flight) and the assertion of row 60
   * - 63
     - The fixed wait is an assumption: a later change that adds a stage to the reduction network, or a stall on the path from engine to accumulation memory, would make an update later than the wait.
     - medium
     - The wait takes the reduction network's latency from the package function that the network itself uses, and the step-timer width from the sequencer's package, so both follow a change of either. The path from the engines through the reduction network into the accumulation memory has no ready signal, so no update can be held on it. A flag built from the engines' and the network's valid bits was not built.
     - Assertion ``p_abort_done_still`` in every top-level test; listed in the README's known weaknesses as a bound without a proof
   * - 64
     - The specification blocks memory writes from the cycle after the CTRL write, and the wait might count from a later cycle than the last step's issue.
     - medium
     - Holds: the abort level reaches the write gates as before. The drain wait starts in the cycle the sequencer starts its abort, and from the next cycle the sequencer holds its issue stage in clear, so at most one step issues in the first cycle of the wait, which the 8 cycles of margin cover.
     - ``top_abort_bursts``, ``top_abort_accumulate`` (no memory write after the abort write, every word a cut command may write checked as old or new)
   * - 65
     - A fetch block held back by bank conflicts leaves the unified memory after the wait, and if ABORT is cleared at once it could reach an engine as the next command's operand.
     - medium
     - Holds: abort done also waits for the unified memory's fetch-idle flag (row 44 and the rows of the network abort), and the networks drop blocks that arrive under abort.
     - ``top_abort_conflict`` (ABORT cleared at once while a fetch block loses banks, then a contraction checked bit-exact)
   * - 66
     - An abort cuts a WS preload or an OS K loop, and engine or issue-stage state left behind (resident weights, partial sums, held halves) is used by the same command run again.
     - medium
     - Holds: hold entries are emptied on abort (row 1), abort drops a held PAIR half, and the sequencer's issue stage is held in clear through the abort.
     - ``top_abort_rerun`` (the same contraction again without a reset), ``top_preload_abort``
   * - 67
     - A CTRL write with ABORT = 0 while the abort is in progress could drop the abort level while updates are still arriving.
     - medium
     - Holds: the interface specification, section Registers, states that such a write leaves ABORT set until ABORT_DONE.
     - ``top_abort_conflict`` (CTRL written during the abort)
   * - 68
     - Status and counters while the abort drains (a NaN in a discarded update, an AXI error on a discarded beat) and the 2,000-cycle budget are not added up in the section.
     - low
     - The specification's abort section defines the registers after an abort; the budget is measured rather than summed. A NaN in an update computed under abort is not directed.
     - ``top_perf_abort`` (abort done within 2,000 cycles of the abort write), ``top_abort_bursts`` (the registers defined after an abort); the NaN case is listed as not directed
   * - 69
     - A ``QUANT`` of 8 BF16 columns at 8 lanes: the first plan gathered every pass into the beat's columns, so the scale (lane 0 of the last pass) landed in column 24, was zeroed by the column mask, and column 0 kept a chunk of an earlier ``SGD``. The stored scale was wrong and a NaN group went unreported.
     - high
     - The scale is lane 0 of the last pass, read from its own fixed column of the store's first stage (column 0 at 32 lanes). It never passes an assembly register, ignores the column mask and is always checked for NaN.
     - ``vpu_l8_sim``, ``vpu_l16_sim``, ``vpu_l8_vlt``, ``vpu_l16_vlt`` (an ``SGD`` followed by a ``QUANT`` whose last beat has 8, 16 or 24 columns, with and without a NaN group)
   * - 70
     - Eight commands alternating ``QUANT`` 1 x 32 and ``ADAMW`` 1 x 32 at 8 lanes take about 440 cycles against the eight-command rule's 351, because the first beat of another operation waits for every pass that the last beat booked. The same holds at 16 lanes, and the 4 x 32 alternation at 32 lanes also comes out over its figure.
     - medium
     - The rule stays as it was at 32 lanes. At 8 and 16 lanes it allows, for each command whose operation differs from the one before, the earlier operation's program length at that lane count (interface specification, "Vector unit"). At 32 lanes the walker starts held ``ADAMW`` or ``QUANT`` commands together (rows 75 to 81).
     - The alternating batches at 8 and 16 lanes against the amended rule (``vpu_l8_sim``, ``vpu_l16_sim``); at 32 lanes ``vpu_alt_sim`` and ``top_perf_vector_alt``
   * - 71
     - The plan's throughput table at 16 lanes called ``FMA`` limited by both the port and the lanes, and ``COPY``, ``SCALE`` and ``SQRT`` by the port alone.
     - low
     - Labels corrected (``FMA`` by the port, the other three by both).
     - Text only; the per-beat intervals are checked by the single-command cases of ``vpu_l8_sim`` and ``vpu_l16_sim``
   * - 72
     - The plan's ``QUANT`` example enabled words 0 and 1 for beat 1 of a 48-column INT8 row, which holds 16 codes in one word.
     - low
     - Example corrected to word 0 only.
     - ``QUANT`` cases with 45- and 70-column rows in every vector-unit test, every written word and every word that must stay checked
   * - 73
     - A lane count of 4 or 64 passed synthesis, because the parameter check sat under ``ifndef SYNTHESIS``, and would wrap the pass index or give no pass at all.
     - low
     - An elaboration-time ``$error`` in a generate block stops every tool, and the ``initial $fatal`` stays for the simulators.
     - Run by hand on ``fnp_vpu`` with 4, 24 and 64 lanes: lint, slang and the synthesis read stop
   * - 74
     - Sentences of the plan that hold only at 32 lanes (the lanes take a beat every ``II`` cycles, the port stays the limit for ``QUANT``, the unit runs at the port's rate).
     - low
     - Stated for 32 lanes, with the lane count named as ``LANES``.
     - Text only
   * - 75
     - With the walker picking commands of the last operation first, a long ``ADAMW`` (4 x 256) between a ``QUANT`` and six more ``QUANT`` commands would start last and drain its 127 cycles alone, and a single ``ADAMW`` passed over in a stream of ``QUANT`` commands holds every newer report, so no context is freed and the lanes and the port fall idle.
     - medium
     - A command is never passed over for one with a shorter program, so neither the long ``ADAMW`` nor a single ``ADAMW`` among ``QUANT`` commands is passed over, and only an operation that keeps a lane unit busy every cycle of its interval gathers its commands.
     - The walk-order check of the ``vpu_port`` proof and the unit's walk assertions, which every vector-unit test runs; ``vpu_alt_sim`` batches ``batch_quant_then_adamw_4x256``, ``batch_quant_with_adamw_1_at_2`` and ``batch_quant_with_adamw_1_at_2_6`` against the eight-command rule. No test hands more than eight commands to the unit in one batch, so a report held up by a passed-over command is covered by the proof and the assertions alone
   * - 76
     - The interface text stated the walker's rule, which a testbench cannot observe (whether a command is in the unit when the walker picks depends on port latency and backpressure), and it contradicted the statements that each queue executes in order and that the 8 and 16 lane waits follow the command before.
     - medium
     - The interface specification says the start order of held commands is free, that they retire in vector queue order and that the 8 and 16 lane waits are counted in vector queue order. The walker's rule is in the architecture document only.
     - The results and done order of ``vpu_alt_sim`` and ``top_perf_vector_alt``, whose commands start out of queue order
   * - 77
     - The gain depends on how fast commands arrive. One-beat commands handed over further apart than a walk takes keep every change of operation, and the interface specification (section "Throughput") gives no wait per change at 32 lanes.
     - low
     - None in the design. The 32-lane rule has no allowance per change and stays. The spaced batches are held to that rule plus the cycles the testbench holds their commands back.
     - ``vpu_alt_sim``: every pair of operations at 1 and 4 rows as fast as the unit takes them, and ``QUANT`` with ``ADAMW`` and ``ADAMW`` with ``SGD`` handed over every 4 and every 12 cycles; ``top_perf_vector_alt`` at the sequencer's own issue rate
   * - 78
     - The rule was stated in two places, and the sentence that listed its three cases lacked the condition that only an operation keeping a unit busy every cycle gathers its commands. Read alone, it gives eight alternating ``SGD`` and ``ADD`` commands one change where the unit keeps queue order with seven.
     - medium
     - The condition is in the one sentence that states the rule.
     - Text only; the start order is free at the ports, and ``vpu_alt_sim`` measures the pairs against the rule
   * - 79
     - The reason given for that condition, that grouping could start a long program later, no longer held once no command is passed over for a shorter one. With ``SGD``, ``ADD``, ``SGD``, ``ADD`` grouping ``SGD`` passes over only the shorter ``ADD``, so no longer program starts later, yet the condition still keeps these commands in queue order.
     - low
     - The reason is now that grouping such an operation saves little.
     - Text only
   * - 80
     - "An ``ADAMW`` among shorter commands starts in queue order" is true only for a single ``ADAMW``; with ``ADAMW``, ``QUANT``, ``ADAMW``, ``QUANT`` the second ``ADAMW`` starts second.
     - low
     - Stated as: an ``ADAMW`` never starts later than in queue order.
     - Text only
   * - 81
     - The 8 and 16 lane wait was tied to the previous command, which with a free start order is not the command started before.
     - low
     - The wait follows the command started before, and the eight-command bound counts changes in vector queue order whatever the start order.
     - ``vpu_l8_sim``, ``vpu_l16_sim`` (every alternating pair against that bound)
   * - 82
     - At 32 lanes the first beat of a command entered in any cycle that its mask allowed. After five short commands, ``ADAMW`` 3 x 32, 4 x 32 and 4 x 32 took 302 cycles against the eight-command rule's 300, because the port delivered the second ``ADAMW``'s first beat off the grid of the first, and its fourth beat then met the first command's FMA bookings and waited 28 cycles. A batch with ``ADAMW`` 2 x 419 among ``SQRT`` commands took 606 against 542.
     - medium
     - The first beat of a command of several beats whose operation keeps a lane unit busy every cycle keeps to the grid of the last beat of that operation while that beat is in the table and the command's later beats would otherwise meet a booking (architecture document, section "Commands in the unit").
     - ``vpu_mix_sim``, ``vpu_l16_mix_sim``, ``vpu_l8_mix_sim``: 200 random batches of eight mixed commands and the 22 batches of least margin that searches of such batches found or that vary them, against the eight-command rule
   * - 83
     - With the grid taken from the last beat to enter, ``ADAMW`` 4 x 32, a one-beat ``COPY``, then ``ADAMW`` 4 x 32 loses the grid at the ``COPY``, and the second ``ADAMW`` enters off the first one's grid and has its third beat held back about 50 cycles in a model of the plan's stages. Commands handed over spaced at 32 lanes reach this order.
     - medium
     - The unit keeps the grid of the last beat of each operation, so a first beat keeps to its own operation's grid whatever entered since.
     - ``vpu_alt_sim`` batches handed over every 4 and every 12 cycles, ``vpu_mix_sim``
   * - 84
     - Behind the bookings of another operation the wait for the grid is not bounded by ``II - 1``: after ``ADAMW`` of 15 beats and ``COPY`` of 5 beats, a further ``COPY`` on its grid waits 5 cycles against ``II - 1 = 1``.
     - low
     - The bound is stated as ``II - 1`` behind bookings of the same operation only, and longer behind another operation's until they have passed. Only operations that keep a unit busy keep to the grid, and only where the later beats would meet a booking.
     - Text only; the batch bounds of ``vpu_mix_sim`` and ``vpu_alt_sim`` hold
   * - 85
     - At 8 and 16 lanes the plan called both ``Lp`` and max(``P * Lp``, ``A``) the initiation interval, and read as the latter the grid rule would halve the rate of ``ADAMW`` at 16 lanes.
     - low
     - The grid is named once as a multiple of the program's modulo interval, ``II`` at 32 lanes and ``Lp`` with passes.
     - ``vpu_l8_mix_sim``, ``vpu_l16_mix_sim``, ``vpu_l8_sim``, ``vpu_l16_sim``
   * - 86
     - The grid state (the phase and remaining lifetime of the last beat of an operation) was not listed among what abort drops and reset clears, so the first ``ADAMW`` after an abort could wait for the grid of a dropped beat.
     - low
     - Abort and reset clear the grid state.
     - ``vpu_sim`` runs commands after its aborts and resets and checks them bit-exact; the cycle in which the first beat after an abort enters is not checked
   * - 87
     - The change also turned "at least ``P * II`` behind the previous beat" into "on its grid" for the later beats of a command, which the change did not say.
     - low
     - The text now states what the schedule does, a multiple of ``II`` and at least ``P * II`` behind the previous beat of its command.
     - Text only
   * - 88
     - At 32 lanes, with the oldest command in the unit taken first while it waited, ``QUANT`` 2 x 16, ``ADAMW`` 2 x 29, ``SQRT`` 6 x 121, ``ADAMW`` 1 x 12, ``COPY`` 4 x 13, ``ADAMW`` 2 x 387, ``QUANT`` 1 x 74 and ``ADAMW`` 2 x 27 took 536 cycles against the eight-command rule's 500. The ``SQRT``, the oldest command when the walk of ``ADAMW`` 2 x 387 ended, went next, the ``COPY`` and the ``QUANT`` followed as the oldest waiting commands, and the last ``ADAMW`` waited for the ``QUANT``'s FMA bookings and drained alone. Five more batches of this kind missed by 8 to 35 cycles.
     - medium
     - The oldest command gets no preference of its own (architecture document, section "Commands in the unit"), so the last ``ADAMW`` is walked with the other three and the batch takes 452 cycles.
     - ``vpu_mix_sim`` batches ``batch_mix_found_4`` to ``batch_mix_found_9`` (451 to 461 cycles against 488 to 512); ``top_perf_vector_alt`` batch ``mixed_sqrt_adamw`` (452 cycles against 500.3)
   * - 89
     - The first form of the mend still took the oldest command first when its operation kept a lane unit busy. With ``QUANT`` 6 x 121 in place of the ``SQRT`` of row 88 the ``QUANT`` became the oldest during the walk of the ``ADAMW`` group and went first, and the batch took 509 cycles against 506; with ``SQRT`` 6 x 121 and ``QUANT`` 1 x 74 exchanged it took 510 against 500.
     - high
     - The oldest-first step is gone at every lane count. A command is still not passed over for one with a shorter program, so an ``ADAMW`` is never passed over for a ``QUANT``.
     - ``vpu_mix_sim`` batches ``batch_mix_found_10`` to ``batch_mix_found_14``, these two and three more with two short or one larger ``ADAMW`` after the group (422 to 536 cycles against 499 to 593); at 8 and 16 lanes no batch of the unit's suites is slower than with the oldest-first step, and ``batch_mix_163`` of ``vpu_l16_mix_sim`` and ``vpu_l8_mix_sim`` is faster (410 cycles against 422 and 549 against 568)
   * - 90
     - A passed-over command holds its own report and every newer one, so their contexts and scoreboard entries stay taken, and a command that depends on it waits at the scoreboard. With ``ADAMW`` 1 x 32, ``SQRT`` 1 x 32 and five ``ADAMW`` 4 x 256 the ``SQRT`` reports 896 cycles later than with the oldest command first, and the plan gave no bound in cycles.
     - medium
     - The plan states the cost with that example and the bound in commands: a command is passed over only for newer ones, and no context taken after it is freed before it reports, so it is walked at the latest after the commands of the seven other contexts. The unit asserts that bound. No bound in cycles is set.
     - The unit's walk assertions in every vector-unit test; ``vpu_mix_sim`` batch ``batch_mix_held``, whose log gives each command's report (the ``SQRT`` after 1,188 cycles). No test hands more than eight commands to the unit in one batch, so a stream whose passed-over commands hold the unit's contexts is not measured (README, known issues)
   * - 91
     - The new branch of the first form could be reached only at 32 lanes, but the ``vpu_port`` proof checks the walk order at 8 lanes.
     - medium
     - A proof of the walk order at 32 and 8 lanes, ``vpu_walk``, cuts the reports and the load side's readiness free, so that every case of the rule is reached within a few cycles, and closes by induction. It assumes that only a walked command reports, which the ``unit`` task of ``vpu_port`` proves for 21 cycles and the unit's ``a_finish_walked`` assertion checks in every simulation. The unit's walk assertions check every pick in the unit tests at 8, 16 and 32 lanes.
     - ``vpu_walk`` (the rule unbounded at 32 and 8 lanes, with reports and the load side's readiness free, and a cover of a passed-over oldest command), ``vpu_port``; the unit's walk assertions in ``vpu_sim`` (batch of the ``walk`` suite), ``vpu_mix_sim``, ``vpu_l16_mix_sim`` and ``vpu_l8_mix_sim``
   * - 92
     - The documents still listed the six batches as misses, row 75 still said that the oldest command is never passed over, and the change had no row here.
     - medium
     - The architecture document, this table and the README state the measured results.
     - Text only
   * - 93
     - The reason given for taking a busy oldest command first held just as well for the commands that were passed over, and overstated how long a ``QUANT`` waits behind draining ``ADAMW`` commands.
     - low
     - The reason for the rule is now the split of a group, set against the held report of row 90.
     - Text only
   * - 94
     - The example of the plan left open whether the ``SQRT`` became the oldest at the start or the end of the walk of ``ADAMW`` 2 x 387, and did not say why the ``COPY`` and the ``QUANT`` followed it.
     - low
     - The example names the end of that walk and the step that takes the ``COPY`` and the ``QUANT``.
     - Text only
   * - 95
     - The rule was one sentence of three nested cases, and the example of eight alternating ``QUANT`` and ``ADAMW`` commands with two changes holds only while no ``ADAMW`` reports during the walk of the group (``QUANT`` 1 x 32 alternating with ``ADAMW`` 4 x 256 gives four changes in a model of the plan).
     - low
     - The rule is a numbered list of two steps, and the example says that every command of the batch is in the unit before the second walk.
     - Text only
   * - 96
     - The register of the last walked operation resets to ``COPY``, which keeps a unit busy at 8 and 16 lanes. Without the oldest-first step, a first pick after reset or abort made while the load side was not ready could pass over the oldest command for a newer ``COPY``, which the rule does not allow, because no command has been walked.
     - low
     - A flag, cleared with the walk registers, keeps the same-operation step off until the first walk after reset or abort.
     - ``vpu_walk`` (its 8-lane task, with the load side's readiness free, fails with the flag forced high), ``vpu_port`` (abort at any time, 8 lanes) and the unit's walk assertions, whose model follows the same flag; mutant M053 is waived, because the unit never reaches the case: after reset or abort its load side is idle, so the first command taken is walked in the next cycle, before a second one waits beside it
   * - 97
     - The plan said that a passed-over command is walked at the latest after the commands of the seven other contexts. That bounds only the newer commands walked ahead of it; the older ones waiting when it arrived are walked first too, and their contexts refill with newer commands, so up to 13 walks start before its own, and none of this is bounded in cycles.
     - medium
     - The plan states both counts and that no bound in cycles is set, and what the unit asserts (at most seven newer commands walked ahead of a command).
     - The unit's walk assertions in every vector-unit test
   * - 98
     - While a passed-over command is the oldest, it and the newer vector commands can take every scoreboard entry, so the whole block waits, not only the vector reports. With ``ADAMW`` 1 x 32, ``SQRT`` 1 x 32, five ``ADAMW`` 4 x 256 and ``COPY`` 1 x 1 followed by an independent ``DMA_LOAD`` and ``CONTRACT``, the ``CONTRACT`` enters about 900 cycles later than with the oldest command first. A cap on the passes of the oldest command would shorten the wait.
     - medium
     - No cap. A cap that takes the oldest first after one whole walk would split the group where two of its commands are still to be walked, as in ``batch_mix_found_12``, which misses the eight-command rule with the oldest taken first (510 cycles against 499) and takes 433 without. The plan and the interface specification state the wait, and the README lists it with its measured figure.
     - ``vpu_mix_sim`` batches ``batch_mix_held`` (the ``SQRT`` reports after 1,188 cycles) and ``batch_mix_found_12``. No top-level case measures when the commands behind a held one issue
   * - 99
     - The README and the architecture document still gave the figures of the tree before the change for the mixed batches, and the earlier least-margin batch (561 cycles against 565) walks in another order now.
     - medium
     - Every figure of the vector unit's throughput was measured again on this tree.
     - ``vpu_sim``, ``vpu_alt_sim``, ``vpu_mix_sim``, ``vpu_l16_mix_sim``, ``vpu_l8_mix_sim``, ``top_perf_vector_b2b``, ``top_perf_vector_alt``
   * - 100
     - The register table defined ``NAN_INDEX`` as the first command that wrote a NaN, while a ``VECTOR`` reports at retirement. A ``VECTOR`` that stored a NaN but waits behind a passed-over one loses to a later ``CONTRACT`` that drains a NaN and retires first, and the change widens that window.
     - low
     - The register table defines ``NAN_INDEX`` as the first command that reported a NaN, as the vector unit's section already said.
     - Text only; no top-level case orders a ``CONTRACT`` NaN against a held ``VECTOR`` NaN
   * - 101
     - In a stream of more than eight commands the contexts fill behind a passed-over command, the walker has nothing to start once the group is walked, and no new command enters until the held one reports (estimated at about 2% of the port's cycles for a stream of ``SQRT`` 1 x 32 and seven ``ADAMW`` 4 x 256).
     - low
     - Stated in the plan and listed in the README. No figure of the specification covers such a stream.
     - None; no test hands the unit more than eight commands in one batch
   * - 102
     - The eight-command rule of the interface specification does not say how many larger commands "a few" are, how large they are, or how far apart the commands are handed over, so which batches it covers cannot be checked exactly.
     - low
     - None in the specification, which keeps the requirement's words. The tests draw up to three larger commands of up to 8 rows by 512 columns handed over back to back, and ``batch_mix_held`` holds five.
     - ``vpu_mix_sim``, ``vpu_alt_sim``
   * - 103
     - The rule's "no older waiting command" did not say older than which command, the plan called the last stage the program length where the interface specification's wait table gives one more, "never starts later than in queue order" is not a statement about cycles, and the variant with ``QUANT`` 6 x 121 had no result.
     - low
     - Reworded: older than the command that step 1 takes, with an equal length not counting; the walker compares last stages; an ``ADAMW`` is never walked after a newer command; the variant takes 422 cycles against 506.
     - Text only
   * - 104
     - A search of 14,530 batches of the mixed suite's shape at 32 lanes (8,000 random and 6,530 aimed at the walk rule) found 197 distinct batches that miss the eight-command rule with the oldest command taken first, all ending in ``ADAMW``, the worst ``QUANT`` 2 x 6, ``ADAMW`` 2 x 27, ``QUANT`` 5 x 116, ``ADAMW`` 1 x 12, ``SGD`` 4 x 11, ``ADAMW`` 2 x 387, ``SQRT`` 6 x 121, ``ADAMW`` 2 x 29 (580 cycles against 552), and 393 batches of one shape (short commands, a short, a large and a short ``QUANT``, ``ADAMW`` last) that take up to 11 cycles longer without the oldest-first step.
     - medium
     - None further. Without the oldest-first step all 14,530 batches meet their bound, the 197 with 60 cycles or more (the worst above in 491 cycles), the 393 with 63 or more, and the closest of all with 16 (``SQRT`` 3 x 2, ``SQRT`` 1 x 3, ``SCALE`` 3 x 19, ``DEQUANT`` 1 x 17, ``SCALE`` 1 x 1, ``ADAMW`` 3 x 32, 1 x 21 and 4 x 32, 262 cycles against 278, the same with the oldest first); the slower shape is listed in the README.
     - ``vpu_mix_sim`` batches ``batch_mix_found_15`` to ``batch_mix_found_21`` (the worst miss, the found batch reordered, one of ``ADAMW`` and ``QUANT`` alone, one without a divider operation, the one of least bound, the slower shape at its largest slowdown, and the closest batch of the search)
