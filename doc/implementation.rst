Implementation
==============

The block is implemented on ASAP7, the reference flow, at one clock of
333 MHz (``clk``, 3,000 ps) with a synchronous active-low reset (``rst_n``).
Synthesis and layout run unit by unit, because a single unit already holds
tens of thousands of cells. Both are driven from ``mk/syn.mk`` and use only
the files in ``syn/``. Neither target is part of ``make test`` or CI.

You need Yosys with ``read_slang``, OpenSTA (``sta``), OpenROAD and the
OpenROAD flow scripts. Set ``FLOW_HOME`` to the flow's ``flow`` folder, which
holds its ``Makefile`` and the ASAP7 platform. Both targets stop at once when
``FLOW_HOME`` or a tool is missing.

Units and wrappers
------------------

``make synth`` builds the unit tops of ``rtl/sx_ldpc_inline.f``. The top of a
unit is the module in the last file of its file list, and the shared list
``rtl/common/common.f`` is not a unit. Once ``rtl/top/top.f`` is in the list,
the inline top ``sx_ldpc_inline`` is built with the units.

A unit whose ports are interfaces is built through a flat wrapper in
``syn/wrappers/``, named after the unit with ``_flat`` appended. The wrapper
instantiates the interfaces and brings every signal of the unit's modports out
as a port named ``<interface>_<signal>``. A unit without a wrapper is built
as it is, so a new unit with interface ports needs a wrapper before it
synthesizes.

.. list-table::
   :header-rows: 1

   * - Unit
     - Built as
   * - ``sx_job_front``
     - ``sx_job_front_flat``
   * - ``sx_llr_intake``
     - ``sx_llr_intake_flat``
   * - ``sx_rate_recovery``
     - ``sx_rate_recovery_flat``
   * - ``sx_harq_combiner``
     - ``sx_harq_combiner_flat``
   * - ``sx_llr_store``
     - ``sx_llr_store_flat``
   * - ``sx_crc_output``
     - ``sx_crc_output_flat``
   * - ``sx_online_test``
     - ``sx_online_test_flat``
   * - ``sx_seq_top``, ``sx_shift_top``, ``sx_np_top``, ``sx_ldpc_inline``
     - the unit itself (flat ports)

The RAM wrappers ``sx_ram_1r1w`` and ``sx_ram_1rw`` instantiate the platform
macros ``fakeregfile_128x64`` and ``fakeram7_64x256`` when
``SX_ASAP7_MACROS`` is defined and an array holds more than 4,096 bits. Both
targets define it. The port names of both macros match the platform's LEF and
Liberty views.

Constraints
-----------

One SDC, ``syn/constraint.sdc``, serves every unit. Inputs arrive 40 % into
the cycle and outputs are sampled 40 % before its end, so a path from a port
to a register, or from a register to a port, has 1,800 ps and a path through
the unit has 600 ps.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - clock ``clk``
     - period 3,000 ps, no uncertainty
   * - input delay, every input except ``clk``
     - maximum 1,200 ps, minimum 150 ps
   * - output delay, every output
     - maximum 1,200 ps, minimum 150 ps
   * - input drive
     - ``BUFx2_ASAP7_75t_R``
   * - output load
     - 4 fF
   * - timing exceptions
     - none

Synthesis
---------

Run::

   make -j2 synth
   make synth UNITS="sx_rate_recovery sx_llr_intake"

Each unit runs as its own make job, so ``-j2`` builds two units at a time.
For every unit, Yosys reads the whole file list with ``read_slang`` and
``-D SX_ASAP7_MACROS``, flattens the design, maps flops and logic to the RVT
cells of the slow corner (SS) with the flow's ABC script at a 3,000 ps target,
and leaves the macros as black boxes. OpenSTA then times the netlist with the
same SDC at the slow corner, without wires. ``rst_n`` is left out of this
estimate only, because the reset is not buffered before placement. Each Yosys
and OpenSTA run is limited to one hour and to ``SYN_MEMORY_GB`` of memory (10
by default).

The reports of a unit are written to ``build/syn/<unit>/``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``synth.log``, ``sta.log``
     - tool logs
   * - ``latches.rpt``
     - latch count after elaboration
   * - ``memories.rpt``
     - every inferred array, its size and whether it is written (RAM) or
       constant (ROM)
   * - ``area.rpt``
     - cell count and area by cell type
   * - ``timing.rpt``
     - the worst path, the worst register-to-register path, worst slack and
       total negative slack
   * - ``summary.txt``
     - the figures of the table below

A unit fails when Yosys or OpenSTA fails, when a latch appears, when a
written array of more than one word and over 4,096 bits is not on a macro, or
when a figure is missing from the reports. ``make synth`` prints a table of every unit at the end and fails if
any unit failed. Slack does not fail ``make synth``, because the estimate has
no buffering of high-fanout nets (see below).

Layout
------

Run::

   make pnr PNR_UNIT=sx_online_test PNR_CORES=3
   make pnr-check PNR_UNIT=sx_online_test

``make pnr`` copies the sources to ``build/syn/pnr/<unit>/src`` and runs the
OpenROAD flow on that copy with ``syn/config.mk`` and ``syn/constraint.sdc``
up to the final report. ``PNR_CORES`` defaults to the number of processors.
``make pnr-check`` then loads the finished design with its extracted
parasitics and writes ``pnr_check.rpt``: the signal nets without wires, the
router's last violation count, and the worst setup and hold slack at the slow
(WC) and fast (BC) corners. The check fails on any unrouted net, any router
DRC violation, any negative slack and any missing figure. ``make pnr`` calls
``make pnr-check`` at the end, and you can also run it alone on a finished
layout.

.. list-table::
   :header-rows: 1

   * - Flow setting
     - Value
   * - front end
     - ``SYNTH_HDL_FRONTEND = slang``, ``SYNTH_ARGS = -noabc``,
       ``-D SX_ASAP7_MACROS``
   * - corners
     - ``CORNER = WC``, ``CORNERS = WC BC``, macro libraries in both
   * - macros
     - ``fakeregfile_128x64`` and ``fakeram7_64x256`` through
       ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, ``MACRO_PLACE_HALO = 2 2``,
       ``GDS_ALLOW_EMPTY = fake.*``
   * - floorplan
     - ``CORE_UTILIZATION = 35``, ``PLACE_DENSITY = 0.55``
   * - memories
     - ``SYNTH_MEMORY_MAX_BITS = 262144``
   * - adders
     - ``ADDER_MAP_FILE`` empty

The flow counts a constant table against ``SYNTH_MEMORY_MAX_BITS`` although
it maps to gates, so the limit is raised to admit the tables. ``make synth``
still refuses a written array over 4,096 bits that is not on a macro. Run
``make synth`` on a unit before its layout, because the flow alone no longer
catches such an array.

Results
-------

Synthesis
~~~~~~~~~

The figures below were measured by ``make -j2 synth`` on the file list as it
stood when the run started. Cells, flops and area are those of the mapped
netlist, with the macros counted in the area. The worst path is the one with
the least slack, with its arrival time including the 1,200 ps input delay
where it starts at a port. The register-to-register slack leaves the ports
out.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - ROM bits
     - Area (µm²)
     - Worst path arrival (ps)
     - Worst slack (ps)
     - Register slack (ps)
   * - ``sx_llr_intake``
     - 73,082
     - 11,934
     - 0
     - 0
     - 9,930
     - 369.3
     - 1,430.7
     - 2,021.3
   * - ``sx_rate_recovery``
     - 63,698
     - 7,472
     - 64
     - 0
     - 25,686
     - 1,016.4
     - 783.6
     - 1,859.0
   * - ``sx_llr_store``
     - 95,540
     - 7,685
     - 252
     - 0
     - 79,830
     - 9,363.6
     - -6,413.6
     - -3,031.2
   * - ``sx_seq_top``
     - 56,816
     - 5,692
     - 0
     - 204,832
     - 6,850
     - 1,417.8
     - 382.2
     - 2,189.8
   * - ``sx_shift_top``
     - 284,242
     - 21,065
     - 0
     - 0
     - 34,094
     - 1,878.5
     - 1,102.1
     - 2,308.5
   * - ``sx_online_test``
     - 8,250
     - 1,007
     - 0
     - 22,144
     - 1,055
     - 1,613.6
     - 1,367.3
     - 2,367.6

``sx_online_test`` was measured by ``make synth UNITS=sx_online_test``
before the full run reached it. These units did not pass:

.. list-table::
   :header-rows: 1

   * - Unit
     - Result
   * - ``sx_job_front``, ``sx_np_top``, ``sx_ldpc_inline``
     - fail in ``read_slang``. With ``SX_ASAP7_MACROS`` defined,
       ``sx_ram_1r1w`` selects bits 6 to 0 of an address that is narrower
       than 7 bits when an array over 4,096 bits has fewer than 128 words
       (the job record RAM of the front end has 32 words, the Q RAM 64), and
       ``sx_ram_1rw`` does the same below 64 words. The wrappers must widen
       the address to the tile's address width.
   * - ``sx_harq_combiner``
     - synthesized in 45 minutes to 178,628 cells, 27,803 flops and 36
       macros (33,493 µm²), with a worst slack of -421.9 ps on a path from
       ``ctx_slot`` to ``ctx_ready`` through the unit (2,221.9 ps against
       1,800 ps). It failed the memory check on a one-word array of 6,144
       bits (``u_stage.stage_q``). The check now treats a one-word array as
       a register, and the unit has not been run again since.
   * - ``sx_crc_output``
     - still running when this table was written

The slack figures are an estimate before placement. ABC buffers the nets it
maps, but a net that fans out to macro pins or to many ports is left with its
single driver, so a unit with many macro tiles (``sx_llr_store``) shows paths
of several nanoseconds through one inverter. The layout flow buffers these
nets, so only the layout slack is a timing result.

Layout
~~~~~~

Two layouts were started with ``make pnr PNR_CORES=3``. Neither has passed
``make pnr`` yet, so no unit has a routed and timed layout.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size after the flow's synthesis
     - Result
   * - ``sx_rate_recovery``
     - 63,028 cells and 64 ``fakeregfile_128x64`` macros, 25,655 µm²,
       core 74,262 µm²
     - stopped in detailed placement after 17 minutes of global placement.
       18 instances next to the macros (buffers added by the resizer and
       cells on the macro pins) could not be legalized (DPL-0036).
   * - ``sx_online_test``
     - 8,277 cells, 1,059 µm², core 3,010 µm²
     - placed, clock tree built and globally routed. The flow's
       global-route report gives a worst setup slack of 1,313 ps and no hold
       violation. Detailed routing had 2,888 violations after its first
       iteration and was still running when this was written.

``sx_rate_recovery`` needs its floorplan settings changed before it can be
placed, for example a larger ``MACRO_PLACE_HALO`` together with the matching
halo of the macro power grid, or a larger displacement limit for detailed
placement. Neither has been tried.

Not run
-------

These checks of the layout were not run or have no result:

- No unit has passed ``make pnr``. Routing completion, router DRC and the
  setup and hold slack at the WC and BC corners have not been measured on any
  unit, so the clock target has not been met on a layout.
- ``sx_job_front``, ``sx_np_top`` and ``sx_ldpc_inline`` do not synthesize
  with the macros, so the full-size design has not been synthesized or
  timed.
- The synthesized netlist has not been simulated in Icarus from X, and no
  top-level test has run on it. The platform's Verilog model of
  ``fakeregfile_128x64`` has the ports of a single-port RAM (``addr_in``,
  ``we_in``, ``rd_out``), not those of its LEF and Liberty views, so a
  gate-level simulation needs a model of the macro written for it.
- KLayout DRC, LVS and IR-drop analysis are not part of ``make pnr``. The
  macros have no GDS (``GDS_ALLOW_EMPTY``).
- The macros have one Liberty view, which is used at both corners, so the
  macro timing at the fast corner is that of its only view.
- The SDC has no clock uncertainty and no on-chip variation derate.
- The synthesis estimate is not a timing result (see above), and slack does
  not fail ``make synth``.
