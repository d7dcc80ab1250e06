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
| `make lint` | Verilator `-Wall` and slang on the full-size and reduced-size builds |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make test` | Unit testbenches and the top-level testbench against the reference model |
| `make model` | Murphi models of the tag lifecycle and the invalidation pipeline (needs `rumur`) |
| `make synth` | ASAP7 synthesis and timing at the slow corner |
| `make synth-stat` | Cells and flop bits per unit from a generic Yosys pass |
| `make coverage` | Line, branch and cover point coverage of the top-level tests against 90% |
| `make formal` | SymbiYosys proofs at the reduced sizes (`FORMAL_CI=1` for the CI set) |
| `make mutants` | Planted faults of dv/mutants.tsv, each on a copy of the tree (`MUTANT_UNITS` for some units) |
| `make random` | More seeds of the mixed random test than CI runs (`RANDOM_SEEDS`) |

The test command used by CI is `make test`, after `make lint` and `make elab`, with coverage, the CI proofs and the
mutants of bsp_cpl, bsp_sched and bsp_xlat beside it.

## Measured results

Figures come from the top-level tests that `make test` runs (seed 1), with the host model answering after 600 cycles and
returning at most 15 completion beats in 16, MPS 256 and MRRS 512. A figure that misses its target is also in the
known-issues list below.

| Target | Requirement | Measured | Test |
| --- | --- | --- | --- |
| H2D rate, 64 functions copying 4 KiB blocks, both directions | at least 90% of 512 bits x 480 MHz | 91.0% | `test_throughput_both_directions` |
| D2H rate, same run | at least 90% | 93.6% | `test_throughput_both_directions` |
| Both directions at weight 1 on every function | at least 90% each | 90.9% H2D, 93.4% D2H | `test_throughput_weight_one` |
| Both directions with every 4 KiB copy on a page not yet cached | at least 90% each | 31.5% H2D, 27.1% D2H (misses) | `test_throughput_translation_misses` |
| H2D rate with host and device offsets that differ mod 64 | 88.9% ceiling | 89.6% | `test_throughput_misaligned` |
| Read share, weights 1 to 8, non-zero minimums, every 65,536-cycle window | within 5% of the weighted share | 2.50% worst deviation | `test_fairness_weights_with_minimums` |
| Write share, same, D2H only | within 5% | 2.02% worst deviation | `test_fairness_writes` |
| Read and write shares with both directions backlogged, windows every 4,096 cycles over 307,200 cycles | within 5% | reads 2.38%, writes 100.00% (misses) | `test_fairness_sliding_windows` |
| 256-byte copy on the 64th function while 63 run 1 MiB copies, translations cached | within 3,000 cycles | 1,391 and 1,389 cycles | `test_small_copy_latency_fetch_drop`, `test_small_copy_latency_faulting_ring` |
| FLR done after the VF's last completion or timeout, four VFs together | within 600 cycles | 146 cycles | `test_flr_several_vfs` |
| FLR done with a stale table walk in flight | within 600 cycles | 146 cycles after the request, 454 cycles before the walk's completion | `test_flr_stale_walk` |
| FLR done while 8 functions fill the completion buffer under AXI backpressure | within 600 cycles | 53 cycles | `test_flr_behind_other_drain` |
| FLR of all 63 VFs at once while the PF copies both ways: FLR done, and the PF's share | within 600 cycles, at least 95% | every FLR done within 146 cycles, PF at 97.6% (reads) and 99.9% (writes) | `test_flr_all_vfs_pf_traffic` |
| Other functions' share during one VF's FLR, weights 1 to 8 | at least 95% | reads 98.8%, writes 57.8% (misses) | `test_flr_share` |
| Other functions' share while one VF overflows the fault log | at least 95% | 99.3% to 100% | `test_fault_storm_share` |

Synthesis (`make synth`) has not produced a full-size netlist. The second attempt, on the tree with bsp_msix_msg,
bsp_queue_flags, bsp_queue_track and bsp_sched_quota restructured, was still in ABC after 175 minutes, 55 of them on
bsp_queue_state, so the under-an-hour target is missed (see the known issues). Run alone from the same configuration and constraints,
bsp_queue_track (45,495 cells) has +396 ps, bsp_queue_flags (93,789) +656 ps, bsp_sched_quota (39,984) +359 ps,
bsp_xlat (204,226) +74 ps, bsp_func (85,924) +162 ps, bsp_wr (68,411) +534 ps and bsp_regs (12,701) +594 ps of setup
slack at the slow corner before placement, and bsp_msix (86,296) misses by 438 ps. The details are in
`doc/synthesis.rst`.

## Verification

The top-level testbench (dv/tb, dv/tests) drives bsp_ep through bus-functional models of the controller's streams,
the sideband and an AXI4 memory with random backpressure. The host model splits completions at the 64-byte RCB,
reorders them across tags and injects UR, CA, poison and drops. A transaction-level reference model
(dv/model/bsp_ref_pkg.sv), written from `doc/interface.rst`, predicts memory bytes, records, interrupts and faults.
bsp_cpl, bsp_sched and bsp_xlat also have unit testbenches (dv/unit). Assertions are on in every run, and the
concurrent SVA forms of the formal properties (formal/sby/sva.f) are bound into the top-level testbench.

| Check | Command | In CI | Result |
| --- | --- | --- | --- |
| Lint, full and reduced size | `make lint` | yes | clean |
| Elaboration | `make elab` | yes | clean |
| Unit and top-level tests | `make test` | yes | all pass except the known issues below |
| Line, branch and cover point coverage of the top-level tests | `make coverage` | yes, from the `make test` build | 98.8% of lines, 97.1% of branches, 7 of 9 cover points (two listed as known issues in dv/coverage_known_misses.txt) |
| SymbiYosys proofs, CI set | `make formal FORMAL_CI=1` | yes | barrier unbounded, tag pool to depth 18, line pool to depth 10, three cover tasks: all pass |
| SymbiYosys proofs, full set | `make formal` | no, about 50 minutes | all pass (depths in formal/sby/README.rst) |
| Planted faults of bsp_cpl, bsp_sched and bsp_xlat | `make mutants MUTANT_UNITS="cpl sched xlat"` | yes | the 12 rows of these units all killed; of the other 18 rows, 11 were killed (row 15 by hand) and rows 6 and 25 survived on an earlier tree, and rows 32 and 34 to 37 have not been run |
| Murphi models | `make model` | no | both pass (5 s and 30 s) |
| Mixed random traffic, 100 more seeds | `make random` | no | see below |
| Synthesis | `make synth` | no | see above |

CI builds the top-level testbench once, with coverage, and with every flop and RAM word starting from values chosen
by the seed, so state that is not reset shows up as a failure. It runs the listed tests in four shards beside the
unit testbenches and the CI proofs.

`test_random_mixed` runs four fixed seeds in CI. Each runs more than 200,000 cycles with 8 to 64 functions, random
weights and quotas changed in mid-traffic, copies across 4 KiB and 2 MiB boundaries over mixed leaves, injected
completion and AXI errors, invalidations, FLRs, bus-master clears, NumVFs changes and MSI-X mask changes, with random
backpressure on every port. `make random` runs seeds 101 to 200 (`RANDOM_SEEDS`). The last run of these seeds
covered 101 to 120 only, with the binary of the CI build of this tree: 16 passed and 4 failed (101, 102, 103 and 106,
see the known issues). Seeds 121 to 200 have not been run on it.

## Known issues

- Writes miss their weighted shares when reads and writes run together (`test_fairness_mixed`, 99.92% in the worst
  window; `test_fairness_sliding_windows`, 100.00%), and during one VF's FLR other functions keep only 57.8% of their
  write share (`test_flr_share`). Each queue now holds only its part of its function's slots, and the last 32 shared
  slots are kept for queues below their part, but the shared slots are still not divided between functions, so
  functions that take many early keep them and other functions' D2H queues run dry. Reads stay within 2.4%, and
  writes alone pass (`test_fairness_writes`). After three attempts the write share target is listed here as missed.
- With every 4 KiB copy on a page not yet cached, 64 functions reach 31.5% H2D and 27.1% D2H
  (`test_throughput_translation_misses`). The 1,024-entry leaf cache holds the leaf groups of 128 copies beside the
  table pointers and ring pages, so groups are evicted before their copy reaches them and the eight walkers saturate.
- Table reads that run to the completion timeout can hold every walker, and an MSI-X lookup has no walker of its own,
  so a message that needs a walk can be sent thousands of cycles late. A message slot waiting for its translation has
  no time limit.
- The mixed random test fails on four of the seeds 101 to 120 that CI does not run, none analysed yet. Seed 101
  stalls with three records of f7 queue 0 owed for 60,000 cycles and no queue halted. Seed 102 misses an MSI-X
  message of f16 (see the walker item above). Seed 103 finds the FK_AXI_WR bit missing from f4's fault status. Seed 106
  sees f19 start an AXI write burst after its teardown began, which the specification forbids.
- Two cover points are not reached by any test (dv/coverage_known_misses.txt).
- Planted faults 6 (bsp_wr staging count reset) and 25 (bsp_msix_table vector control) survive their tests, which
  never overflow the D2H staging or make a masking vector-control write the first write to an entry. Rows 32 and 34
  to 37 and the rows outside bsp_cpl, bsp_sched and bsp_xlat are not part of CI yet.
- The specification says in one place that a lookup needing a table read faults while the PF's bus mastering is off,
  and in another that table reads wait. The reference model faults. No test exercises the case.
- The full-size design has not been synthesized or timed. The second `make synth` attempt was still in ABC after 175
  minutes, 55 of them on bsp_queue_state (bsp_msix_msg took 1 minute, 52 in the first attempt), so the run misses its
  hour. bsp_msix misses timing alone by 438 ps on table read paths from its register port and by 107 ps on the event
  scan path, which is not pipelined yet.
- A lone function runs one descriptor per direction at a time, so the PF alone on many queues moves about a third of
  the link rate (34.3% reads, 30.6% writes in `test_flr_all_vfs_pf_traffic`). No target covers it.
