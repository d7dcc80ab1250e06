=========
Synthesis
=========

The block is synthesized whole, at full size, by the stock OpenROAD flow for ASAP7. Yosys reads the RTL through its slang front end, the RAM wrappers place ASAP7 fakeram and fakeregfile macros for every array over 4,096 bits, and OpenSTA then times the gate netlist at the slow corner before placement.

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
     - Cell count, macros by kind and unit, worst and total negative setup slack, failing endpoints by unit with the five worst paths of each, and the worst 20 paths grouped by the unit of their endpoint
   * - ``build/syn/report_paths.txt``
     - The same 20 paths in full, cell by cell
   * - ``build/syn/logs/asap7/bsp_ep/base/1_2_yosys.log``
     - The Yosys log, with the memory table that the flow checks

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
   * - ``REPORT_PATHS``
     - 20
     - Number of paths in the report (environment variable of the script)

Set ``TMPDIR=/tmp`` if you call the flow yourself, because ABC hangs when the temporary folder has a long name. The Makefile sets it.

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
     - 64 in bsp_queue, 24 in bsp_msix, 22 in bsp_cpl, 16 in bsp_xlat, 6 in bsp_sched
   * - ``fakeregfile_64x64``
     - 1R 1W
     - 64 x 64
     - 4 in bsp_sched
   * - ``fakeregfile_32x46``
     - 1R 1W
     - 32 x 46
     - not used

The table gives the count of each macro in the full design, 224 in all. Note that picking by spare bits instead would give 608 macros, most of them 32 x 46 register files with read muxes up to 46 rows deep.

The fakeram macros have one address and no write mask, so a read and a write can never share a cycle. The fakeregfile macros are driven with every mask bit set. Simulation uses the models in ``rtl/macros`` (``rtl/macros.f``), which return the read data one cycle after the address, as the wrappers do in flip-flops.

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

The reset ``rst_ni`` has a false path. It is asserted asynchronously, and its release is synchronized to the clock by the integrating chip, which also checks its recovery and removal. Before placement the reset nets are not buffered, so the report checks setup on data pins only and leaves recovery and removal checks off.

Results
=======

The full-size run did not finish. It was stopped after 61 minutes, with ABC still mapping the 28th of several hundred kept modules. The units were then synthesized one at a time from the same configuration and constraints, each unit as the top, with the flow arguments that ``make synth SYN_UNITS="wr regs"`` passes and a snapshot of the RTL as ``BSP_FILE_LIST``. Each unit port then carries the port budgets of the constraint table, so paths between units are not timed. The figures come from ``scripts/synth_report.sh`` on each unit netlist, and ``bsp_wr`` was synthesized before the wrappers picked kinds by footprint.

.. list-table::
   :header-rows: 1
   :widths: 20 15 15 20 15 15

   * - Unit
     - Cells
     - Macros
     - Worst setup slack (ps)
     - Failing endpoints
     - Synthesis time
   * - ``bsp_wr``
     - 64259
     - 4
     - 493
     - 0
     - 2:42.88 min
   * - ``bsp_regs``
     - 12600
     - 0
     - 559
     - 0
     - 1:07.53 min

Every run needed ``SYNTH_MEMORY_MAX_BITS=8192`` on the command line, because ``bsp_cpl_tags`` holds a 6,144-bit and a 4,864-bit array in flip-flops outside the RAM wrappers and the flow refuses both. ``make synth`` fails at that check until the arrays move behind the wrappers or are split below 4,096 bits.

The following were not run to the end: the full design, ``bsp_queue`` (stopped after 49 minutes in ABC on ``bsp_queue_state``), ``bsp_sched`` (stopped in ABC), ``bsp_msix`` and ``bsp_func`` (stopped in ABC on the unit top module), and ``bsp_xlat`` and ``bsp_cpl`` (not started). Also not run are timing at the fast corner and every step after synthesis (floorplan, placement, clock tree, routing). Hold slack is not meaningful before the clock tree is built.
