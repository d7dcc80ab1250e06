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

The test command used by CI is `make test`, after `make lint` and `make elab`.

## Measured results

Figures come from the top-level tests that `make test` runs (seed 1), with the host model answering after 600 cycles and
returning at most 15 completion beats in 16, MPS 256 and MRRS 512. A figure that misses its target is also in the
known-issues list below.

| Target | Requirement | Measured | Test |
| --- | --- | --- | --- |
| H2D rate, 64 functions copying 4 KiB blocks, both directions | at least 90% of 512 bits x 480 MHz | 92.4% | `test_throughput_both_directions` |
| D2H rate, same run | at least 90% | 94.3% | `test_throughput_both_directions` |
| H2D rate with host and device offsets that differ mod 64 | 88.9% ceiling | 89.2% | `test_throughput_misaligned` |
| Read share, weights 1 to 8, non-zero minimums, every 65,536-cycle window | within 5% of the weighted share | within 5% in both windows measured, link at 93.8% | `test_fairness_weights_with_minimums` |
| 256-byte copy on one function while 63 run 1 MiB copies, translations cached | within 3,000 cycles | 1,425 and 1,403 cycles | `test_small_copy_latency_fetch_drop`, `test_small_copy_latency_faulting_ring` |
| FLR done after the VF's last completion or timeout, four VFs together | within 600 cycles | 150 cycles | `test_flr_several_vfs` |
| Write share, weights 1 to 8, non-zero minimums, D2H only, every 65,536-cycle window | within 5% of the weighted share | 2.01% worst deviation | `test_fairness_writes` |
| Both directions at weight 1 on every function | at least 90% each | 90.9% H2D, 93.3% D2H | `test_throughput_weight_one` |
| Other functions' share while one VF overflows the fault log | at least 95% | 99.4% to 99.9% | `test_fault_storm_share` |
| FLR done with a stale table walk in flight | within 600 cycles | 612 cycles | `test_flr_stale_walk` |
| FLR done while 8 functions fill the completion buffer under AXI backpressure | within 600 cycles | 53 cycles | `test_flr_behind_other_drain` |

Synthesis (`make synth`) has not produced a full-size netlist yet. A generic Yosys pass (`make synth-stat`) counts
1,337,647 bit-level cells and 169,689 flop bits. Run alone from the same configuration and constraints, bsp_xlat
(204,226 cells) has +74 ps, bsp_func (85,924) +162 ps, bsp_wr (68,411) +534 ps and bsp_regs (12,701) +594 ps of setup
slack at the slow corner before placement. The details are in `doc/synthesis.rst`.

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
| Murphi models | `make model` | no | both pass (5 s and 30 s) |
| SymbiYosys proofs | `make formal` | no, about 45 minutes | barrier unbounded; tag, line and stale-walk properties bounded (depths and the run they come from in formal/sby/README.rst) |
| Planted faults | `make mutants` | no | 30 drawn in dv/mutants.tsv, none run yet |
| Synthesis | `make synth` | no | see above |

## Known issues

- Writes miss their weighted shares when reads and writes run together (`test_fairness_mixed`), because some
  D2H queues hold no descriptors for whole windows. Writes alone pass (`test_fairness_writes`).
- A table walk stale-marked by an FLR's invalidation still holds FLR done until its host read returns, 612 cycles
  in `test_flr_stale_walk`.
- During an FLR, other functions keep 99.0% of their read share but only 0% to 93.5% of their write share
  (`test_flr_share`), from the same descriptor starvation. Before the write DRR fix the test also saw the VF start an
  AXI read after its teardown began.
- `test_fault_log_fields` sees an FK_GATE_DROP entry with queue 0 where the model expects the descriptor's queue, and
  FLR of all 63 VFs under PF traffic fires an RQ handshake assertion in bsp_sched_rq (`test_flr_all_vfs_pf_traffic`).
- With every 4 KiB copy on a new page, 64 functions reach 20.9% H2D and 7.2% D2H
  (`test_throughput_translation_misses`, which also finds 28 queues with no record 100,000 cycles after their
  doorbells). Walks reread the upper levels and nearly every page needs its own leaf walk.
- Coverage is not collected, and formal and mutant runs are not yet part of CI.
- The full-size design has not been synthesized or timed. A first full-size run of `make synth` was stopped after
  130 minutes in ABC (bsp_msix_msg took 52 minutes, bsp_queue_track was still running). Only bsp_xlat, bsp_func,
  bsp_wr and bsp_regs were timed alone (positive slack).
- A single queue keeps one descriptor fetch outstanding, so one function alone on one queue does not reach full rate.
