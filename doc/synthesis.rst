=========
Synthesis
=========

The block is synthesized whole, at full size, by the stock OpenROAD flow for ASAP7. Yosys reads the RTL through its slang front end and keeps one module per instance, the RAM wrappers place ASAP7 fakeram and fakeregfile macros for every array over 4,096 bits, and OpenSTA then times the gate netlist at the slow corner before placement.

Running it
==========

You need the flow at ``$FLOW_HOME`` and the tools on ``PATH``. From the top of the repository, run::

   make synth

The target runs the flow's ``synth`` step in ``build/syn`` with the configuration in ``syn/config.mk`` and the constraints in ``syn/constraints.sdc``, and then ``scripts/synth_report.sh``, which times the netlist and writes these files:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - File
     - Contents
   * - ``build/syn/report.txt``
     - Cell count, cells and registers by unit, macros by kind and unit, worst and total negative setup slack, failing endpoints by unit with the five worst paths of each, and the worst 20 paths grouped by the unit of their endpoint
   * - ``build/syn/report_paths.txt``
     - The same 20 paths in full, cell by cell
   * - ``build/syn/logs/asap7/bsp_ep/base/1_2_yosys.log``
     - The Yosys log, with the memory table that the flow checks

To find where the logic is before you start a full run, run::

   make synth-stat

It runs a generic Yosys pass (``syn/stat.tcl``) that stops before technology mapping and then ``scripts/synth_stat.py``, which prints bit-level cells, flop bits, inferred memory bits and macros for each unit, the 25 largest modules and every inferred memory. The results are in ``build/syn-stat/stat.txt``. Cells here are Yosys gates (``$_AND_``, ``$_MUX_`` and so on) and single-bit flops, so they outnumber the cells of the mapped netlist.

The following variables can be set on the make command line:

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Variable
     - Default
     - Use
   * - ``BSP_FILE_LIST``
     - ``rtl/bsp_ep.f``
     - File list to synthesize, for example a snapshot of the tree
   * - ``SYN_CORES``
     - 4
     - Cores given to the flow
   * - ``SYN_UNITS``
     - empty
     - Units to synthesize one at a time, each as the top (for example ``"wr regs"``), with results in ``build/syn/<unit>``
   * - ``SYN_WORK``
     - ``build/syn``
     - Folder of the flow's results
   * - ``STAT_WORK``
     - ``build/syn-stat``
     - Folder of ``make synth-stat``
   * - ``STAT_DEFINES``
     - empty
     - Extra defines for ``make synth-stat``, for example ``-DBSP_SMALL``
   * - ``STAT_TOP``
     - ``bsp_ep``
     - Module that ``make synth-stat`` takes as the top, for example ``bsp_queue_track``
   * - ``REPORT_PATHS``
     - 20
     - Number of paths in the report (environment variable of the script)

Set ``TMPDIR=/tmp`` if you call the flow yourself, because ABC hangs when the temporary folder has a long name. The Makefile sets it.

Logic by unit
=============

The table gives the generic pass of ``make synth-stat`` on the full-size RTL, before the restructuring described below it. It took 70 minutes and 4.9 GB on a shared machine. Most of the time went to Yosys ``opt_expr`` and ``opt_clean``, which scale with the cell count, so the size of bsp_queue and bsp_sched also sets the run time of ``make synth``.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 10

   * - Unit
     - Cells
     - Flop bits
     - Memory bits in flops
     - Macros
   * - bsp_queue
     - 429,795
     - 40,685
     - 2,018
     - 84
   * - bsp_sched
     - 288,694
     - 25,990
     - 1,596
     - 10
   * - bsp_xlat
     - 184,442
     - 26,077
     - 8,800
     - 16
   * - bsp_cpl
     - 169,984
     - 49,464
     - 40,920
     - 88
   * - bsp_msix
     - 142,204
     - 8,037
     - 2,192
     - 24
   * - bsp_func
     - 78,519
     - 9,604
     - 1,984
     - 0
   * - bsp_wr
     - 38,391
     - 7,760
     - 5,603
     - 4
   * - bsp_regs
     - 5,612
     - 2,072
     - 1,688
     - 0
   * - Total
     - 1,337,647
     - 169,689
     - 64,801
     - 226

The largest single modules were these. Each row counts the module's own cells without its submodules.

.. list-table::
   :header-rows: 1
   :widths: 30 12 12 46

   * - Module
     - Cells
     - Flop bits
     - What is large
   * - bsp_queue_state
     - 206,960
     - 16,869
     - Per-queue flags kept as 1,024-bit vectors, with 47 muxes and 15 ANDs of 1,024 bits
   * - bsp_msix
     - 123,491
     - 5,720
     - Pending and mask vectors of 64 x 16 bits, with 19 muxes and 17 ORs of 1,024 bits
   * - bsp_sched_quota
     - 95,362
     - 3,596
     - Tag and line counters per function, 15,778 adder bits
   * - bsp_queue_track
     - 73,132
     - 6,268
     - Four muxes of 4,096 bits and eleven of 512 bits
   * - bsp_cpl_tags
     - 62,558
     - 12,544
     - The 6,144-bit and 4,864-bit tag tables with several ports, then inferred as memories
   * - bsp_xlat_leaf
     - 55,246
     - 2,446
     - Per-function entry counts, each updated by a chain of eight subtractions
   * - bsp_func
     - 54,955
     - 7,576
     - Fault status set by nine sources in one cycle, and the aperture table
   * - bsp_sched_drr (each of two)
     - 47,025
     - 1,352
     - Deficit counters per function, 9,030 adder bits
   * - bsp_xlat_assoc (each of two)
     - 36,483
     - 2,182
     - 64-entry key compare, range compare for invalidation and the fill's entry count

The modules below were restructured after this pass. Each figure is the total of the module and its submodules from ``make synth-stat STAT_TOP=<module>``, once on the committed RTL (before) and once on the restructured RTL (after).

.. list-table::
   :header-rows: 1
   :widths: 18 52 15 15

   * - Module
     - Change
     - Before (cells, flop bits)
     - After (cells, flop bits)
   * - bsp_msix_msg
     - Each message slot keeps the mask bit of its own vector and follows the table's mask writes, instead of indexing the 1,024-bit vector mask. A held message returns to its pending bit through one registered port a cycle, instead of a 1,024-bit vector written by all 16 slots.
     - 90,069 / 2,208
     - 28,138 / 2,235
   * - bsp_queue_track
     - The per-slot flops are written through predecoded slot enables and read through the same decoded lines. The status of a slot is kept as a 4-bit code.
     - 73,624 / 6,280
     - 47,998 / 4,232
   * - bsp_queue_flags
     - Each queue's flags are one flop group with a process of its own, written through predecoded queue enables.
     - 167,702 / 15,458
     - 113,860 / 15,458
   * - bsp_queue_state
     - The slot list flops are written through predecoded slot enables. The figures include bsp_queue_flags, bsp_queue_op and bsp_queue_pick.
     - 229,450 / 17,468
     - 176,471 / 17,468
   * - bsp_sched_quota
     - Returns are summed per release port instead of per function. Each counter takes one wide add of a narrow signed step, and the line checks compare the 4-bit need with the room left below each limit.
     - 95,362 / 3,596
     - 60,592 / 3,148
   * - bsp_msix
     - The unit, with bsp_msix_msg as above.
     - 142,366 / 8,037
     - 82,595 / 8,064
   * - bsp_xlat_leaf
     - Removed ways are decoded to their functions and counted first, so each function's count takes one add and one subtract
     - 55,286
     - 26,934
   * - bsp_xlat_assoc
     - A coarse entry is compared for invalidation as the span of fine tags it covers, so one pair of comparators serves both kinds
     - 41,860
     - 39,300

The bsp_xlat figures are bit-level cells of the module alone from an earlier generic pass, without flop bits.

Holding a masked message through one port means that when several ready messages become masked in the same cycle, their slots free one a cycle, lowest slot first. A held slot is never sent, because the mask is checked again in every cycle it waits. A new message is never masked when its slot is taken, because every path that allocates a slot checks the vector mask first, so the slot's copy starts clear unless a mask write to the same vector lands in that cycle.

RAM macros
==========

``bsp_ram_1p`` and ``bsp_ram_1r1w`` keep arrays of 4,096 bits or fewer in flip-flops. When ``BSP_ASAP7_MACROS`` is defined, as ``syn/config.mk`` does, a larger array is built from tiles of one macro kind. The wrapper picks the kind with the smallest total footprint, counting each macro with a 2 um halo on every side, and places ``ceil(Depth / words)`` rows of ``ceil(Width / bits)`` tiles, decodes the row from the upper address bits and selects the read row with the row of the last read. The flow sees the macros as black boxes from their Liberty views.

.. list-table::
   :header-rows: 1
   :widths: 25 15 20 40

   * - Macro
     - Ports
     - Words x bits
     - Used by
   * - ``fakeram7_256x256``
     - 1 RW
     - 256 x 256
     - not used
   * - ``fakeram7_64x256``
     - 1 RW
     - 64 x 256
     - 4 in bsp_wr
   * - ``fakeram7_128x64``
     - 1 RW
     - 128 x 64
     - not used
   * - ``fakeram7_256x32``
     - 1 RW
     - 256 x 32
     - 64 in bsp_cpl (completion buffer lanes)
   * - ``fakeram7_256x34``
     - 1 RW
     - 256 x 34
     - 20 in bsp_queue (queue state)
   * - ``fakeram7_2048x39``
     - 1 RW
     - 2048 x 39
     - not used
   * - ``fakeregfile_128x64``
     - 1R 1W
     - 128 x 64
     - 64 in bsp_queue, 24 in bsp_msix, 24 in bsp_cpl, 16 in bsp_xlat, 6 in bsp_sched
   * - ``fakeregfile_64x64``
     - 1R 1W
     - 64 x 64
     - 4 in bsp_sched
   * - ``fakeregfile_32x46``
     - 1R 1W
     - 32 x 46
     - not used

The table gives the count of each macro in the full design, 226 in all, as ``make synth-stat`` counted them. Note that picking by spare bits instead would give 608 macros, most of them 32 x 46 register files with read muxes up to 46 rows deep.

The fakeram macros have one address and no write mask, so a read and a write can never share a cycle. The fakeregfile macros are driven with every mask bit set. Simulation uses the models in ``rtl/macros`` (``rtl/macros.f``), which return the read data one cycle after the address, as the wrappers do in flip-flops. The macro configuration is selected by the ``BSP_ASAP7_MACROS`` define. ``make lint`` and ``make elab`` check it beside the flip-flop build, and ``make test`` builds a second testbench on it and runs the tests listed in ``dv/tests/list_macros.txt``.

Constraints
===========

Every port is timed against the one clock, ``core_clk`` on ``clk_i``. Units are picoseconds.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Constraint
     - Value
     - Applies to
   * - Clock period
     - 2,083
     - ``clk_i`` (480 MHz)
   * - Clock uncertainty
     - 50
     - ``core_clk``
   * - Input delay, maximum
     - 600
     - every input but ``clk_i``
   * - Input delay, minimum
     - 50
     - every input but ``clk_i``
   * - Output delay, maximum
     - 600
     - every output
   * - Output delay, minimum
     - 50
     - every output
   * - Output load
     - 5 fF
     - every output
   * - Input driver
     - ``BUFx4_ASAP7_75t_R``
     - every data input

The reset ``rst_ni`` reaches only the two flops of the reset synchronizer ``u_rst_sync``, and it has a false path because the synchronizer exists to take a release at any time. The synchronized reset that leaves it is an ordinary timed net, so recovery and removal to every flop it clears are checked after placement, where the reset tree is buffered. Before placement that net is not buffered, so the synthesis report checks setup on data pins only and leaves recovery and removal checks off. A unit synthesized alone has no synchronizer, and the constraints then time its ``rst_ni`` from the port delays like a data input.

Results
=======

Full size
---------

``make synth`` has not yet produced a full-size netlist, so no full-size cell count or slack exists. Two full-size attempts were made with the flow arguments of ``make synth`` on a snapshot of the tree and the default memory limit of 4,096 bits. Both passed the flow's memory check. ABC maps the kept modules one at a time in name order, and the table gives the time each module spent in ABC.

In the first attempt Yosys read the design in 1 minute, reached the memory check after 10 minutes and began ABC after 35 minutes. It was stopped after 130 minutes, still in bsp_queue_track, with bsp_sched, bsp_wr and bsp_xlat ahead of it. bsp_msix_msg then checked all 16 of its message slots against the 1,024-bit vector mask in every cycle, and bsp_queue_track wrote 4,096 bits of status through four indexed ports.

The second attempt ran on the restructured RTL, started at 19:00 UTC on a machine loaded with 12 to 18 jobs on its 8 cores. Yosys read the design in 6 minutes and began ABC after 80 minutes. At 21:55 UTC, 175 minutes after it started, it had spent 55 minutes in ABC on bsp_queue_state, with bsp_queue_track, bsp_sched, bsp_wr and bsp_xlat still ahead of it, so the second attempt also misses the hour. bsp_queue_state, which took 2 minutes in the first attempt, is the next module to shrink.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Module
     - First attempt (minutes)
     - Second attempt (minutes)
   * - Every module before bsp_func, all of bsp_cpl among them
     - 13
     - 14
   * - bsp_func and bsp_func_log
     - 5
     - 6
   * - bsp_msix and bsp_msix_event
     - 2
     - 4
   * - bsp_msix_msg
     - 52
     - 1
   * - bsp_msix_table
     - 1
     - 1
   * - bsp_queue_fetch
     - 2
     - 2
   * - bsp_queue_flags
     - 10
     - 5
   * - bsp_queue_handoff
     - not recorded
     - 4
   * - bsp_queue_op
     - 4
     - under 1
   * - bsp_queue_pick
     - not recorded
     - 1
   * - bsp_queue_retire and bsp_queue_slots
     - not recorded
     - 3
   * - bsp_queue_state
     - 2
     - over 55, still running
   * - bsp_queue_track
     - not finished after 60
     - not reached

The run time is set by the size of the logic. Two flow settings would shorten it. ``ABC_AREA=1`` replaces the five-pass speed script of ABC with one mapping pass, and ``SYNTH_MINIMUM_KEEP_SIZE`` flattens small modules. Neither is used, because neither makes the logic smaller.

Units
-----

Each of the units below was synthesized alone with ``make synth SYN_UNITS=<unit>`` from the live tree, with the unit as the top. Each unit port then carries the port budgets of the constraint table, so paths between units are not timed, and paths through a port are timed against a 600 ps budget on the other side.

.. list-table::
   :header-rows: 1
   :widths: 14 12 10 16 14 14 20

   * - Unit or module
     - Cells
     - Macros
     - Worst setup slack (ps)
     - Failing endpoints
     - Yosys time
     - Worst path
   * - bsp_xlat
     - 319,473
     - 16
     - 85
     - 0
     - not recorded
     - ``u_inv`` epoch to the leaf cache's cap flags
   * - bsp_func
     - 84,381
     - 0
     - 184
     - 0
     - 3:15 min
     - ``reg_req_i`` (port) to a fault log entry
   * - bsp_wr
     - 76,374
     - 4
     - 536
     - 0
     - 1:14 min
     - ``func_teardown_i`` (port) to ``wr_hdr_valid_o`` (port)
   * - bsp_regs
     - 12,701
     - 0
     - 594
     - 0
     - 0:31 min
     - ``cq_i`` (port) to a register
   * - bsp_msix
     - 91,938
     - 24
     - 61
     - 0
     - 3:18 min
     - ``epoch_i`` (port) to ``old_busy_o`` (port)
   * - bsp_cpl_move
     - 33,943
     - 0
     - 231
     - 0
     - 0:29 min
     - ``func_teardown_i`` (port) to ``drop_o`` (port)
   * - bsp_cpl_drain
     - 101,305
     - 4
     - 224
     - 0
     - 1:35 min
     - ``func_teardown_i`` (port) to the ready list pointer of ``u_ready``
   * - bsp_sched_quota
     - 43,676
     - 0
     - 306
     - 0
     - 2:34 min
     - ``line_guarantee_i`` (port) to ``res_ok_o``
   * - bsp_queue_track
     - 45,495
     - 24
     - 396
     - 0
     - 21:13 min
     - ``stage_slot_q`` to ``done_o``
   * - bsp_queue_flags
     - 89,549
     - 0
     - 576
     - 0
     - 3:09 min
     - ``halt_fault_i`` (port) to ``bme_emit_o`` (port)

The bsp_xlat, bsp_func, bsp_msix, bsp_sched_quota and bsp_queue_flags rows come from the RTL of this tree. The bsp_wr, bsp_cpl_move and bsp_cpl_drain rows come from a tree whose RTL of those units is the same as this tree's, and the bsp_regs and bsp_queue_track rows from earlier trees.

In bsp_xlat the worst path ends at the leaf cache's cap flags (``u_lookup/u_leaf/at_cap_q``), with 85 ps, and the walkers' group FIFO to ``req_ready_o`` has 119 ps. These figures come from the RTL in which reads and writes alternate among walker turns of equal tag, with 318,427 cells and 94 ps before that change. It starts at an invalidation epoch and passes the walkers' scope check. The weighted walker turns and lookup places take their lowest tag over the 128 flows in two cycles, and the second cycle, a balanced tree over the sixteen group winners, has 360 ps for the places and 396 ps for the turns. Sharing by weight grew bsp_xlat from 204,226 to 318,427 cells, most of it in ``u_lookup``.

bsp_sched_drr was run alone (``make synth SYN_UNITS=sched_drr``) before and after functions that wait for their next request began to bank quanta. It grew from 32,368 to 38,862 cells. Its worst paths start at the ``stuck_i`` port and run through the round-robin pick, with -505 ps before and -499 ps after to the ``pick_onehot_o`` port and -37 ps before and -47 ps after to ``deficit_q``. These paths carry the 600 ps input delay of the unit constraints, and a port-to-port path carries the 600 ps output delay as well. In bsp_sched, ``stuck_i`` comes from a register of bsp_sched_quota, so these figures do not show the slack of the paths inside the block, and bsp_sched has not been synthesized as a whole unit.

The bsp_queue_track run was made on a machine loaded with about 18 jobs on 8 cores, so its Yosys time is longer than the logic alone explains. bsp_queue_track spent 17 minutes of its run in ABC. Before the restructuring its ABC run did not end within 60 minutes of the first full-size attempt.

In the earlier bsp_msix run, before the message slots kept their IOVA apart from the translated page, the worst path into a flop had +190 ps, from ``func_sb_i`` (port) through the function mask and the direct send into a message slot. The 20 worst paths of this tree's run all end at ports, and its worst path into a flop was not reported. In bsp_wr the worst path into a flop has +591 ps, from ``axi_rvalid_i`` (port) to the emit FIFO.

In bsp_cpl_move the worst path into a flop has +851 ps, from ``func_teardown_i`` (port) to the drop marks of the job queue. The new port ``aw_seq_next_o`` is reached from ``axi_awready_i`` (port) with +473 ps. In the bsp_cpl_drain run, which contains bsp_cpl_move and bsp_cpl_retire, that path goes on through the early-retire marks into ``aw_early_q`` with +773 ps. The worst path into ``aw_early_q`` has +676 ps, from ``func_teardown_i`` through the response queue push, and the worst path into the AWVALID flop has +576 ps.

The following paths were pipelined or shortened in the RTL after a unit run showed them. The before figure is the worst slack of the path in the first run. For bsp_msix, bsp_wr and bsp_cpl_move, both figures come from ``make synth SYN_UNITS=<unit>`` on the tree with the change and on the tree just before it.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Path
     - Before
     - Change
   * - bsp_xlat_assoc fill, from the fill key to the entry RAM write
     - +36 ps, 40 levels, worst of bsp_xlat
     - The own-entry count is taken while the fill is classified and corrected for the one write in between, and the cap is read then. The path is no longer among the 4,000 worst of bsp_xlat.
   * - bsp_msix_table register reads, from the register request to ``u_table/read_valid_q`` and ``reg_rsp_o``
     - -438 ps and -233 ps, worst of bsp_msix
     - A table read registers its entry before the RAM read and its data before the ack, so it is acked three cycles after the request. Reads of the PBA and the PF vector register are acked one cycle later from a register, and bsp_msix_msg offers its table reads from a register. The paths are gone from the bsp_msix run.
   * - bsp_msix_event scan, from the scan function to ``pending_q`` and the message slots
     - -107 ps (716 endpoints) and -97 ps (209 endpoints), 45 levels
     - The scan function's queued event, PF events and pending bits are looked up into a registered candidate. The next cycle checks the candidate against the masks, pending bits, queue and room of that cycle, and skips a candidate whose function acted in the cycle it was looked up. The paths are gone from the bsp_msix run.
   * - bsp_msix_msg hold, from the function mask to the held message's vector
     - -85 ps port to port, 11 failing endpoints, worst of bsp_msix_msg alone
     - The held message is registered before it sets its pending bit, and a scrub of its function in that cycle drops it. The path is gone from the bsp_msix run.
   * - bsp_func_log loss count, from the register request to ``overflow_q``
     - -122 ps, 34 failing endpoints, worst of bsp_func
     - The new faults are ranked twice, for a log with and without a pop in the same cycle, and every saturated sum of the count and a possible number of lost faults is formed ahead. The late pop decode then only selects.
   * - bsp_msix event, from ``event_i`` to the message slots of ``u_msg``
     - -96 ps, 45 failing endpoints, 34 levels, worst of bsp_msix
     - The event is registered at the input of bsp_msix and judged in the next cycle, so every function message starts one cycle later. Each slot's match with the next event and scan functions is registered a cycle ahead, so the slot counts of the two functions need no compare. The worst path from the event register to a slot has +495 ps.
   * - bsp_wr AR valid, from ``func_teardown_i`` to ``axi_arvalid_o``
     - +482 ps port to port. At the top level the lookup sat between the teardown flops of bsp_func and ``m_axi_arvalid_o``.
     - ARVALID leaves a flop. Its next value takes the teardown bit of the next burst's function, formed from the teardown and its start. The flop reaches the port in 154 ps, and the worst path into it has +1,110 ps.
   * - bsp_cpl_move AW valid, from ``func_teardown_i`` to ``axi_awvalid_o``
     - +420 ps port to port. At the top level the lookup sat between the teardown flops of bsp_func and ``m_axi_awvalid_o``.
     - AWVALID leaves a flop. Its next value takes the teardown bit, formed from the teardown and its start, and the early-retire mark from bsp_cpl_retire, both for the address that will be at the head. The address queue no longer uses bsp_fifo, so that the address after the head can be read for the lookup. The flop reaches the port in 150 ps, and the worst path into it has +866 ps, from ``func_teardown_i`` through the start of a job.

Timing exceptions
-----------------

The constraints carry one exception, the false path from ``rst_ni``. Its reason is given under Constraints. No path is relaxed, and the clock is the specified 2,083 ps.

Place and route
---------------

The full-size block is far past 40,000 cells, so ``make pnr`` lays it out unit by unit at the reduced size (``BSP_SMALL``), each unit as the top, from ``syn/config.mk`` and ``syn/constraints.sdc``. It runs the flow to its ``finish`` step in ``build/pnr/<unit>`` and then ``scripts/pnr_check.py``, which fails a unit whose flow stopped, whose detailed routing left DRC violations, or whose worst setup or hold slack over the WC and BC corners is negative. ``PNR_UNITS`` selects units and ``PNR_CORES`` the cores given to the flow.

Only bsp_regs has been run, on a machine loaded with other builds. It reached global routing with 15,710 cells, +343 ps of setup slack and +0.16 ps of hold slack over both corners, with its ``rst_ni`` timed from the port delays. Detailed routing was stopped after 52 minutes with 223 violations left in its second pass, so the unit has no result from the check.

Not run
-------

The following were not run: a full-size netlist and its timing, bsp_queue, bsp_sched and bsp_cpl as whole units after their current restructuring, a full-size ``make synth-stat`` after the restructuring, timing at the fast corner, and every step after synthesis (floorplan, placement, clock tree, routing) for every unit but bsp_regs, which is described above. Hold slack is not meaningful before the clock tree is built. The per-unit table of ``make synth-stat`` predates the restructuring.
