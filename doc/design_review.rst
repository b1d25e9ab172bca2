Design review
=============

The architecture plan was reviewed against the requirements before design
work, and read a second time later. Each row below is a fault that was shown
with a concrete case, the fix now in the specification, and the test or run
that covers it. A target that a covering test misses is listed in the known
issues of the README.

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
     - ``top_ordering`` (contraction, reload of its operand, the same contraction again)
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
     - Not built yet: the vector unit is not part of this release. The rule is in the specification.
   * - 16
     - Software cannot tell the second lap's barrier at slot 63 from the first, because the barrier register held the ring slot.
     - high
     - Every reported index is a free-running 32-bit command count, and ``RING_HEAD`` and ``RING_TAIL`` count the same way.
     - ``cmd_barrier_sim``, ``top_barrier_laps``
   * - 17
     - AdamW reads four tensors and writes three, but a command declares two read and two write regions, and an in-place update was illegal.
     - medium
     - ``VECTOR`` regions are derived from its operands, up to     N four read and three write, and an elementwise output may use exactly the addresses of one input.
     - ot built yet: the vector unit is not part of this release. The scoreboard entries hold four read and three write regions.
