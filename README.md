# bowsprit-ep

bowsprit-ep is the function layer of a PCIe Gen5 x8 SR-IOV endpoint, written in SystemVerilog. It serves one
physical function and 63 virtual functions, each with 16 DMA copy queues. Every function has its own I/O address
translation, device aperture, MSI-X table and share of the 256 read tags and the 64 KiB completion buffer. The block
sits between the PCIe controller's four 512-bit transaction-layer streams and a 512-bit AXI4 manager into on-chip
memory, on one 480 MHz clock.

```
                 +--------------------------------------------------------------+
  CQ  ---------> | bsp_regs ---- register bus ---> queue, xlat, sched, cpl,      |
  CC  <--------- |    |                            msix, func                   |
                 |    v                                                         |
                 | bsp_queue -- work --> bsp_sched -- RQ header/data ---------->| RQ
                 |  (rings,      ^  \      | DRR, quotas, gate                 |
                 |  records)     |   \     v                                   |
                 |    ^     bsp_xlat  \  bsp_wr --- AXI AR/R <------------------| AXI
  RC  ---------> | bsp_cpl (tags, buffer, drain) ---- AXI AW/W/B ------------->|
                 | bsp_msix (tables, PBA)     bsp_func (FLR, faults, apertures)|
  sideband <---> |                                                             |
                 +--------------------------------------------------------------+
```

## Features

- CQ decode by function and BAR, in arrival order, with non-posted credits so doorbells never wait on CC.
- 1,024 queues (16 per function) with descriptor prefetch, in-order retirement, completion records, fences, halt
  and restart.
- Three-level I/O translation with 4 KiB, 2 MiB and 1 GiB leaves, a 1,024-entry 8-way leaf cache, 64-entry large-leaf
  and upper-level caches tagged by function, eight walkers, bypass mode and invalidation with a drain barrier.
- Weighted deficit round robin per direction, tag and line quotas with minimums and a shared pool, reserved walk and
  fetch tags, and a last-moment permission gate on every RQ header.
- Completion reassembly across RCB splits and tags, per-tag timeout with quarantine, byte realignment to AXI bursts.
- D2H path with AXI reads, staging and MWr generation in grant order.
- Per-function MSI-X tables and PBA, FLR and bus-master teardown, fault status and a PF fault log.

The interface, registers and error rules are specified in `doc/interface.rst`. The review findings and the tests
that cover them are in `doc/design_review.rst`. Software sees the block through `sw/include/bsp_regs.h`.

## Using it

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size build, on flops and on macro tiles, and on the reduced-size build |
| `make elab` | Yosys elaboration, on flops and on macro tiles: no latch, loop, undriven or multiply driven net |
| `make test` | Unit testbenches, the top-level testbench against the reference model, and a short list on a testbench built on the macro tiles |
| `make model` | Murphi models of the tag lifecycle and the invalidation pipeline (needs `rumur`) |
| `make synth` | ASAP7 synthesis and timing at the slow corner |
| `make pnr` | Each unit at the reduced size through the OpenROAD flow, then routing, DRC and slack checks (`PNR_UNITS` for some units) |
| `make synth-stat` | Cells and flop bits per unit from a generic Yosys pass |
| `make coverage` | Line, branch and cover point coverage of the top-level tests against 90% |
| `make formal` | SymbiYosys proofs at the reduced sizes (`FORMAL_CI=1` for the CI set) |
| `make mutants` | Planted faults of dv/mutants.tsv, each on a copy of the tree (`MUTANT_UNITS` for some units) |
| `make random` | More seeds of the mixed random test than CI runs (`RANDOM_SEEDS`) |

The test command used by CI is `make test`, after `make lint` and `make elab`, with coverage, the CI proofs and the
mutants of bsp_cpl, bsp_sched and bsp_xlat beside it.

## Measured results

Figures come from the top-level tests that `make test` runs (seed 1, random initial state), with the host model
answering after 600 cycles and returning at most 15 completion beats in 16, MPS 256 and MRRS 512. A figure that
misses its target is also in the known-issues list below.

| Target | Requirement | Measured | Test |
| --- | --- | --- | --- |
| H2D rate, 64 functions copying 4 KiB blocks, both directions | at least 90% of 512 bits x 480 MHz | 90.9% | `test_throughput_both_directions` |
| D2H rate, same run | at least 90% | 94.7% | `test_throughput_both_directions` |
| Both directions at weight 1 on every function | at least 90% each | 90.9% H2D, 94.4% D2H | `test_throughput_weight_one` |
| Both directions with translated rings and data on 4 KiB leaves, six pages per function in one 2 MiB region | at least 90% each | 90.8% H2D, 94.5% D2H | `test_throughput_4k_leaves` |
| Same, each function's six pages 1 MiB above the previous function's | at least 90% each | 90.8% H2D, 94.3% D2H | `test_throughput_4k_leaves_stride` |
| Both directions with every 4 KiB copy on a page not yet cached | at least 90% each | 88.0% H2D, 89.1% D2H (misses) | `test_throughput_translation_misses` |
| Same, each function's streams in gigabyte regions of their own | at least 90% each | 89.7% H2D, 90.8% D2H, and 89.0% to 90.0% H2D and 84.7% to 91.5% D2H on seeds 1 to 8 (means 89.7% and 88.0%) (misses) | `test_throughput_translation_misses_spread` |
| Same, each page mapped just before its copy is posted, three to six copies queued on each stream | at least 90% each | 73.1% H2D, 69.3% D2H (misses) | `test_throughput_pages_mapped_late` |
| Same, one copy queued behind the running one | at least 90% each | 48.1% H2D, 46.9% D2H (misses) | `test_throughput_pages_mapped_one_ahead` |
| H2D rate with host and device offsets that differ mod 64 | 88.9% ceiling | 89.6% | `test_throughput_misaligned` |
| Read share, weights 1 to 8, non-zero minimums, every 65,536-cycle window | within 5% of the weighted share | 2.50% worst deviation | `test_fairness_weights_with_minimums` |
| Write share, same, D2H only | within 5% | 1.67% worst deviation | `test_fairness_writes` |
| Read and write shares with both directions backlogged, aligned windows | within 5% | reads 2.11%, writes 1.87% | `test_fairness_mixed` |
| Read and write shares with both directions backlogged, windows every 4,096 cycles over 307,200 cycles | within 5% | reads 2.39%, writes 1.37% | `test_fairness_sliding_windows` |
| 256-byte copy on the 64th function while 63 run 1 MiB copies, translations cached | within 3,000 cycles | 1,397 and 1,398 cycles | `test_small_copy_latency_fetch_drop`, `test_small_copy_latency_faulting_ring` |
| Same, while the 63 walk to 2 MiB leaves not yet cached | within 3,000 cycles | 1,755 cycles | `test_small_copy_walks_elsewhere` |
| FLR done after the VF's last completion or timeout, four VFs together | within 600 cycles | 146 cycles | `test_flr_several_vfs` |
| FLR done with a stale table walk in flight | within 600 cycles | 146 cycles after the request, 454 cycles before the walk's completion | `test_flr_stale_walk` |
| FLR done while 8 functions fill the completion buffer under AXI backpressure | within 600 cycles | 18 cycles | `test_flr_behind_other_drain` |
| FLR done after a PF FLR with all 64 functions holding descriptors | within 600 cycles | 265 cycles | `test_flr_pf_many_held` |
| FLR done of each of 63 VFs holding descriptors, torn down in one cycle while the PF copies | within 600 cycles | every FLR done within 258 cycles | `test_flr_all_vfs_held` |
| FLR of all 63 VFs at once while the PF copies both ways: FLR done, and the PF's share | within 600 cycles, at least 95% | every FLR done within 146 cycles, PF at 97.4% (reads) and 100.0% (writes) | `test_flr_all_vfs_pf_traffic` |
| Other functions' share during one VF's FLR, weights 1 to 8 | at least 95% | reads 98.5%, writes 98.9% | `test_flr_share` |
| Other functions' share while one VF overflows the fault log | at least 95% | 99.6% to 99.8% | `test_fault_storm_share` |
| m_axi_rready_o with read data waiting while RQ takes no headers or no data for 4,000 cycles | high within 8 cycles | low for at most 0 cycles | `test_axi_rready_rq_stall` |
| m_axi_rready_o with read data waiting while the subordinate holds ARREADY until its data is taken, D2H copies split at device 4 KiB boundaries | high within 8 cycles, every copy done | never low, 16 of 16 records | `test_d2h_split_ar_held` |
| FLR done and bus-master clear while another function's W beats are held ahead of the function's burst | within 600 cycles | 18 and 26 cycles | `test_flr_write_behind_held_w`, `test_bme_clear_write_behind_held_w` |
| Weighted shares, weights 1 to 8, while every block needs a table read | within 5% | 580% reads, 493% writes (misses) | `test_fairness_translation_misses` |
| Same, each page mapped just before its copy is posted | within 5% | 40.9% reads, 40.7% writes (misses) | `test_fairness_pages_mapped_late`, `test_fairness_writes_pages_mapped_late` |
| Same, windows opened once every stream has finished two copies, each stream topped up when it holds two or fewer | within 5% | 2.7% reads, 3.3% writes | `test_fairness_steady_pages_mapped_late`, `test_fairness_writes_steady_pages_mapped_late` |
| First record of every queue while 63 functions miss or fault on every page, and the quiet function's 256-byte copy | within 64,000 cycles, within 3,000 cycles | at most 50,027 cycles, 16,267 cycles (misses) | `test_quiet_function_noisy_walks` |

Synthesis (`make synth`) has not produced a full-size netlist. The second attempt was still in ABC after 175 minutes,
55 of them on bsp_queue_state, so the under-an-hour target is missed (see the known issues). Run alone from the same
configuration and constraints with `make synth SYN_UNITS=<unit>`, bsp_msix (91,938 cells) has +61 ps, bsp_wr
(76,374) +536 ps, bsp_cpl_move (33,943) +231 ps, bsp_cpl_drain (101,305) +224 ps, bsp_queue_track (45,495) +396 ps,
bsp_queue_flags (89,549) +576 ps, bsp_sched_quota (43,676) +306 ps, bsp_xlat (319,473) +85 ps, bsp_func (84,381)
+184 ps and bsp_regs (12,701) +594 ps of setup slack at the slow corner before placement. The bsp_regs and
bsp_queue_track figures come from earlier trees, and the others from RTL that is the same as this tree's. The
weighted walker turns grew bsp_xlat from 204,226 cells, and their first version had -2,800 ps until its lowest-tag
search became a balanced tree. The details are in `doc/synthesis.rst`.

## Verification

The top-level testbench (dv/tb, dv/tests) drives bsp_ep through bus-functional models of the controller's streams,
the sideband and an AXI4 memory with random backpressure, which can also hold ARREADY low while it owes read data.
The host model splits completions at the 64-byte RCB, reorders them across tags, keeps PCIe ordering between posted
writes and later reads, and injects UR, CA, poison, reserved statuses and drops. A transaction-level reference model
(dv/model/bsp_ref_pkg.sv), written from `doc/interface.rst`, predicts memory bytes, records, interrupts, faults and
FLR done. bsp_cpl, bsp_sched and bsp_xlat also have unit testbenches (dv/unit). Assertions are on in every run, and
the concurrent SVA forms of the formal properties (formal/sby/sva.f) are bound into the top-level testbench.

| Check | Command | In CI | Result |
| --- | --- | --- | --- |
| Lint, full size on flops and on macro tiles, reduced size | `make lint` | yes | clean |
| Elaboration, on flops and on macro tiles | `make elab` | yes | clean |
| Unit, top-level and macro-tile tests | `make test` | yes | the top-level list passed 131 tests and the 9 listed known issues failed, the macro-tile list passed 9, and the cpl, sched and xlat unit testbenches passed 29, 33 and 23 |
| Line, branch and cover point coverage of the top-level tests | `make coverage` | yes, from the `make test` build | 98.6% of lines, 97.1% of branches, 9 of 9 cover points |
| SymbiYosys proofs, CI set | `make formal FORMAL_CI=1` | yes | barrier unbounded, tag pool to depth 18, line pool to depth 10, three cover tasks: all pass, in 162 s two at a time |
| SymbiYosys proofs, full set | `make formal` | no, about 40 minutes | all 10 tasks passed in 2,248 s, one at a time (depths, engines and times in formal/sby/README.rst) |
| Planted faults of bsp_cpl, bsp_sched and bsp_xlat | `make mutants MUTANT_UNITS="cpl sched xlat"` | yes | all 12 rows killed |
| Planted faults of the other units | `make mutants MUTANT_UNITS="regs queue wr msix func"` | no, one top-level build a row | see Mutants below |
| Murphi models | `make model` | no | both pass (5 s and 30 s) |
| Mixed random traffic, 100 more seeds | `make random` | no | see the table below |
| Synthesis | `make synth` | no | see above |
| Place and route by unit at the reduced size | `make pnr` | no | not passed, see the known issues |

CI builds the top-level testbench once, with coverage, and with every flop and RAM word starting from values chosen
by the seed, so state that is not reset shows up as a failure. It then runs the listed tests on one worker per core,
longest first by the times in dv/tests/times.txt, beside the unit testbenches, the macro-tile testbench and the CI
proofs. In the CI run of this tree from a fresh clone on the 8-core machine, `.ci/run` took 31 minutes, over the
requirements' half hour: the testbench build took 633 s and the top-level tests 728 s. The stale MSI-X translation
tests and the page-mapping tests take most of the top-level time. Each PASS or FAIL line gives the test's wall time, and the run keeps the times in the build folder for the next run's order.

`test_random_mixed` runs four fixed seeds in CI. Each runs more than 200,000 cycles with 8 to 64 functions, random
weights and quotas changed in mid-traffic, copies across 4 KiB and 2 MiB boundaries over mixed leaves, injected
completion and AXI errors, invalidations, FLRs, bus-master clears, NumVFs changes and MSI-X mask changes, with random
backpressure on every port. `make random` runs seeds 101 to 200 (`RANDOM_SEEDS`) on a testbench build of its own.
Each run so far and each failure it found, with the cause, is listed here:

| Seeds | Tree | Passed | Failed, and what became of it |
| --- | --- | --- | --- |
| 301 to 400 | tree before the banked quanta of waiting functions and the shared test tasks, with the weighted walkers | 100 | none |
| 101 to 200 | tree with the MSI-X address and pool-waiter fixes, before the weighted walkers, the queue restart and ERROR fixes and the lookup timing changes | 100 | none |
| 201 to 300 | previous tree | 99 | 253 (the model matched the one FK_QUEUE_HALT of f22 q0 that the design logged to an optional expectation left by an FLR, and counted the required one from the later bus-master clear missing, fixed in the model, passes now) |
| 101 to 200 | previous tree | 100 | none |
| 101 to 200 | earlier tree, before the read-failure notice, the AXI valid flops and the two fixes named here | 98 | 143 (after NumVFs removed VFs 30 to 58 and restored them, FN_FAULT of f58 still showed FK_QUEUE_HALT, because a removal was taken for a bus-master clear and its halt faults outlived the scrub, fixed in bsp_queue_state and bsp_func, passes now), 151 (21 PF invalidation commands completed and INV_VECTOR got 20 messages, because two commands completing together raised one event, fixed in bsp_xlat_inv and bsp_msix_event, passes now) |
| 101 to 120, 138, 140, 152, 158 | previous tree | 24 | none |
| 101 to 120 | start of the last round of fixes | 16 | 101 (the test's stall check, fixed in the test), 102 (MSI-X wait, fixed in the test), 103 (the model's FK_AXI_WR rule, fixed in the model), 106 (AXI write burst after teardown began, fixed in bsp_cpl) |
| 121 to 137 | start of the last round of fixes | 9 | 121, 123, 126, 127, 128 (MSI-X wait, fixed in the test), 132 (bus-master clear of a queue waiting to restart, rule added to the specification, bsp_queue_flags and the model), 135 (FLR done 1,417 cycles after the request while the function's translation request waited for a lookup slot, fixed in bsp_sched_ctx), 136 (AXI read after teardown began, fixed in bsp_wr) |
| 138 to 164 | with every fix above except bsp_sched_ctx and the slot division | 23 | 138, 140, 152, 158 (FLR done 659 to 1,017 cycles after the last completion or request; all four pass on this tree) |

### Mutants

The planted faults in dv/mutants.tsv are deliberate test bugs that show whether the tests notice a broken design.
Each row changes one line of one unit, gives the old and new text, and names the test that must catch the change.
`make mutants` copies rtl, dv and sw for every row, plants the fault in the copy, builds that copy's testbench and
runs the named test, so the product RTL never contains a fault. A FAIL line, a failed assertion or the testbench's
cycle watchdog counts as a kill. A build error or a wall-clock time-out is an error and never a kill. Add `--record`
to `scripts/mutants.py run` to write each outcome into the table's result column.

| Rows | Units | Result |
| --- | --- | --- |
| 7, 16, 19, 21, 24, 26 to 31, 33 | bsp_cpl, bsp_sched, bsp_xlat | all 12 killed by the unit testbenches, in CI |
| 4, 6, 25, 32, 34, 36, 37 | bsp_func, bsp_wr, bsp_msix, bsp_queue | killed by their named tests on the previous tree, run by hand, not run since |
| 35 | bsp_queue_handoff | waived as equivalent (the reason is in the table) |
| 1, 2, 3, 8, 12, 13, 15, 17, 18, 23 | bsp_regs, bsp_queue, bsp_msix, bsp_func | killed on an earlier tree, not run since |

Row 4 is killed only because Verilator writes past the end of an array for an out-of-range index. In the language the
write is ignored, so the fault is equivalent in RTL terms. The rows outside bsp_cpl, bsp_sched and bsp_xlat are left
out of CI, because each needs its own top-level testbench build. With `TB_OPT=-O0` on the shared machine, a clean
build took 621 s, and rows took 104 s to 459 s to build (ccache reuse depends on the line) and up to 127 s to run.
Run them with `make mutants MUTANT_UNITS="regs queue wr msix func"`.

## Known issues

- With every 4 KiB copy on a page not yet cached, 64 functions reach 88.0% H2D and 89.1% D2H
  (`test_throughput_translation_misses`), and 89.7% H2D and 90.8% D2H when each function's two streams walk
  consecutive new pages in gigabyte regions of their own (`test_throughput_translation_misses_spread`, 89.0% to 90.0%
  H2D and 84.7% to 91.5% D2H on seeds 1 to 8, means 89.7% and 88.0%). In both tests every page is mapped before the
  copies start. The table walks set the rate. In each measured window of 65,536 cycles the seven walkers open to
  copies make about 700 to 730 table reads, about all they can at the host model's latency. About 170 to 250 of the
  reads are of levels 2 and 1, which the 64-entry table-pointer cache does not keep for 128 streams. In the spread
  test, on the tree before reads and writes alternated among walker turns, the walkers moved 1,723 to 1,825 pages a
  window on seeds 1 to 8, 84% to 89% of both directions together, and
  how those pages divide between the two directions varies from window to window. These two figures move by several
  percent with small changes of read scheduling: the
  same tests gave 89.9% and 91.2%, and 89.9% and 88.7%, on the tree with the weighted walkers but without the pool
  waiter rule of the read round. They also rest on the level 0 fill placing the next three valid leaves of each
  table read, so they hold only while the next pages are mapped when their table is read. When each page is mapped
  just before its copy is posted, a level 0 read can place only the pages of copies already queued. With three to
  six copies queued on each stream, 64 functions reach 73.1% H2D and 69.3% D2H
  (`test_throughput_pages_mapped_late`, about 3.5 pages for each level 0 read, and 70.1% to 72.1% H2D and 72.0%
  to 74.0% D2H on seeds 1 to 6 of the tree before the weighted walkers). With one copy queued behind the running
  one, they reach 48.1% H2D and 46.9% D2H (`test_throughput_pages_mapped_one_ahead`, about 2 pages for each level
  0 read, and 47.6% to 48.8% H2D and 47.6% to 48.3% D2H on seeds 1 to 6 of the tree before the weighted walkers).
- When the walkers set the rate, the weighted shares are far from the 5% target. The walkers and the lookup places
  are shared by start-time fair queueing on the weights, so each waiting flow gets walks in proportion to its
  weight, but a weight-1 function moves only one to three pages in a 65,536-cycle window, so a single page is a
  large part of its share. The worst share error is 580% for reads and 493% for writes when every block needs a
  table read of its own (`test_fairness_translation_misses`), and 40.9% and 40.7% in the first windows after the
  start when each page is mapped just before its copy is posted (`test_fairness_pages_mapped_late`,
  `test_fairness_writes_pages_mapped_late`), where the average share of each weight lies between 0.94 and 1.26
  times its weighted share. Once every stream has finished two copies, the same streams are within the target
  (2.7% and 3.3%, `test_fairness_steady_pages_mapped_late`, `test_fairness_writes_steady_pages_mapped_late`),
  because a function that waits for a translation keeps the quanta of the rounds it waits through. That banking
  moved the every-block-misses figures from 336% and 351%, since a weight-1 function moves one or two pages a
  window there and one page more or less changes its error by about 100%. With the walkers given
  in turn without weights the errors were 602%, 610%, 125.0% and 110.7%. Two mends were tried, a weight credit
  and then the fair queueing now in the design, so the target is listed as missed.
- While 63 functions miss or fault on every page, a 256-byte copy on the 64th with its translations cached takes
  16,267 cycles against 3,000 (`test_quiet_function_noisy_walks`). Its leaves are replaced by the other functions'
  fills, and each of its walks waits behind at most floor(s_f / s_g) + 1 walks of every other flow, as Translation
  states, which is more than the one walk of every other function that the turns allowed before the weights
  governed them (7,142 cycles then). On the tree that first had the weighted turns, seeds 1
  to 5 gave 4,344 to 14,970 cycles, against 7,142 to 15,781 cycles before them. The test sets no LEAF_CAP, and a run with caps on the other
  functions was not made.
- A descriptor behind a failed one in the same queue, but copying in the other direction, stops issuing only when
  the queue halts, after the failed descriptor's record. The scheduler cannot tell the ring order of descriptors of
  different directions, because bsp_queue hands them over in two lists. Requests that the scheduler has already
  queued for RQ when a failure or halt is known (up to 8 reads or 4 writes) are still sent.
- A read that waits for the shared pool keeps its turn in the read round only while the room it lacks keeps being
  returned. When no read returns such room for 256 cycles, the round goes on without it, so that functions within
  their MIN are not held up. If that room comes back more slowly than once every 256 cycles, another function
  whose smaller reads fit can take it each time, and the waiting read can be passed for as long as that lasts. No
  test covers this case.
- Queues of one function wait behind the function's own ring walks. In `test_queue_places_shared`, while q0 of f62
  waits for a walk of its ring with table reads answered after 2,000 cycles, 256-byte copies on f62's three queues
  with cached rings take 15,861 cycles to their records. Another function's cached copies beside the same walks
  take 1,364 cycles, within the 3,000-cycle target. No target covers queues of the same function.
- One of the eight walkers is kept for MSI-X lookups, so copies' table reads never delay a message for a walker.
  Messages still share the walkers among themselves, and no bound on message delivery is specified. After the last
  unmask of the mixed random test, up to twelve messages each needed a full walk, and the last arrived about 4,300
  cycles after the unmask.
- The full-size design has not been synthesized or timed. The second `make synth` attempt was still in ABC after 175
  minutes, 55 of them on bsp_queue_state, so the run misses its hour.
- `.ci/run` took 31 minutes on the 8-core machine for this tree, over the half hour that CI aims at. The
  top-level list holds 140 tests.
- `make pnr` has not passed. Its only run, of bsp_regs at the reduced size on a loaded machine, reached global routing
  with 15,710 cells and +343 ps of setup and +0.16 ps of hold slack over both corners, and was stopped
  after 52 minutes of detailed routing with 223 violations left in its second pass. The other seven units have not been
  run, so placement, clock tree, routing, hold and the fast corner are unchecked for them and for the top level. The
  synchronized reset of the top level is timed for recovery and removal only after placement, so it is unchecked too.
  The release checks on the synthesized netlist (one top-level test, and a start from X in Icarus that must leave
  reset with every control output known) have no target yet.
- A lone function runs one descriptor per direction at a time, so the PF alone on many queues moves about a third of
  the link rate (35.9% reads, 30.7% writes in `test_flr_all_vfs_pf_traffic`). No target covers it.
