=============
Design review
=============

Each row is a fault found in the plan by working a concrete case through it, with the fix now in the specification and the test or run that covers it. Rows R1 to R15 come from the review of the first plan, rows S1 to S5 from the review of the revised plan, rows T1 to T7 from a read of the landed RTL and tests, and rows U1 to U15 from a second such read that also covered the checks. The status column is updated as the covering tests land.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 30 18 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - R1
     - A data tag went back to the pool at its last completion while its data still waited to drain. Another function's read reused the tag and overwrote its entry, so the drain wrote the first function's bytes at the second function's device offset and retired the wrong descriptor.
     - high
     - A tag stays owned until the drain has taken its entry and line list.
     - ``test_h2d_tag_held_through_drain`` (AXI write backpressure while other functions read), tag ownership proof
     - passes; tag ownership proof bounded (depth 12 pool, 13 unit)
   * - R2
     - Every read fitted its function's guaranteed minimum and skipped the DRR, so weights had no effect. A weight-1 function got about 2.3 times its share and a weight-8 function about half.
     - high
     - The minimum bypass applies only when the deficit covers the request, and an idle function's deficit rests at one maximum request.
     - ``test_fairness_weights_with_minimums``
     - passes, reads and writes (``test_fairness_writes``, 1.65%)
   * - R3
     - A record translated before an invalidation waited for the RQ header channel. The barrier did not ask bsp_queue, completed, and the record then wrote a page the host had already reused. A translated fetch waiting for a tag failed the same way.
     - high
     - Every unit that can hold a translated request, bsp_queue included, reports old-epoch holdings to the barrier.
     - ``test_inv_barrier_held_record_and_fetch``, barrier proof
     - passes; barrier proof unbounded
   * - R4
     - 16 fetch tags over a 1,090-cycle round trip, with slots freed one at a time, could not supply a descriptor every 36 cycles in both directions at 90%.
     - high
     - 32 fetch tags with at most 4 per function, and 512 descriptor slots with 4 guaranteed and at most 64 per function.
     - ``test_throughput_both_directions``
     - passes (90.9% and 94.5%)
   * - R5
     - All records went through one ordered path. A record whose ring lookup missed held every function's records and messages for a walk, and a tenant with an unmapped completion ring could hold them for good, pushing the small copy past 3,000 cycles.
     - high
     - Records keep order per queue only, a waiting record holds only its own function, and MSI-X is raised when RQ accepts the record.
     - ``test_small_copy_latency_faulting_ring``
     - passes (1,403 cycles)
   * - R6
     - Raising a minimum in mid-traffic let a function take more lines than exist, since lines are taken as data arrives. The pool ran dry, RC stalled and every function waited for timeouts.
     - high
     - Every admission also checks the total against what exists, and shared grants stop while shared use is above the new shared size.
     - ``test_quota_raise_minimum_full_buffer``, assertion that lines counted never exceed 1,024
     - passes
   * - R7
     - Invalidations ran one at a time to the end of their barrier. A function with a dropped completion held every later invalidation, another VF's FLR included, for a full timeout. Several FLRs swept the cache in series (5 x 128 cycles, past 600), and a full command queue could stall the register bus.
     - high
     - Each function drains in its own state after the epoch flip and the engine moves on. One sweep serves every pending function command, FLRs use per-function request bits, and the PF command queue works on credits and refuses writes when full.
     - ``test_flr_during_stalled_invalidation``, ``test_flr_several_vfs``, ``test_inv_queue_overflow``
     - passes
   * - R8
     - A walk that started in the same cycle as an invalidation's first step read a stale upper-level entry, escaped the stale marking and filled a stale leaf after the invalidation reported done.
     - high
     - A walk records its epoch at start, a walk starting in that cycle is marked stale, and a stale walk or one whose epoch changed neither fills nor returns.
     - Translation pipeline model (``make model``), ``test_inv_races_walk``
     - model passes; test passes
   * - R9
     - A queue halt freed the slot of a later, discarded descriptor while its reads were in flight. After a restart a new descriptor took the slot and retired on the old reads' write responses, so its record reached the host before its data.
     - high
     - A discarded descriptor keeps its slot until its requests finish, and a restart waits for that behind the BUSY bit.
     - ``test_halt_restart_reads_in_flight``
     - passes
   * - R10
     - A doorbell overtook an earlier posted RESTART write to its queue, found the queue halted and was lost, so the queue hung. A read could also pass an earlier write.
     - high
     - CQ requests are applied in arrival order, doorbells and queue registers share one ordered path, and a halted queue still takes doorbells.
     - ``test_restart_then_doorbell``
     - passes
   * - R11
     - DRR credited one quantum per visit and needed a pick, an add and a compare for each visit, which held throughput near 50% at weight 1.
     - high
     - The pick chooses only among functions whose deficit covers their next request, and every deficit is raised at once when none can send.
     - ``test_throughput_weight_one``
     - passes (90.9% H2D, 94.3% D2H)
   * - R12
     - Each doorbell of a storming VF read and wrote the single-port queue-state SRAM, starving every function's prefetch and retirement and backing up CQ.
     - high
     - Tails live in their own 1R1W array, and ring sizes and pending bits in flops, so a doorbell never touches the queue-state SRAM.
     - ``test_doorbell_storm`` (other functions' share and MMIO read latency measured)
     - passes
   * - R13
     - With host and device offsets that differ modulo 64, each 512-byte read drains in 9 AXI beats, a ceiling of 88.9%.
     - medium
     - None. The throughput target uses aligned 4 KiB blocks, and misaligned copies are documented with a ceiling of 8/9 of the rate.
     - ``test_throughput_misaligned``, reported against 88.9%
     - passes (89.5%)
   * - R14
     - A tenant whose fetches the host never answers could hold most fetch tags for two timeout periods each and delay another function's small copy.
     - medium
     - At most 4 fetch tags per function (R4).
     - ``test_small_copy_latency_fetch_drop``
     - passes (1,425 cycles)
   * - R15
     - After a reset in mid-traffic every tag is reusable without quarantine, so a late completion from before the reset could match a new read.
     - medium
     - The block is reset together with the controller's transaction layer, which drops its pending completions. The rule is stated in Bowsprit endpoint interface, section Clock and reset.
     - ``test_reset_in_traffic`` (host model drops its pending completions, then an access in the first cycle after initialization)
     - passes
   * - S1
     - A tenant writes any host address into its own MSI-X table, and the message, sent untranslated, writes that address with the tenant's requester ID.
     - high
     - The message address is translated through the function's own translation with write permission. A failed lookup sends nothing and raises FK_MSIX_XLAT.
     - ``test_msix_address_translated``
     - passes
   * - S2
     - A poisoned completion ended its read and freed the tag while the rest of the read was still coming, so the later completions could match the tag's next owner.
     - high
     - A poisoned completion does not end the read. The tag stays busy and discards data until every byte has arrived or the read times out, and the descriptor then ends with ST_POISON.
     - ``test_cpl_poison_split_read``
     - passes
   * - S3
     - With the CC FIFO full, an MMIO read waiting for CC space blocked CQ, so doorbells and other posted writes stalled behind it, and the link could deadlock when the host's completions waited behind those writes.
     - high
     - Non-posted credits. ``cq_np_ok_o`` is high only while CC space is reserved for one more read (8 reservations), and the controller holds reads back while letting posted writes pass.
     - ``test_mmio_np_credits_cc_stall``
     - passes
   * - S4
     - Eight walkers, each fetching a single 8-byte entry per round trip, give about eight new 4 KiB leaves per 1,090 cycles, far below the 4 KiB copy rate of 64 functions in both directions.
     - high
     - Each table read fetches the aligned 64 bytes around the entry, and a leaf-level read fills the cache with the needed leaf and the three after it, so one walk serves 16 KiB of a sequential copy. A leaf waiting for its first use is replaced only after every used leaf of its set. At the specified 1,024 entries the walkers still limit the rate.
     - ``test_throughput_translation_misses``
     - fails (89.8% H2D, 91.8% D2H), known issue
   * - S5
     - Scrubbing the state of several VFs that finish FLR together, one RAM entry at a time, took longer than 600 cycles.
     - high
     - Per-function state is held behind valid bits in flops and cleared by a one-cycle scrub pulse, so any number of functions scrub at once.
     - ``test_flr_several_vfs`` (FLR done within 600 cycles for each)
     - passes (146 cycles)
   * - T1
     - The completion drain was one in-order job queue, and a job of a function in teardown was cancelled only at its head. With other functions' lines ahead of it and AXI write backpressure, FLR done came 793 cycles after the VF's last completion.
     - high
     - Finished reads wait in one list per function, and the lists of functions in teardown are served first. Their reads, and queued jobs of such a function that have not sent a beat, are purged: the lines are freed as a group, and the tag and busy count are returned without an AXI write. Only a job whose bursts have started is written and waited for.
     - ``test_flr_behind_other_drain``, unit test ``cpl_teardown_behind_other_writes``
     - passes (53 cycles)
   * - T2
     - A table walk for a VF, already marked stale by the VF's FLR invalidation, held FLR done until its host read returned, 612 cycles after the VF's last completion. The scheduler's lookup waited for the walk's completion.
     - high
     - Table reads are counted against no function. A lookup attached to a stale-marked walk is answered with a retry one cycle later, so the requesting unit drops the torn-down function's work. The walker and tag stay busy until the completion or timeout.
     - ``test_flr_stale_walk``, unit test ``cpl_walk_no_function``
     - passes (FLR done 146 cycles after the request, 454 cycles before the walk's completion)
   * - T3
     - ``test_flr_several_vfs`` checked FLR done against 664 cycles instead of 600.
     - medium
     - Every FLR check compares with exactly 600 cycles from the later of the VF's last completion and its timeout, in one shared task.
     - ``test_flr_several_vfs``
     - passes, checked against 600 cycles
   * - T4
     - FLR of all 63 VFs at once while the PF copies was never run.
     - medium
     - A test that checks each FLR done, the PF's queues and the PF's share during the teardown.
     - ``test_flr_all_vfs_pf_traffic``
     - passes (every FLR done within 146 cycles, PF at 98.0% of its read and 99.9% of its write share)
   * - T5
     - Translation faults of the queue client carried queue 0, because bsp_xlat did not know the queue. A refused queue-register write also logged queue 0, and a bad ring size at enable halted the queue without FK_QUEUE_HALT.
     - medium
     - Translation requests carry the queue. bsp_regs logs the queue of a queue-register offset, and a ring-size halt raises FK_QUEUE_HALT.
     - ``test_fault_log_fields`` (queue field of every fault class)
     - passes for every class. Write and record headers now carry their queue to the RQ gate for FK_GATE_DROP
   * - T6
     - The full-size design never reached a timed netlist, because logic in flip-flop tables was too large for synthesis to finish.
     - high
     - Tables read at one index per cycle move into RAMs behind the wrappers, and multi-port tables are written as explicit flop arrays.
     - ``make synth``
     - two attempts, no netlist; known issue with the best figures in doc/synthesis.rst
   * - T7
     - Several modules were past 600 lines of logic, two round-robin pickers repeated each other and both RAM wrappers repeated the macro choice.
     - low
     - bsp_sched_ctx, bsp_msix and bsp_queue_state are split at pipeline and table boundaries, bsp_rr_arb is the one arbiter and bsp_ram_pkg holds the macro choice. bsp_cpl_drain is split into shaping, AXI moves, write retirement and the purge.
     - Full top-level list, unchanged results
     - passes
   * - U1
     - A function whose next read needed more lines than its MIN and the empty shared pool could give held the read DRR pick, so no function's data read was picked again.
     - high
     - A read beyond what the function's guarantee and the whole shared pool can ever give counts as blocked by the function's own limits, so the function waits without holding the pick.
     - ``test_quota_unreachable_read``, ``test_quota_min_lowered_overcommit``, sched unit ``quota_unreachable``
     - passes
   * - U2
     - With MIN above MAX a function held more than its MAX of tags and lines.
     - medium
     - The guarantee is the smaller of MIN and MAX. The sums behind QUOTA_OVERCOMMIT keep the written MIN.
     - ``test_quota_min_above_max``, sched unit ``quota_min_above_max``
     - passes
   * - U3
     - A device offset at or above 2^48 was cut to 48 bits, so later requests of the descriptor wrote and read inside the aperture at wrapped offsets.
     - high
     - Offsets carry a 49th bit that marks an offset at or above 2^48, so such a request fails the aperture check and logs bits [47:0] of its true offset.
     - ``test_aperture_high_offset``, cpl unit ``cpl_aperture_past_width``
     - passes
   * - U4
     - A CQ write accepted just before a bus-master clear or an FLR was refused or dropped, because it was judged against the function state when it was applied.
     - high
     - Requests are judged at acceptance, and the teardown waits until the requests accepted before it have been applied.
     - ``test_doorbell_before_bme_clear``
     - passes
   * - U5
     - A failed descriptor, and one that a halt discards, kept issuing requests to the end of the copy.
     - high
     - The request ends and queue halts that bsp_queue already receives also reach the scheduler contexts, which stop the descriptor. A failure notice also stops every descriptor of the same queue and direction that the contexts hold or take later. A failed data read is named by queue and status as soon as its first failing completion is taken or it times out, ahead of its done, and a descriptor held at that notice ends with the read's status so that the failed descriptor's record keeps it. A discarded descriptor of the other direction stops at the halt.
     - ``test_failed_descriptor_stops``, ``test_failed_descriptor_stops_discarded``, sched unit ``fail_stop``, ``fail_queue_stop``, ``read_fail_queue_stop`` and ``halt_stop``, cpl unit ``cpl_completion_errors`` and ``cpl_timeout_quarantine``
     - passes
   * - U6
     - At full size m_axi_rready_o stayed low while RQ took no headers, because a request with all its beats could not leave the read stage.
     - high
     - A read starts only while the emit FIFO can take every request between read start and emit.
     - ``test_axi_rready_rq_stall``
     - passes, low for at most 1 cycle
   * - U7
     - FLR done grew with the number of descriptors held by all functions in teardown (1,608 cycles after a PF FLR).
     - high
     - A torn-down function's slots are freed as a group once none is retiring or in flight.
     - ``test_flr_pf_many_held``, ``test_flr_all_vfs_held``
     - passes (265 and at most 208 cycles)
   * - U8
     - Every level 0 table pointer was placed in an even set of the 4 KiB cache, beside the leaf of its region's first page, and functions whose pages lay 1 MiB apart put those pages in the same few sets.
     - medium
     - Leaves and pointers are placed by a fold of the whole page or region number and a function term that keeps functions at the same IOVA, or a power of two apart, in different sets.
     - xlat unit ``pointer_sets`` and ``stride_sets``, ``test_throughput_4k_leaves``, ``test_throughput_4k_leaves_stride``
     - passes. ``test_throughput_4k_leaves_stride`` gave 28.7% H2D and 21.2% D2H with pointers in the set of their first leaf and the earlier function term
   * - U9
     - A cached lookup waited for a lookup slot behind other functions' misses, so a 256-byte copy took over 8,500 cycles while 63 functions walked.
     - high
     - Lookups that hit are answered without a slot, and bsp_queue looks a ring up before it takes a fetch entry, with a lookup entry of each function's own beside 16 shared ones, so other functions' walks never hold the entries of a function whose ring is cached.
     - ``test_small_copy_walks_elsewhere``
     - passes (1,728 cycles)
   * - U10
     - A valid level 0 entry with bit 3 clear faulted, so tables written as specified faulted every copy.
     - high
     - Every valid level 0 entry is a 4 KiB leaf for the fault checks, the descend test and the group fill.
     - ``test_xlat_level0_no_leaf_bit``, xlat unit
     - passes
   * - U11
     - The fault of a refused CQ write or a dropped doorbell reached the status and the log after the next CQ request.
     - medium
     - The fault unit holds a register access while a fault of an earlier register write is on its way.
     - ``test_fault_order_next_request``
     - passes
   * - U12
     - MG_INV_ADDR bits [11:0] read back as written, a VF's refused BAR 2 read completed as the PF, CRS was recorded as CA, and FK_MMIO outside the queue registers named a queue.
     - low
     - Each field is corrected as the specification states it.
     - ``test_inv_addr_low_bits``, ``test_vf_bar2_refused_func``, ``test_cpl_crs_status``, ``test_mmio_fault_queue_field``
     - passes
   * - U13
     - The assertion SlotBusyCount fired after a reset held for one clock edge.
     - low
     - The assertion compares with a delayed copy of the working set that is reset with the count.
     - ``test_reset_one_edge``
     - passes
   * - U14
     - The reset release was never timed: the constraints gave rst_ni a false path to every flop.
     - medium
     - The release passes through a synchronizer inside the block, and only the synchronizer's clear pins keep the false path.
     - ``make pnr``
     - bsp_regs alone, at the reduced size and with its rst_ni timed from the port delays, reached global routing with positive setup and hold slack. The top level has not been placed
   * - U15
     - The macro-tile configuration that is taped out was never linted, elaborated or simulated.
     - medium
     - make lint and make elab check it, and make test runs a short list on a testbench built on it.
     - ``make lint``, ``make elab``, ``make test`` (macros suite)
     - passes
   * - U16
     - While the walkers were saturated, one function could wait without bound for a walker or a lookup place, and two queues got no record for 100,000 cycles.
     - high
     - Walkers and owed lookup places go to waiting flows (one function's reads or its writes) by start-time fair queueing on the functions' weights, so a waiting flow f waits for at most floor(s_f / s_g) + 1 walks of each other flow g, where s is the rise of a flow's tag per walk. A leaf used more than once, such as a ring page, is kept over leaves used once.
     - xlat unit ``streams``, ``weighted_turns`` and ``reused_kept``, ``test_throughput_translation_misses_spread``, ``test_quiet_function_noisy_walks``
     - the order holds (assertions LookupTurnOrder, LookupTagNear and LookupPlaceOrder). The spread test reaches 89.7% H2D and 90.8% D2H against 90% and is a known issue
   * - U17
     - A D2H request split at a device 4 KiB boundary took its first burst's read data only after its second AR, so a subordinate that holds ARREADY while it returns data stopped the D2H path.
     - high
     - A request enters the read stage once its first burst's address is accepted.
     - ``test_d2h_split_ar_held``
     - passes
   * - U18
     - A torn-down function's lines waited in the W queue behind other functions' held beats, so FLR done came thousands of cycles late.
     - high
     - The lines are freed at once, the burst's remaining beats go out with WSTRB zero, and the job retires without waiting for other functions' writes.
     - ``test_flr_write_behind_held_w``, ``test_bme_clear_write_behind_held_w``, cpl unit ``cpl_teardown_flush_stalled_w``
     - passes
   * - U19
     - A completion with a reserved status was taken as CA.
     - low
     - It is dropped as unexpected and the read keeps waiting.
     - ``test_cpl_reserved_status_data``, ``test_cpl_reserved_status_fetch``, cpl unit ``cpl_reserved_status``
     - passes
   * - U20
     - A descriptor behind a failed one in the same queue kept issuing until the queue halted.
     - medium
     - A failure notice also stops the later descriptors of the same queue and direction, and a torn-down function's unanswered lookup no longer holds its context. The completion intake gives the notice of a failed data read at its first failing completion, because the read's done waits for its tag to return and that tag can already carry the next read of the queue.
     - ``test_failed_descriptor_stops_discarded``, sched unit ``fail_queue_stop``, ``read_fail_queue_stop`` and ``teardown_xlat_held``
     - passes
