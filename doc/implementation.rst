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

The flat unit tops ``sx_seq_top``, ``sx_shift_top`` and ``sx_np_top`` are
wrappers for synthesis like those in ``syn/wrappers/``. Their ports carry no
specification beyond the assertions of the checkers bound to the units
inside them. For the array these include the rule that a layer's last phase
2 operation comes at least a cycle after its last phase 1 read
(``a_last_write_after_read``), because the layer's parity report and check
state store read the lanes' slot registers a cycle after that operation. The
sequencer gives a read-only layer's single operation that extra cycle.
``make test-np`` plays a read-only layer whose operation comes in the cycle
of its last read and passes only when this assertion flags it.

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

In the product, every port of a unit or a layout part faces a register on the
same clock tree as the part's own registers. The maximum and minimum delays
of every port, input and output, are therefore counted from the clock pin of
a reference register of the design (the first flip-flop by name, macros
excluded). After clock tree synthesis both delays carry the insertion delay
of the part's own tree at each corner, so the register on the far side of a
port is modelled at the same latency as the part's own registers. A path
from a port to a register, and one from a register to a port, then has
exactly its 1,800 ps, with no margin from the insertion delay. Before clock
tree synthesis, and in ``make synth``, the clocks are ideal and the reference
adds nothing.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - clock ``clk``
     - period 3,000 ps, no uncertainty
   * - input delay, every input except ``clk``
     - maximum 1,200 ps, minimum 150 ps, from the clock pin of the reference
       register
   * - output delay, every output
     - maximum 1,200 ps, minimum 150 ps, from the clock pin of the reference
       register
   * - input drive
     - ``BUFx2_ASAP7_75t_R``
   * - output load
     - 4 fF
   * - timing exceptions
     - none

Synthesis
---------

Run::

   make synth
   make synth UNITS="sx_rate_recovery sx_llr_intake"
   make synth UNIT=sx_ldpc_inline

Plain ``make synth`` synthesizes and times every block of both shipped tops:
the unit tops of ``rtl/sx_ldpc_inline.f``, the inline top ``sx_ldpc_inline``
and the lookaside top ``sx_ldpc_lookaside``. The units that only the
lookaside top holds (``sx_front_ring_regs``, ``sx_front_ring``,
``sx_intake_dma``, ``sx_out_dma`` and ``sx_host_arbiter``) are synthesized and
timed inside it. Each of them gets a row of the summary from its instance in
the stitched netlist, with the worst slack of the endpoints in that instance
and below it, and a missing instance or one with no timed endpoint fails the
row. ``UNITS`` names a subset of the blocks.

The array wrapper ``sx_np_top`` and both tops are synthesized hierarchically
(``SYN_HIER_UNITS``), and the other units are flattened. Flattened, Yosys
0.69 stops on the array and on the inline top with a segmentation fault
(exit 139) in its ``fsm_extract`` pass, whose recursion on the flattened
node-processor array overflows the stack, even one of 1 GB. ``SYN_JOBS`` jobs
run at a time (2 by default), the hierarchical units first. The two tops run
one after the other in a single job (``SYN_ONE_JOB``), because OpenSTA takes
about 7 GB on each of them, while no flattened unit needs more than 1.3 GB.
On a shared machine, give such a run about 10 GB. The summary at the end has
a row for every block and fails if any row failed.

For a flattened unit, Yosys reads the whole file list with ``read_slang`` and
``-D SX_ASAP7_MACROS`` and flattens the design. It then runs the coarse steps
of its ``synth`` script without the ``check`` and ``share`` passes, because
these did not finish within 20 minutes on the full core and on the
node-processor array. The mapped netlist is checked instead (``check -assert
-mapped``). Flops and logic are mapped to the RVT cells of the slow corner
(SS) with the flow's ABC script at a 3,000 ps target, and the macros are left
as black boxes. OpenSTA then times the netlist with the same SDC at the slow
corner, without wires. ``rst_n`` is left out of this estimate only, because
the reset is not buffered before placement.

Each Yosys and OpenSTA run is limited to ``SYN_TIME_LIMIT_H`` hours (1 by
default) and to ``SYN_MEMORY_GB`` of address space (10 by default). Under a
load of about 15 on the shared machine, Yosys took 38 and 39 minutes on the
two tops, within the limit.

Full core
~~~~~~~~~

A single top can also be synthesized hierarchically on its own::

   make synth UNIT=sx_ldpc_inline
   make synth UNIT=sx_ldpc_lookaside

With ``UNIT`` set, ``read_slang`` keeps the hierarchy, and
``syn/share_modules.py`` merges the copies it makes of each instance, so every
unique module is mapped once: the 400 lanes of the array are one
``sx_np_lane``, the 25 groups one ``sx_np_group`` and the 400 shifter slices
one ``sx_shift_slice``. Nothing is flattened across a module boundary, so no
logic is shared or removed across one. OpenSTA then times the stitched
netlist, so paths that cross unit boundaries are timed with the top's
constraints. The file list is ``rtl/<UNIT>.f`` when it exists.
``SYN_BLACKBOX`` leaves the modules it names out as black boxes. With
``SYN_BLACKBOX=sx_ldpc_core`` the lookaside run maps only the ring, the DMA
engines and the host arbiter, and paths into and out of the core are not
timed in it.

Every endpoint is given to the deepest instance, down to two levels below the
top, that holds it. The summary lists each such instance with its cells,
flops, macros, area, endpoint count, failing endpoints and worst slack.
``modules.rpt`` names every unique module with its instance count,
``units_timing.rpt`` the worst endpoint of each instance, ``unit_paths.rpt``
the worst path into each instance with fanout and slew, and ``failing.rpt``
the 200 worst failing endpoints. The wall time and peak memory of Yosys and
OpenSTA (``/usr/bin/time -v``) are in ``summary.txt`` and the printed table.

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
   * - ``macro_fanout.rpt``
     - every driver whose net reaches more than eight macro input pins through
       the hierarchy, with the pin count and the macro pins it drives (clock
       and tie nets left out)
   * - ``summary.txt``
     - the figures of the table below

A unit fails when Yosys or OpenSTA fails, when a latch appears, when a
written array of more than one word and over 4,096 bits is not on a macro, or
when a figure is missing from the reports. ``make synth`` prints a table of
every unit at the end and fails if any unit failed. Neither slack nor the
count of nets into more than eight macro pins fails ``make synth``, because
the estimate has no buffering of high-fanout nets (see below).

Layout
------

Run::

   nice make pnr PNR_UNIT=sx_online_test PNR_CORES=4
   make pnr-check PNR_UNIT=sx_online_test

``make pnr`` copies the sources, ``syn/config.mk``, ``syn/constraint.sdc``
and the two Tcl hooks of ``syn/`` to ``build/syn/pnr/<unit>/src`` and runs the OpenROAD flow on that copy up to
the final report, so an edit made while a layout runs cannot reach it. The
flow runs under ``/usr/bin/time -v``, which writes its run time, peak memory
and exit status to ``time.log``. ``PNR_CORES`` defaults to the number of
processors. On a shared machine, use four and ``nice``, and run one layout at
a time.

A layout that stopped part way, for example because the machine ran out of
memory, can be continued from its last finished step with ``make pnr-resume
PNR_UNIT=<unit>``, which uses the sources and settings of the first run. The
time log of the earlier run is kept as ``time_1.log``, and the run time and
peak memory of a resumed layout are those of both logs together.

``make pnr`` ends with ``make pnr-check``, which you can also run alone on a
finished layout. It loads the routed design with its extracted parasitics
through the flow (``syn/pnr_check.tcl``), writes ``pnr_check.rpt``, and judges
it with ``syn/pnr_check.py``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Read from
     - Passes when
   * - unrouted signal nets
     - ``pnr_check.rpt``
     - 0
   * - router DRC violations
     - the last count in the detailed-route log, which must equal the
       entries of ``5_route_drc.rpt``
     - 0
   * - worst setup and hold slack at WC and BC
     - ``pnr_check.rpt``, with ``6_final.spef``
     - not negative
   * - cells, macros and their area, core area
     - ``pnr_check.rpt``
     - reported only
   * - run time, peak memory and exit status of the flow
     - ``time.log``
     - exit status 0

The cell count leaves out fill, decap and tap cells, which have no signal
pins. A missing report, a missing figure or a line that the script cannot
read fails the check and is never taken as zero. A slack larger than
10\ :sup:`6` ps means that no path was timed, and also fails. The path
reports of each corner and check are written to ``sx_setup_WC.rpt`` and
its three siblings beside the flow's reports.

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
   * - macro placement
     - the flow's macro placer, or ``syn/pnr_macro_rows.tcl`` where a part
       sets ``MACRO_PLACEMENT_TCL``
   * - floorplan
     - ``CORE_UTILIZATION = 35``, ``PLACE_DENSITY = 0.55``
   * - detailed placement
     - ``DETAIL_PLACEMENT_ARGS = -max_displacement {200 200}``
   * - memories
     - ``SYNTH_MEMORY_MAX_BITS = 262144``
   * - adders
     - ``ADDER_MAP_FILE`` empty

The flow counts a constant table against ``SYNTH_MEMORY_MAX_BITS`` although
it maps to gates, so the limit is raised to admit the tables. ``make synth``
still refuses a written array over 4,096 bits that is not on a macro. Run
``make synth`` on a unit before its layout, because the flow alone does not
catch such an array.

Detailed placement may move a cell by up to 200 µm. Under the tool's default
limit, 18 cells next to the macros of ``sx_rate_recovery`` (buffers added by
the resizer and cells on the macro pins) found no legal site (DPL-0036).
The whole ``sx_rate_recovery`` has not been laid out under this
limit; its accumulation part passes under it. In the
store bank part, whose global placement left 8,532 cells on its macros,
detailed placement under this limit had not finished after 21 minutes.

A part whose macros the flow's macro placer sets badly places them by hand
with ``syn/pnr_macro_rows.tcl`` (``MACRO_PLACEMENT_TCL`` in the part's block of
``syn/config.mk``). Every pin of a ``fakeregfile_128x64`` lies on its left
edge, so the script sets the macros out in back-to-back pairs (R0 and MY)
with their pins facing out, in rows of ``SX_MACRO_COLUMNS`` macros with
channels of ``SX_MACRO_CHANNEL`` µm between the pairs for the cells at the
pins, and centres the block in the core. The macros are taken in name order,
so the tiles of one RAM row share a macro row and each RAM column keeps its x
position from row to row. The macro placer then finds every macro fixed and
leaves them in place.

To check a part's synthesis or macro placement without a whole layout, run
the flow up to one of its steps::

   make pnr-step PNR_UNIT=sx_store_group_part PNR_STEP=floorplan

``PNR_STEP`` names a target of the flow's Makefile and defaults to
``synth``. The cell counts "after the flow's synthesis" below are those of
this step.

Layout plan
~~~~~~~~~~~

Plain ``make pnr`` lays out every layout of ``syn/pnr_plan.txt`` and judges
each with ``make pnr-check``. A line of the plan gives the layout (a part of
``syn/wrappers/`` or an RTL module with flat ports), its file list
(``inline`` or ``lookaside``), its expected peak memory in GB, the unit it
stands for, and the RTL modules it holds::

   sx_np_ctrl_part  inline  7.1  sx_np_array  sx_np_array sx_ram_1r1w sx_ram_1rw

A module that only connects others is declared as ``wires <unit> <module>
<reason>``. The plan check (``syn/pnr_plan.py check``, also ``make
pnr-plan-check``) reads both file lists with the flow's defines, walks each
unit's instance tree, and fails on a module of a unit that no layout of that
unit holds. It also fails on an unknown layout, unit or module, on a module
that is not below its unit or that the layout does not contain (a stand-in of
``syn/wrappers/<part>/`` and a module that the part's block of
``syn/config.mk`` names in ``SYNTH_BLACKBOXES`` do not count), on a
``wires`` module that holds logic, and on logic in the core or a top, above
the units. The core and both tops hold only connections. The combiner's job
intake and the core's count of open soft-buffer writes are modules of their
own (``sx_harq_intake`` and ``sx_sb_write_count``), so that a layout holds
them.

The runner starts the layouts largest first, each with ``PNR_CORES`` cores,
as many at a time as ``PNR_JOBS`` allows (the processors divided by
``PNR_CORES``) while their peaks add up to no more than ``PNR_MEMORY_GB``
(the machine's memory less 2 GB). A layout whose peak exceeds the budget runs
alone. Each layout's output goes to ``build/syn/pnr/<layout>.log``, and a
failed layout does not stop the others. The summary reruns the check of each
work folder and prints one table. A layout fails it when its work folder,
report or a figure is missing, when a line cannot be read, or when its copied
sources or settings differ from the present ones (STALE), so only a layout
run on the present sources counts. ``make pnr-summary`` prints the table
again without a run. ``PNR_PLAN`` names another plan file.

A part that holds a unit's own logic cannot leave a sub-module out of its
wrapper, because the unit instantiates it. Such a part either replaces the
sub-module by a register stand-in in ``syn/wrappers/<part>/``, or names it in
``SYNTH_BLACKBOXES``, and ``syn/pnr_module_ports.tcl`` (the flow's
``SYNTH_CANONICALIZE_TCL`` hook) turns every instance of it into ports of the
part: a pin that the instance reads becomes an output, a pin that it drives
becomes an input, and its clock pin is dropped. A net that runs from port to
port without touching the part's logic is dropped, with any input that then
drives nothing, so that the part needs fewer pin slots.

.. list-table:: Layouts of the plan added for the units' own logic and modules
   :header-rows: 1

   * - Layout
     - Holds
     - Leaves out
   * - ``sx_front_calc``
     - the whole job calculator, laid out as it is
     - the rest of ``sx_job_front``
   * - ``sx_front_queue_part``
     - the APB registers, the 32-entry job queue and the dispatch, connected
       as in the unit
     - the calculator, the job table and the status table, whose signals
       are ports
   * - ``sx_front_status_part``
     - the whole ``sx_job_front`` with flat ports, its own logic, registers,
       dispatch and status table
     - the queue, the calculator and the job delivery, replaced by register
       stand-ins
   * - ``sx_store_plane_part``
     - the whole ``sx_llr_store`` (scatter, both banks, read select, forward
       path, ownership logic and test row return) on the sign plane of the
       lanes
     - the RAM macros, replaced by a stand-in of the RAM wrapper that keeps
       the last written word (the macro groups are laid out by
       ``sx_store_group_part``), and the other bit planes
   * - ``sx_seq_edges``
     - the column read stream, laid out as it is
     - the rest of ``sx_layer_seq``
   * - ``sx_seq_stream_part``
     - ``sx_layer_seq``'s own logic, its done queue, the read issue and the
       write issue
     - the two ROMs, the walk and the column read stream, black boxes at
       ports
   * - ``sx_shift_plane_part``
     - the whole ``sx_shift_network`` (repair map decode, per-group select
       registers and all 400 slices) on one of its ten bit planes
     - the other nine bit planes
   * - ``sx_np_ctrl_part``
     - ``sx_np_array``'s own control and test logic and address selects
     - the groups and RAM slices, replaced by stand-ins
   * - ``sx_np_qram_part``
     - a Q RAM slice and a sign-store slice, each with its registered
       enables and addresses, on 16 macros placed by hand
     - the other slices and the groups, replaced by stand-ins
   * - ``sx_np_check_part``
     - a check-store slice with its address select
     - the other slices and the groups, replaced by stand-ins
   * - ``sx_out_queue_part``
     - the packer and the send, check, message and done queues at the unit's
       parameters
     - the rest of ``sx_crc_output``
   * - ``sx_out_check_part``
     - ``sx_crc_output``'s own logic, the code-block check, the readout
       issue and the sender
     - the gather, the payload buffer, the packer and the queues, black
       boxes at ports
   * - ``sx_harq_plan_part``
     - the planner and the combiner's job intake (``sx_harq_intake``)
     - the other modules of the combiner
   * - ``sx_sb_write_count``
     - the core's count of open soft-buffer writes, laid out as it is
     - nothing
   * - ``sx_intake_dma``
     - the whole lookaside LLR reader with its 32-entry job queue, through
       its flat wrapper, with its 16 macros placed by hand
     - nothing

``sx_intake_dma`` has 21,609 cells after the flow's synthesis, under 40,000,
so it is laid out whole. The part with a job queue of 8 that stood for it
before is no longer in the plan, and neither are the calculator part (the
whole calculator is laid out instead) and the store bank part, which never
routed. Laid out whole with the macro placer's placement, the reader
stopped in clock tree synthesis (DPL-0036, no site for a clock load buffer
next to the macros), so its macros are placed by hand in two rows of eight.

Layout parts
~~~~~~~~~~~~

A unit of more than about 40,000 cells takes more memory and time than a
shared machine gives, so it is laid out through its repeated part. A part is
a module of its own in ``syn/wrappers/``, named by ``PNR_UNIT``::

   nice make pnr PNR_UNIT=sx_np_group_part PNR_CORES=4

A part brings the ports of the repeated module out flat, with the same SDC
as a unit. Logic that the unit shares between its copies is left out, and
its signals arrive at ports with the SDC's input delay.

A unit without a repeated part is laid out through a part that holds some of
its own sub-modules, chosen from the module figures of ``make synth
UNIT=<unit>`` to give 5,000 to 12,000 cells. The signals of the sub-modules it
leaves out are ports of the part, so a path that crosses such a port is timed
against the port budget of the SDC rather than against the register it meets
in the unit. The unit figures below are those of ``make synth
UNIT=sx_seq_top``, ``make synth UNIT=sx_crc_output`` and ``make synth
UNIT=sx_job_front``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Largest modules (cells)
   * - ``sx_layer_seq``
     - 61,117
     - ``sx_layer_rom`` 25,496, ``sx_seq_edges`` 15,965, ``sx_seq_write``
       7,721, ``sx_bg_rom`` 6,954, ``sx_seq_issue`` 2,155, ``sx_seq_walk``
       2,026
   * - ``sx_crc_output``
     - 60,616
     - ``sx_out_gather`` 22,811, ``sx_out_pack`` 9,770, ``sx_out_sender``
       8,148, ``sx_out_block`` 7,265, the send and done queues 3,838 and
       3,676
   * - ``sx_job_front``
     - 71,134
     - ``sx_front_queue`` 22,140 (19,207 of them its job records in flops),
       ``sx_front_status`` 19,491, ``sx_front_calc`` 18,088,
       ``sx_front_deliver`` 9,000

The layer-order ROM and the gather are each larger than a part, and neither
has a parameter that makes it smaller without changing its structure. Both
have flat ports and registered outputs, so each can be laid out whole, as it
is::

   nice make pnr PNR_UNIT=sx_layer_rom PNR_CORES=3
   nice make pnr PNR_UNIT=sx_out_gather PNR_CORES=3

Synthesized alone and flattened (``syn/synth.py unit``, as ``make synth``
runs a unit), the ROM mapped to 25,650 cells (2,550 µm²) with an estimated
worst setup slack of 1,168.1 ps at the slow corner with the earlier layer
orders (see below for the committed ones), and the gather to 22,861
cells (3,134 µm²) with 1,599.8 ps. The gather passes its layout, and the
ROM passes at its second attempt (see Layout
below).

The layer-order ROM holds 150,366 bits in gates, listed table by table at
the end of ``doc/schedule_report.txt``. It held 135,706 bits with one gapped
order per row count. With up to four gapped orders for a row count, chosen
by the first gap of the active rows, the order bases and their bounds take
7,896 bits more, and the layer entries and edge offsets of the new orders
6,764 bits more. Synthesized alone and flattened again with these orders
(``make synth UNITS=sx_layer_rom``), it maps to 27,281 cells (2,698 µm²)
with an estimated worst setup slack of 1,157.6 ps at the slow corner and the
3,000 ps clock. The worst path runs from the read-order address port to the
``read_order_index`` register, so the first-gap compare and the class count
in front of ``order_base`` are not on it. The walker's two first-gap
encoders work beside the encoder of the highest active row and were not
timed in this run.

.. list-table::
   :header-rows: 1

   * - Part
     - Stands for
     - Holds
     - Leaves out
   * - ``sx_np_group_part``
     - ``sx_np_array`` (25 copies)
     - one ``sx_np_group`` (16 lanes and their control registers) and its
       share of the check store, 16 lanes of 18 bits on 4
       ``fakeram7_64x256`` macros
     - the array's control and test logic, the check-store address select,
       the sign store and the Q RAM, whose data reach the part at ports
   * - ``sx_np_lane``
     - ``sx_np_array`` (400 copies)
     - one node-processor lane, laid out as it is, because its ports are
       flat
     - the group's control registers and every RAM
   * - ``sx_shift_group_part``
     - ``sx_shift_network`` (25 copies)
     - the 16 ``sx_shift_slice`` lanes of one group. A near source that
       lies in another group is taken from the lane of this group with the
       same index modulo 16, and a far source from the lane eight further
       on. Far and near sources must differ, or synthesis removes the far
       select of every level.
     - the wires between groups, the repair map decode and the per-group
       select registers, whose outputs are ports
   * - ``sx_store_bank_part`` (no longer in the plan)
     - ``sx_llr_store`` (2 copies)
     - one ``sx_store_bank`` at the store's depth of 137, 400 lanes on 126
       ``fakeregfile_128x64`` macros
     - the scatter, the read select and the forward path between the banks
   * - ``sx_store_group_part``
     - ``sx_llr_store`` (2 banks of 13 macro groups)
     - macro group 7 of one ``sx_store_bank`` (physical groups 14 and 15, 32
       lanes on 10 ``fakeregfile_128x64`` macros placed by hand in two rows),
       with the bank's written flags and read flag, and the scatter of its two
       physical groups: their select registers, the four candidates of every
       lane, the split-column pick and the test vector. Of the column, only
       the lanes that reach the two groups (16 to 127 and 208 to 255) are
       ports.
     - the other 12 macro groups of the bank and their scatter, which
       synthesis removes because their read data and outputs are left open,
       the second bank, the read select and the forward path
   * - ``sx_seq_walk_part``
     - ``sx_layer_seq``
     - the layer walk (``sx_seq_walk``) and the base-graph ROM
       (``sx_bg_rom``), a constant table in gates
     - the layer-order ROM, whose order and layer ports are ports of the
       part, the column read stream, the read and write issue and the code
       block state machine. The base-graph ROM's edge port, which the column
       read stream drives, is driven from ports.
   * - ``sx_out_sender_part``
     - ``sx_crc_output``
     - the result and message sender (``sx_out_sender``, with its output
       queue) and the payload buffer, two ``sx_ram_1r1w`` on 4
       ``fakeregfile_128x64`` macros
     - the gather, the packer, the code-block check, the readout issue, the
       job, check, message and done queues, whose heads are ports, and the
       error collection of every handle
   * - ``sx_front_deliver_part``
     - ``sx_job_front``
     - the job delivery (``sx_front_deliver``), with its job table on 6
       ``fakeregfile_128x64`` macros and the output registers of the four
       consumers, brought out as packed arrays
     - the registers, the job queue, the calculator, the dispatch and the
       status table
   * - ``sx_front_calc_part`` (no longer in the plan)
     - ``sx_job_front``
     - the first three stages of the job calculator (``sx_front_calc_segment``,
       ``sx_front_calc_split`` and ``sx_front_calc_lift``, with their
       dividers and multipliers)
     - the offset and cover stages, whose input (the work record after the
       lifting stage) is a port, and every other module of the unit
   * - ``sx_llr_intake_part``
     - ``sx_llr_intake`` (8 bit planes)
     - the whole ``sx_llr_intake``, splitter, job and beat FIFOs and chunk
       control included, with one bit of every LLR. Of the chunk store, the
       tail store, the lane rotates and the row gather it holds one of the
       eight bit planes, which repeat bit for bit.
     - the other seven bit planes, which are tied to zero at the stream
       input so that synthesis removes them, and the map of -128 to -127,
       which needs all eight bits
   * - ``sx_raterec_setup``
     - the job setup of ``sx_rate_recovery``
     - ``sx_raterec_setup``, laid out as it is
     - the row walk and the accumulation (``sx_raterec_accum``, which holds
       147,142 of the unit's 167,192 cells)
   * - ``sx_raterec_accum_part``
     - the accumulation of ``sx_rate_recovery`` (``sx_raterec_accum``)
     - ``sx_raterec_accum`` built with buffer words of 16 lanes
       (``WORD_LANES``) instead of 64, with both accumulation ports and their
       read, add and write stages, the forwarding from the add and write
       stages, rank word zero of both buffers in flops, the 792 valid flags
       of the 396 words of both buffers, and the combiner read. Each bank
       sits on four ``fakeregfile_128x64`` macros, 16 in all. The lane
       rotates and the combiner's window keep four of their six mux stages.
       An earlier layout of the part, at four lanes a word with two mux
       stages and 8 macros, passed as well.
     - 48 of the 64 lanes of every word, with their adds, pipeline flops and
       macro columns, and the last two mux stages of the rotates and the
       window. The job setup and the row walk, which drive the pieces and the
       rank maps, are ports.
   * - ``sx_raterec_walk_part``
     - the row walk of ``sx_rate_recovery``
     - the whole ``sx_rate_recovery`` with its job setup, job contexts, row
       walk, tail walk, hand-over queue and buffer state. The accumulation
       is replaced by a stand-in (``syn/wrappers/sx_raterec_walk_part/``)
       that registers the pieces and rank maps, as the accumulation's first
       stage does, hands a buffer over with the registered end of a code
       block, and returns the registered fields on the combiner read data,
       which the part brings out as ``walk_probe``.
     - the accumulation, whose adds, RAM macros, valid flags and combiner
       read the stand-in does not have, and the LLRs of the runs, which are
       tied to zero. The hand-over reaches the queue two stages earlier than
       in the unit.
   * - ``sx_harq_plan_part``
     - the planner of ``sx_harq_combiner``
     - ``sx_harq_plan``, with its plan table of two entries brought out flat
     - the context table, the soft-buffer DMA, the combine pass and the
       column staging, whose signals are ports
   * - ``sx_lookaside_front_part``
     - the lookaside glue without the DMA engines
     - ``sx_front_ring_regs``, ``sx_front_ring`` and ``sx_host_arbiter``,
       connected as in ``sx_ldpc_lookaside``
     - the core, ``sx_intake_dma`` and ``sx_out_dma``, whose signals are
       ports. The constants that the two DMA engines drive on the channels
       they do not use are tied in the part, as synthesis of the top
       propagates them.
   * - ``sx_intake_dma_part`` (no longer in the plan)
     - ``sx_intake_dma``
     - ``sx_intake_dma`` with a job queue of 8 entries (``JOB_DEPTH``)
       instead of 32, and its 16 ``fakeregfile_128x64`` macros
     - 24 job-queue entries, and the write channels, on which the reader
       drives constants
   * - ``sx_out_dma_part``
     - ``sx_out_dma``
     - ``sx_out_dma`` with 4 queued jobs (``JOB_DEPTH``), completion slots
       (``CPL_SLOTS``) and bursts (``BURST_DEPTH``) instead of 32, 8 and 8,
       its beat buffer of 32 beats on 8 ``fakeregfile_128x64`` macros, the
       packer, the write issue and the response matching
     - 28 job-queue entries, 4 completion slots of 256 bits with their read
       select, 4 burst-queue entries, and the read channels, on which the
       writer drives constants
   * - ``sx_harq_stage_part``
     - the column staging of ``sx_harq_combiner`` (8 bit planes)
     - the whole ``sx_harq_stage`` with one bit of every LLR, so one of the
       eight bit planes of its rotates and staging registers. It also holds
       the staging queue of the combine pass (an ``sx_fifo`` of depth 6 with
       the same bit plane) and a register copy of the planner's plan table
       of two entries, filled one entry at a time from ports, so that the
       paths into the staging start at flops as they do in the unit.
     - the other seven bit planes, which are tied to zero at the beat input
       so that synthesis removes them, and the rest of the combine pass and
       of the planner, whose signals are ports
   * - ``sx_sb_dma_part``
     - the soft-buffer DMA of ``sx_harq_combiner``
     - the whole ``sx_sb_dma`` (drain tracker, walker, ring of slot buffers,
       read and write channels and error events), with its slot buffer on
       24 ``fakeregfile_128x64`` macros and its interfaces brought out flat
     - the planner, the combine pass and the context table, whose signals
       are ports
   * - ``sx_harq_ctx_part``
     - the context table of ``sx_harq_combiner`` (2 halves of the slots)
     - ``sx_harq_ctx`` with the top bit of every slot number tied to zero,
       so the start check, the snapshot queue, and the flags, epoch
       compares and lookups of slots 0 to 127, with the lower rows of the
       parameter and coverage RAMs on 6 ``fakeregfile_128x64`` macros
     - the flags of slots 128 to 255, which synthesis removes because
       nothing reads them, and the upper rows of both RAMs (6 macros)
   * - ``sx_harq_pass_part``
     - the combine pass of ``sx_harq_combiner`` (4 lane groups)
     - the whole ``sx_harq_pass`` control (beat issue, credits, lane masks,
       write request) with the first 16 of the 64 LLR lanes of its adders,
       pipeline and output queues
     - the other 48 lanes, which are tied to zero at the stored and new
       beat inputs and left open at the outputs so that synthesis removes
       them

The parts of the lookaside glue are not in the inline file list, so their
layouts take the sources of the lookaside top::

   nice make pnr PNR_UNIT=sx_intake_dma RTL_F=rtl/sx_ldpc_lookaside.f

The read data of ``sx_intake_dma_part`` and the result stream of
``sx_out_dma_part`` reach the write data of their beat-buffer macros from
ports. Under the SDC of 59ba27d, whose minimum input delay of 150 ps was
counted from the ideal clock edge, and a clock latency of about 370 ps at WC,
about 1,400 endpoints of the reader part were short of hold by up to 213 ps
after clock tree synthesis, and closing them took about 4,700 hold buffers.
``repair_timing`` adds at most 20 % of the instances as buffers unless told
otherwise, so the reader, result writer and soft-buffer DMA parts load
``syn/pnr_buffer_limit.tcl`` before clock tree synthesis and global routing
to raise the limit to 50 % (``SX_MAX_BUFFER_PERCENT`` in ``syn/config.mk``).
The hook is copied into the layout's work folder with the other settings. The
passing run of the reader part read the same file from the repository. Every
port delay carries the insertion delay of the part's own clock tree (see
Constraints).

A part can replace a module of the RTL by a stand-in, a file of the same name
in ``syn/wrappers/<part>/``, which ``make pnr`` uses in place of the RTL file.
Only the row walk part does this, because the walk and the accumulation are
written in one module and the walk's outputs have no port of their own.

A bit-plane part is possible where a unit only moves, stores and selects
LLRs, because every bit of an LLR then takes the same path. A unit that adds
LLRs with saturation has no such part, but where its lanes do not mix, as in
the combine pass, a group of lanes is a part.

The figures below, from ``make synth UNIT=<unit>`` (and ``make synth
UNIT=sx_ldpc_lookaside SYN_BLACKBOX=sx_ldpc_core`` for the lookaside glue),
show where the cells of the units behind these parts lie.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Cells
     - Macros
     - Part
   * - ``sx_llr_intake`` (105,463 cells, RTL before the eight-beat FIFO)
     - ``sx_intake_chunks``
     - 95,385
     - 0
     - ``sx_llr_intake_part``, with the rest of the unit
   * - ``sx_rate_recovery`` (167,192 cells)
     - ``sx_raterec_accum``
     - 147,142
     - 64
     - ``sx_raterec_accum_part``, at four lanes a word
   * -
     - ``sx_raterec_setup``
     - 4,541
     - 0
     - ``sx_raterec_setup``
   * - ``sx_harq_combiner`` (184,129 cells)
     - ``sx_harq_stage``
     - 74,547
     - 0
     - ``sx_harq_stage_part``
   * -
     - ``sx_harq_pass``
     - 44,737
     - 0
     - ``sx_harq_pass_part``
   * -
     - ``sx_harq_ctx``
     - 31,741
     - 12
     - ``sx_harq_ctx_part``
   * -
     - ``sx_sb_dma``
     - 20,023
     - 24
     - ``sx_sb_dma_part``
   * -
     - ``sx_harq_plan``
     - 13,074
     - 0
     - ``sx_harq_plan_part``
   * - lookaside glue (83,138 cells)
     - ``sx_out_dma``
     - 44,241
     - 9
     - ``sx_out_dma_part``
   * -
     - ``sx_intake_dma``
     - 22,442
     - 16
     - ``sx_intake_dma_part``
   * -
     - ``sx_front_ring``
     - 11,607
     - 0
     - ``sx_lookaside_front_part``
   * -
     - ``sx_host_arbiter``
     - 2,765
     - 0
     - ``sx_lookaside_front_part``
   * -
     - ``sx_front_ring_regs``
     - 2,082
     - 0
     - ``sx_lookaside_front_part``

The accumulation of ``sx_rate_recovery`` has no repeated sub-module, and its
two accumulation ports share the valid flags, the flops of rank word zero
and the combiner read. With its tail port tied off it still synthesizes to
90,412 cells (``syn/synth.py unit``, flattened, on a wrapper that was not
kept). It is laid out instead as a reduced instance through its parameter
``WORD_LANES``, the lanes of a buffer word. The product keeps the default of
64 (``SB_POS_PER_BEAT``), at which the module is equivalent to the module
before the parameter was added. The buffers keep their 396 words at every
size, so a buffer of four-lane words holds 1,584 positions.

.. list-table:: ``sx_raterec_accum`` by lanes a word (``syn/synth.py unit``
   on ``sx_raterec_accum_part``, flattened)
   :header-rows: 1

   * - Lanes
     - Cells
     - Flops
     - Macros
     - Area (µm²)
     - Worst slack (ps)
   * - 4
     - 17,337
     - 1,615
     - 8
     - 4,263
     - 878.0
   * - 8
     - 24,993
     - 2,197
     - 8
     - 5,197
     - 893.8
   * - 16
     - 41,433
     - 3,347
     - 16
     - 9,282
     - 901.6
   * - 64
     - 150,173
     - 10,191
     - 64
     - 34,713
     - 536.3

The cells follow about 10,800 + 1,350 L + 141 L log\ :sub:`2` L for L lanes,
within 1 % at all four sizes. At 64 lanes about 10,800 cells (7 %) do not
depend on the lane count. They are the valid flags with their set, clear
and lookup logic, the bank addresses, the forwarding compares and the
combiner's rank mapping. About 86,400 (58 %) grow with the lanes: the
saturating adds into both banks and into rank word zero on each port, the
pipeline flops of the words (about 144 flops a lane) and the combiner's
lane selects. About 54,100 (36 %) grow with the lanes times the rotate
stages, in the two rotates of each port and the combiner's window. Only the
lane count reduces the module in proportion. The LLR width would leave the
saturation at other bounds, and the buffer depth reaches only the valid
flags.

The combine pass of ``sx_harq_combiner`` adds with saturation too, but its
64 lanes do not mix, so its part keeps 16 of them. The context table part
keeps the lower half of the slots, and the soft-buffer DMA is laid out
whole (20,023 cells). ``sx_out_dma`` has a part through its own queue
parameters. With a job queue of 8 alone it still synthesizes to 32,562 cells
(``syn/synth.py unit``), and with 8 jobs and 4 completion slots to 26,517, so
its part queues 4 jobs, 4 completion slots and 4 bursts (23,708 cells).

Results
-------

Synthesis
~~~~~~~~~

The table gives the figures of each unit and the make target that measured
them. Cells, flops and area are those of the mapped netlist, with the macros
counted in the area. The worst path is the one with the least slack, with
its arrival time including the 1,200 ps input delay where it starts at a
port. The register slack is that of the worst register-to-register path.
The earlier run (``make -j2 synth`` before the ``check`` and ``share``
passes were dropped) used the file list of that time.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Area (µm²)
     - Worst slack (ps)
     - Register slack (ps)
     - Measured by
   * - ``sx_job_front``
     - 66,490
     - 11,799
     - 9
     - 11,677
     - 365.4
     - 1,906.3
     - ``make synth UNITS=sx_job_front``
   * - ``sx_llr_intake``
     - 120,193
     - 17,134
     - 0
     - not recorded
     - 513.5
     - 1,802.1
     - ``make synth UNITS=sx_llr_intake``, on the present RTL (fed97cc)
   * - ``sx_rate_recovery``
     - 77,682
     - 7,647
     - 64
     - not recorded
     - 419.0
     - not recorded
     - ``make synth UNITS=sx_rate_recovery``, after the intake buffer was kept by rank
   * - ``sx_harq_combiner``
     - 177,421
     - 27,803
     - 36
     - 33,420
     - -578.0
     - 1,347.9
     - ``make synth UNITS=sx_harq_combiner``, before the context lookup was
       registered
   * - ``sx_llr_store``
     - 88,170
     - 8,222
     - 252
     - 79,456
     - 493.6
     - 2,463.9
     - ``make synth UNITS=sx_llr_store``, after its addresses were registered beside each macro group
   * - ``sx_seq_top``
     - 56,816
     - 5,692
     - 0
     - 6,850
     - 382.2
     - 2,189.8
     - earlier ``make -j2 synth``
   * - ``sx_shift_top``
     - 284,242
     - 21,065
     - 0
     - 34,094
     - 1,102.1
     - 2,308.5
     - earlier ``make -j2 synth``
   * - ``sx_np_top``
     - not finished
     -
     -
     -
     -
     -
     - ``make synth UNITS=sx_np_top``
   * - ``sx_crc_output``
     - 64,512
     - 8,654
     - 4
     - 9,438
     - 932.3
     - 1,955.3
     - ``make synth UNITS=sx_crc_output``
   * - ``sx_online_test``
     - 8,250
     - 1,007
     - 0
     - 1,055
     - 1,367.3
     - 2,367.6
     - earlier ``make synth UNITS=sx_online_test``
   * - ``sx_ldpc_inline`` (full core)
     - not finished
     -
     -
     -
     -
     -
     - ``make synth UNITS=sx_ldpc_inline SYN_MEMORY_GB=12 SYN_TIME_LIMIT_H=2``

Both tops were last synthesized on 50045a3, whose RTL is the present RTL,
and earlier on 1ad0e25, 9e349be and fa0d56a. The README gives the cells,
flops, macros, area, slack and run time of all eight runs, and the units of
the two runs of 50045a3. The make targets are ``make synth
UNIT=sx_ldpc_inline`` and ``make synth UNIT=sx_ldpc_lookaside``, the second
with the core included, with ``SYN_TIME_LIMIT_H=2`` on fa0d56a. No endpoint
fails in any of the eight runs.
On the shared machine the runs of fa0d56a were made in two steps. Yosys ran
under ``SYN_MEMORY_GB=3.5`` and the OpenSTA step of that run was stopped at
its start, and OpenSTA then ran alone with ``SYN_TIMING_ONLY=1`` under the
default limit.

On 1ad0e25 and 50045a3 the worst register-to-register path of both tops runs
from a rate-recovery register into the chunk store of the LLR intake, and the
worst
path through the ports runs from ``apb_penable`` to ``apb_pslverr`` in the
inline top (514.8 ps) and from ``apb_paddr[0]`` through the address decode of
the ring registers and the core's register decode to ``apb_pslverr`` in the
lookaside top (19.9 ps), both within the 1,200 ps input and output budgets of
``syn/constraint.sdc``. On fa0d56a and 9e349be the worst register-to-register
path started at the array's group-test beat register (``test_beat``) and ended
at the read enable of the Q RAM (``np.p2_valid || test_ram_read`` in
``sx_np_array``), where one ``NAND2x1`` drove all 69 ``fakeregfile_128x64``
macros of the Q RAM (345 fF) in 2,231 ps. Each Q RAM slice registers its
own read enable (see below).

The units of the two runs of fa0d56a are given below, each timed in its own
stitched netlist. A unit's worst slack includes the instances below it. Cells,
flops, macros and area are those of the inline run for the core's units and of
the lookaside run for the lookaside units. Flops and macros are the same in
both runs, and the cell counts of the core's units differ by less than 1.5 %,
except the array, which maps to 687,199 cells in the lookaside run. The cause
of that difference was not traced.

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Flops
     - Macros
     - Area (µm²)
     - Worst slack, inline (ps)
     - Worst slack, lookaside (ps)
   * - ``u_core/u_front`` (``sx_job_front``)
     - 71,253
     - 12,867
     - 9
     - 12,531
     - 999.3
     - 644.5
   * - ``u_core/u_intake`` (``sx_llr_intake``)
     - 106,117
     - 13,975
     - 0
     - 13,858
     - 839.4
     - 791.8
   * - ``u_core/u_raterec`` (``sx_rate_recovery``)
     - 167,621
     - 14,004
     - 64
     - 37,406
     - 1,066.3
     - 1,091.6
   * - ``u_core/u_combiner`` (``sx_harq_combiner``)
     - 184,177
     - 28,104
     - 36
     - 34,550
     - 1,222.1
     - 1,201.7
   * - ``u_core/u_store`` (``sx_llr_store``)
     - 95,104
     - 8,592
     - 252
     - 80,607
     - 1,952.5
     - 1,952.5
   * - ``u_core/u_seq`` (``sx_layer_seq``)
     - 61,313
     - 5,736
     - 0
     - 7,372
     - 2,146.0
     - 2,112.8
   * - ``u_core/u_shift`` (``sx_shift_network``)
     - 369,565
     - 22,736
     - 0
     - 42,164
     - 2,005.5
     - 2,001.0
   * - ``u_core/u_array`` (``sx_np_array``)
     - 651,424
     - 51,286
     - 162
     - 195,222
     - 493.1
     - 493.1
   * - ``u_core/u_output`` (``sx_crc_output``)
     - 60,630
     - 8,820
     - 4
     - 9,400
     - 1,572.0
     - 1,755.6
   * - ``u_core/u_online`` (``sx_online_test``)
     - 15,433
     - 1,505
     - 0
     - 1,900
     - 1,956.3
     - 1,924.7
   * - ``u_ring_regs`` (``sx_front_ring_regs``)
     - 2,082
     - 338
     - 0
     - 288
     - not in this top
     - 938.2
   * - ``u_ring`` (``sx_front_ring``)
     - 11,607
     - 1,916
     - 0
     - 1,531
     - not in this top
     - 732.7
   * - ``u_llr_dma`` (``sx_intake_dma``)
     - 22,442
     - 3,766
     - 16
     - 7,465
     - not in this top
     - 793.3
   * - ``u_res_dma`` (``sx_out_dma``)
     - 44,027
     - 8,026
     - 9
     - 8,638
     - not in this top
     - 779.4
   * - ``u_host_arbiter`` (``sx_host_arbiter``)
     - 2,765
     - 103
     - 0
     - 245
     - not in this top
     - 1,423.0

Of the earlier runs, the third hierarchical run of the full core (``make
synth UNIT=sx_ldpc_inline SYN_TIME_LIMIT_H=2``, after the check-store address
of the array was registered, see below) gave 1,622,793 cells, 156,774 flops,
527 macros, 418,785 µm² and a worst slack of 514.8 ps, with no failing
endpoint. The worst path runs from ``apb_penable`` to ``apb_pslverr`` within
the 1,200 ps input and output budgets of ``syn/constraint.sdc``, and the
worst register-to-register slack is 1,039.4 ps. Yosys took 34 minutes at a
peak of 1.9 GB and OpenSTA 5 minutes at a peak of 6.1 GB. The run was made
on the RTL before the change to the soft-buffer burst length.

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Flops
     - Macros
     - Area (µm²)
     - Worst slack (ps)
   * - ``u_front`` (``sx_job_front``)
     - 71,049
     - 12,867
     - 9
     - 12,514
     - 993.2
   * - ``u_intake`` (``sx_llr_intake``)
     - 61,323
     - 9,665
     - 0
     - 9,046
     - 1,154.4
   * - ``u_raterec`` (``sx_rate_recovery``)
     - 78,805
     - 7,651
     - 64
     - 27,191
     - 1,039.4
   * - ``u_combiner`` (``sx_harq_combiner``)
     - 185,235
     - 27,921
     - 36
     - 34,577
     - 1,211.0
   * - ``u_store`` (``sx_llr_store``)
     - 95,142
     - 8,592
     - 252
     - 80,607
     - 1,770.8
   * - ``u_seq`` (``sx_layer_seq``)
     - 60,653
     - 5,736
     - 0
     - 7,306
     - 1,779.4
   * - ``u_shift`` (``sx_shift_network``)
     - 369,695
     - 22,686
     - 0
     - 42,157
     - 1,753.9
   * - ``u_array`` (``sx_np_array``)
     - 626,011
     - 51,359
     - 162
     - 194,221
     - 1,136.7
   * - ``u_output`` (``sx_crc_output``)
     - 60,659
     - 8,820
     - 4
     - 9,400
     - 1,571.0
   * - ``u_online`` (``sx_online_test``)
     - 14,151
     - 1,469
     - 0
     - 1,760
     - 1,944.7

A fourth run, on the RTL with the shorter last soft-buffer burst, gave
1,622,332 cells, 156,957 flops, 527 macros, 418,778 µm² and the same worst
slack of 514.8 ps, with no failing endpoint (Yosys 25 minutes at 1.9 GB,
OpenSTA 3.5 minutes at 6.1 GB). The combiner grew to 185,593 cells, 28,104
flops and 34,672 µm² with a worst slack of 1,239.1 ps. The worst
register-to-register slack fell to 891.8 ps on the same path into the rate
recovery, whose module was not changed. Between the two runs the cell counts
of the unchanged units differ by less than 1.5 %.

The worst path into the array now starts at the sequencer's ``p2_index``
register, whose buffer drives 71 loads, and ends at a group's Q source
register (``source_q``). The worst register-to-register path of the core
runs from the combiner's slot-buffer ring through the combine pass to the
read address of the rate recovery's intake buffer macros.

The second run, before that change, gave a worst slack of -1,554.4 ps on 813
endpoints, all of them address pins of the array's check-store macros. The
address select (``check_read ? np.p1_next_row : row_q[store_slot]``) took its
select from the sequencer's ``p1_next_valid``, and each of its two gates
drove 58 to 66 macro address pins. The check store is split into ten
slices of three macro columns (768 bits, the last one 288), and each slice
registers its own enable, write select and address beside its macros, so no
register drives more than six macros. These are formed a cycle ahead from
the sequencer's phase 1 fields two cycles ahead (``p1_early_valid``,
``p1_early_first``, ``p1_early_row`` and ``p1_early_iter0`` of
``sx_np_if``), from the write stage, and from the row of the store slot,
with a row written in the same cycle forwarded. Every read and write of the
store keeps its cycle, and the checker ``sx_np_array_chk`` compares the
registered access with the one formed in its own cycle. The sequencer masks
the early valid with the end of the run (``run_end``), which clears its
delay line. The split adds no macro.

To avoid one gate driving the Q RAM read enable (``np.p2_valid ||
test_ram_read``) to all 69 macros, the Q RAM is split into twelve slices of six
macro columns (384 bits, the last one 186), and each slice registers its own
read enable and read address beside its macros. These are formed a cycle
ahead from the sequencer's phase 2 fields of the next cycle
(``p2_next_valid`` and ``p2_next_qaddr`` of ``sx_np_if``, the inputs of its
``p2_valid`` and ``p2_qaddr`` registers) and from the group-test beat a
stage before the lanes. ``sx_np_array_chk`` asserts that the early fields
turn into the phase 2 fields a cycle later and that every registered read
equals the read of its cycle (``a_p2_next_valid``, ``a_p2_next_qaddr``,
``a_qram_read``). The split adds no macro. The full-core runs of
1ad0e25 and 50045a3 include these slices.

The Q RAM write enable and entry address (``column_normal_q ||
test_column_q``, and the test entry or ``column_qaddr_q``) would also reach all
69 macros from one gate each, so each slice registers its own write enable
and entry address a cycle ahead, from the arriving column (``np.p1_valid``
and ``np.p1_qaddr``) and from the group-test column beat. The sign store is
split into seven slices of one macro column (64 lanes, the last one 16), of
five macros each, and each slice registers its own read and write enables
and edge addresses. The read is formed from the sequencer's phase 1 fields
two cycles ahead, which carry the edge as well (``p1_early_edge`` of
``sx_np_if``). The write address is not taken from the Q RAM word, because
that read has no value a cycle ahead.
The edges sit in a flop RAM of 64 entries of their own (``u_edge_ram``),
read with the
phase 2 fields a cycle ahead, and a column written in that cycle is
forwarded, because the Q RAM read of the next cycle would see it. The Q RAM
word is 4,400 bits (the last slice 176) and uses 69 macros.
``sx_np_array_chk`` asserts that every registered Q RAM write equals the
column write of its cycle (``a_qram_write``), that every sign read a column
needs is in the registers with its edge (``a_sign_read_registered``) and
that the registered sign write is the write of its cycle
(``a_sign_write_registered``). No read or write of either RAM changes its
cycle.

The early read enable makes a path of one cycle from the array's layer
report registers (``done_q``, ``done_parity_q`` and ``done_changed_q``)
through the sequencer's iteration release and write issue (``go``) back into
the twelve read enable registers. Because ``sx_np_top`` does not hold the
sequencer, it was timed in the inline top with every other unit left out as
a black box (``make synth UNIT=sx_ldpc_inline SYN_BLACKBOX="sx_job_front
sx_llr_intake sx_rate_recovery sx_harq_combiner sx_llr_store
sx_shift_network sx_crc_output sx_online_test"``, 773,482 cells, 162 macros,
no net into more than eight macro pins, Yosys 348 s, OpenSTA 132 s at
2.9 GB). A report of OpenSTA on that netlist, through each of the three
done outputs of the array into the read enable registers, gives an arrival
of 488.6 ps and 2,481.5 ps of slack from ``done_q`` (445.4 ps from
``done_parity_q``). The worst path into those registers starts at the
sequencer's done queue and arrives at 586.4 ps (slack 2,383.7 ps). The path
is far from the clock, so it is left unregistered. The worst path into the
sign store registers arrives at 582.0 ps (from the sequencer's ``p2_index``
to a write edge register) and into the Q RAM write registers at 250.1 ps
(from ``test_beat``). These figures are before placement.

The first hierarchical run of the full core (``make synth
UNIT=sx_ldpc_inline``, on the RTL before the store, array and sequencer timing
changes) mapped 96 unique modules for 1,454 instances. Its units, timed in the
stitched netlist:

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Flops
     - Macros
     - Area (µm²)
   * - ``u_front`` (``sx_job_front``)
     - 71,212
     - 12,867
     - 9
     - 12,524
   * - ``u_intake`` (``sx_llr_intake``)
     - 67,676
     - 11,952
     - 0
     - 10,256
   * - ``u_raterec`` (``sx_rate_recovery``)
     - 64,405
     - 7,472
     - 64
     - 25,756
   * - ``u_combiner`` (``sx_harq_combiner``)
     - 184,787
     - 27,921
     - 36
     - 34,496
   * - ``u_store`` (``sx_llr_store``)
     - 90,780
     - 7,685
     - 252
     - 79,890
   * - ``u_seq`` (``sx_layer_seq``)
     - 58,698
     - 5,741
     - 0
     - 7,130
   * - ``u_shift`` (``sx_shift_network``)
     - 365,990
     - 21,189
     - 0
     - 41,410
   * - ``u_array`` (``sx_np_array``)
     - 809,162
     - 57,565
     - 162
     - 213,733
   * - ``u_output`` (``sx_crc_output``)
     - 60,739
     - 8,826
     - 4
     - 9,415
   * - ``u_online`` (``sx_online_test``)
     - 8,378
     - 997
     - 0
     - 1,074
   * - ``sx_ldpc_inline`` (full core)
     - 1,781,897
     - 162,223
     - 527
     - 435,693

Yosys took 51 minutes at a peak of 1.7 GB, and OpenSTA 11 minutes at a peak
of 6.5 GB. Every unit meets timing in the stitched netlist except three, each
held back by one gate that drives a net into hundreds of instances:

.. list-table::
   :header-rows: 1

   * - Instance
     - Worst slack (ps)
     - Failing endpoints
     - Net
   * - ``u_array``
     - -10,888.9
     - 42,513
     - the lane offset (``a_offset``), fanout 2,425 into 400 lanes
   * - ``u_store``
     - -7,793.6
     - 9,819
     - the bank read address (``read_addr``), fanout 256
   * - ``u_shift``
     - -7,128.9
     - 8,003
     - the shift amounts (``high_shift``, ``low_shift``), fanout 1,601

The array and the shift network of the present RTL differ from those of
this run. In the
array, every control that reaches the lanes (offset, valid, fresh layer,
iteration zero, enable, sign valid and the store and parity slots) leaves a
register in each ``sx_np_group``, loaded from its value a cycle ahead, and
the offset is chosen by whether a group test runs, not by the beat's valid.
The column index and slot are registered in each group too, from
``np.p1_next_index`` and ``np.p1_next_slot`` or, in a group test, from the
test index and the beat's slot a stage before arrival
(``control_delay_q[TEST_DELAY-2]``). The beat's test sign is registered in
each group the same way and meets the beat at arrival.

In the shift network, the sequencer gives the rotation in the read issue
cycle, one cycle before the column, as ``next_rotate`` and ``next_odd_pass``
of ``sx_shift_if``, and the network reduces it in that cycle and registers
it once per group for all three stages. The repair mode and the lifting size
reach it only through registers that change between code blocks.

A group test is steered the same way. The sweep engine foresees each beat a
cycle before its beat register loads it, from the next state of its drive,
its stream issue and its bank step, and registers the fields that steer the
network as ``next_valid``, ``next_stage``, ``next_rotate``,
``next_beat_source``, ``next_beat_level`` and ``next_beat_low`` of
``sx_lane_test_if``. These reach the network a cycle before the beat, from
registers as the sequencer's rotation does. In the cycle before the beat
each group picks its level selects (the decode rotation, the test rotation,
or the one-hot level of a leg beat in its receiver) and the loads of its
network input and first stage register, and registers them beside the decode
selects. The group, leg kind and role are taken from the same cycle, because
they do not change while beats run. Between beats the steering registers
hold their own value and the selects are unused. Every first-stage select
and load of a slice therefore leaves a register of its own group in both
modes, and each beat keeps its cycle. Only the test vectors enter in the
beat's own cycle, as the bank's read data does. The checkers
``sx_test_sweep_chk`` and ``sx_shift_network_chk`` assert that
``next_valid`` equals the beat's valid a cycle later while a test runs, and
that every other ``next_*`` field of a valid beat equals its beat field.

Yosys merges flops that have the same inputs, which would fold the copies
of each group back into one flop that drives every lane. The copies are
declared ``(* keep *)`` in the RTL, and ``syn/synth.tcl`` marks the flops
that drive such a signal keep before the first ``opt``, so ``opt_merge``
leaves them apart. The ``wreduce`` pass does not look at the attribute. It
folds the bits of one flop cell that share a D input, and the 25 bits of the
leg mode (``leg_mode_q``), which all take ``test.active && test.leg``, are
one cell after ``proc``, so a plain ``wreduce`` makes them one flop.
``syn/synth.tcl`` runs
``wreduce`` on everything but the kept objects (``wreduce a:keep %n``), and
the leg mode keeps one flop per group. With this, ``make synth
UNIT=sx_shift_top`` gives 369,422 cells, 22,760 flops, 42,163 µm² and a
worst slack of 1,189.4 ps (register to register 2,267.3 ps), with Yosys
97 s and OpenSTA 99 s. A run with a plain ``wreduce`` gave 369,413 cells
and 22,736 flops with the same slack. The worst path carries a test vector from ``test_data`` through the first stage
into a slice's stage register, within the 1,200 ps input delay. A report
from the lane-test ports on the same netlist (OpenSTA, outside ``make
synth``) finds no path from any other lane-test field to a slice register,
and the worst path from one of them ends at a group's select register with
1,413.5 ps of slack (``test_group`` into ``high_select_q``). Before the
group test selects were registered, the same run gave 369,688 cells, 22,686
flops, 42,166 µm² and a worst slack of 787.5 ps, from ``test_leg_level``
into a slice's stage register. An earlier run without the keep gave 21,678
flops. The array alone (``make synth UNIT=sx_np_top``) gave 651,615 cells
and a worst slack of -8,945.2 ps before its change, on the lane index
(``a_index[1]``, 1,625 load pins). The runs of the array since are in the
macro fan-out table below, the latest with 709,747 cells and a worst slack
of 986.2 ps.

The worst path of the full core,
at -10,888.9 ps, runs from ``p1_valid`` in the sequencer's issue stage
through one ``AO21x1`` in the array that drives the offset input of all 400
lanes. Each module is mapped without the load of the ports it drives in
other modules, so a net that crosses into many instances keeps a single
small driver until layout buffers it.

After the store and sequencer timing changes, both were synthesized again
on their own, hierarchically and with the port budget of
``syn/constraint.sdc``. The store (``make synth UNIT=sx_llr_store``) gave
90,208 cells, 252 macros, 79,920 µm² and a worst slack of 537.3 ps (register
to register 2,395.9 ps). The sequencer (``make synth UNIT=sx_seq_top``) gave
58,406 cells and a worst slack of 491.7 ps (register to register 2,130.0 ps).
The array and the full core were not run again on that RTL.

The lookaside units were synthesized in the lookaside top with the core as
a black box (``make synth UNIT=sx_ldpc_lookaside SYN_BLACKBOX=sx_ldpc_core``,
Yosys 6 minutes at 0.9 GB). Paths into and out of the core are not timed in
this run.

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Macros
     - Area (µm²)
     - Worst slack (ps)
   * - ``u_ring`` (``sx_front_ring``)
     - 11,607
     - 0
     - 1,531
     - 1,180.3
   * - ``u_ring_regs`` (``sx_front_ring_regs``)
     - 1,494
     - 0
     - 205
     - 1,465.2
   * - ``u_llr_dma`` (``sx_intake_dma``)
     - 24,427
     - 16
     - 7,694
     - 936.9
   * - ``u_res_dma`` (``sx_out_dma``)
     - 43,073
     - 9
     - 8,505
     - 1,137.6
   * - ``u_host_arbiter`` (``sx_host_arbiter``)
     - 2,765
     - 0
     - 245
     - 1,435.2
   * - ``sx_ldpc_lookaside`` without the core
     - 83,367
     - 25
     - 18,181
     - 529.8

An earlier run with the core included (``make synth UNIT=sx_ldpc_lookaside
SYN_TIME_LIMIT_H=2``, on the same RTL as the third run of the inline core)
gave 1,724,681 cells, 170,923 flops, 552 macros,
437,659 µm² and a worst slack of 19.9 ps, with no failing endpoint. The
worst path is combinational from ``apb_paddr[0]`` through the ring registers
and the core's register decode to ``apb_pslverr``, within the 1,200 ps input
and output budgets. The worst register-to-register slack is 961.0 ps, from
the combiner's slot-buffer ring to the rate recovery's intake buffer macros.
Yosys took 35 minutes at a peak of 1.9 GB and
OpenSTA 10 minutes at a peak of 6.5 GB.

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Flops
     - Macros
     - Area (µm²)
     - Worst slack (ps)
   * - ``u_core`` (``sx_ldpc_core``)
     - 1,641,758
     - 156,774
     - 527
     - 419,493
     - 659.7 (``u_front``)
   * - ``u_ring`` (``sx_front_ring``)
     - 11,607
     - 1,916
     - 0
     - 1,531
     - 732.6
   * - ``u_ring_regs`` (``sx_front_ring_regs``)
     - 2,082
     - 338
     - 0
     - 288
     - 938.2
   * - ``u_llr_dma`` (``sx_intake_dma``)
     - 22,442
     - 3,766
     - 16
     - 7,465
     - 793.3
   * - ``u_res_dma`` (``sx_out_dma``)
     - 44,027
     - 8,026
     - 9
     - 8,638
     - 779.4
   * - ``u_host_arbiter`` (``sx_host_arbiter``)
     - 2,765
     - 103
     - 0
     - 245
     - 1,422.3

The job front end keeps the code-block CRC bitmap of its 32 jobs (32 × 160
bits) behind the RAM wrapper, and passes the memory check. An earlier run,
with the bitmap still in flops, gave 101,039 cells and failed that check.
Its worst path runs from the input ``cfg_failed_groups[0]`` to the output
``apb_prdata[0]``.

Flattened, the full core and the node-processor array did not finish on the
shared machine, which is why the full core is synthesized hierarchically
(see above):

.. list-table::
   :header-rows: 1

   * - Unit
     - Run
   * - ``sx_ldpc_inline``
     - Stopped after 39 minutes, still in Yosys's coarse optimization, at a
       peak of 2.5 GB, because its mapping could not finish in the time left.
       An earlier run spent about 20 minutes in the ``check`` pass without
       finishing it.
   * - ``sx_np_top``
     - One run was ended by the machine's out-of-memory handling at 4.8 GB
       after 34 minutes. The next was stopped after 57 minutes, still in
       Yosys's fine optimization, at a peak of 4.8 GB. An earlier run was
       stopped after about 16 minutes in the ``share`` pass.

The slack figures are an estimate before placement. ABC buffers the nets it
maps, but a net that fans out to macro pins or to many ports is left with its
single driver. The layout flow buffers such nets, so only the layout slack is
a timing result. A net that drives hundreds of macro pins must still be
fixed in the RTL, because its buffer tree spans the whole macro field.

Failing paths
~~~~~~~~~~~~~

The first unit runs failed the estimate on these paths: the store before
its addresses were registered beside each macro group, and the combiner in
the run of the synthesis table above, before its context lookup was
registered. Each path is fixed in the present RTL, and both units meet the
clock in their later runs. Levels count the cells on the path.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start and end
     - Slack (ps)
     - Levels
     - Fix
   * - ``sx_llr_store``
     - from ``readout_rd_en`` through the read-address select of the store to
       ``rd_written`` of bank 0. One inverter drives ``rd_addr[4]`` to 252
       ``raddr_in`` pins and 4 gates.
     - -8,874.8 (-6,424.5 at ``raddr_in``, -475.2 at ``ren_in``)
     - 11
     - Register the read address and enable in the bank, one copy for each
       group of 16 macros, from their values of the cycle before. The
       sequencer and the readout must then send the read a cycle early (the
       inputs of their read registers), and the store must form each bank's
       enable from the next state of its bank select, so the read latency
       does not change. Made: each bank is 13 groups of macros, each with its
       own address, enable and write-data registers fed a cycle early, and
       the unit meets the clock (+493.6 ps).
   * - ``sx_llr_store``
     - from ``load_bank`` through the write-address select of the store to
       ``written[82]`` of bank 0. One inverter drives ``bank_wr_addr[0]`` to
       126 ``waddr_in`` pins and 8 gates.
     - -3,618.5 (-2,379.9 at ``waddr_in``, -336.6 at ``wen_in``)
     - 8
     - The same for the write address and enable, from the store's load
       column register and the array's write register a cycle early. Made
       with the read address.
   * - ``sx_harq_combiner``
     - from the input ``ctx_slot[0]`` through the context table to the
       output ``ctx_ready``
     - -578.0 (2,378.0 ps against 1,800 ps)
     - 23
     - Take the request into a register and answer ``ctx_ready`` from the
       state of that register alone, so the ready does not depend on the
       slot lookup in the same cycle. Made: the context table registers the
       flags of the requested slot in the request cycle and checks the
       parameters in the next, so ``ctx_ready`` leaves flops only, and
       ``make synth UNIT=sx_harq_combiner`` meets the clock on another path
       (see Macro fan-out).

Legs by position
~~~~~~~~~~~~~~~~

Each slice builds only the legs that some repair mode takes at its
position. ``sx_shift_network`` passes the four leg masks of a position to
its ``sx_shift_slice`` as parameters (``HIGH_NEAR``, ``HIGH_FAR``,
``LOW_NEAR`` and ``LOW_FAR``, one bit a level). A side without a near leg
at a level has no shift select there and passes its input on, and a side
without a far leg has no far select. The default of every mask is all
ones, which the shift group layout part uses.

A lane on the high path of a rotation by s takes the lane s above it, and
on the low path the lane Z - s below it, and every lane that the column
passes on the way lies below Zc. Lane x therefore shifts at level k on the
way to an output exactly when x + 2^k < Zc (high side) or x >= 2^k (low
side). The leg it takes is set by the physical distance to the logical lane
2^k away: 2^k is the near leg and 2^k + 16 the far leg past a skipped
group. ``dv/unit/shift/shift_ref.py`` walks every repair map that the repair
manager builds (54 maps: full width with no failed group or with one of the
25, and half width on the low or the high groups with no failed group or
one in that half) and every lifting size, and finds that 9,716 of the
14,400 legs of the 400 positions are taken. They are exactly these, where
p is the physical lane and i = p mod 16:

.. list-table::
   :header-rows: 1

   * - Leg
     - Built at level k where
     - Not built, for example
   * - high near
     - p + 2^k < 400
     - levels 7 and 8 above position 271 and 143
   * - high far
     - i + 2^k >= 16 (the level crosses a group edge) and p + 2^k + 16 < 400
     - levels 0 to 2 of lane 9, every level of a position above 383
   * - low near
     - p - 2^k >= 0
     - levels 7 and 8 below position 128 and 256
   * - low far
     - i < 2^k and p - 2^k - 16 >= 0
     - levels 0 to 3 of lane 9, every level below position 32

A shift at a level whose leg is not built never lies on the way to an output
below Zc, so the masks change no output of any mode. The group test takes
the same legs: the column test rotates within the group, whose levels below
4 have their near source inside it, and the leg test skips a level and side
whose source group lies outside the array. ``make test-shift`` compares
every slice's elaborated masks with the legs that the repair modes take
(``leg_map``), and the ``shift_network`` proof of ``make formal`` (bmc over
every Zc from 2 to 384, every rotation and every full-width repair map)
passes on the per-position slices. The 400 slices form 114 distinct
variants. In the full-core run of 1ad0e25 the shift network maps to 255,286
cells, against 369,565 on fa0d56a, whose slices built every leg. In the
netlist of ``make faultsim`` the slice of position 89 with
its lane maps to 2,238 cells, against 2,510 with every leg built.

The zero source of a level (``high_none``, ``low_none``) is never on the way
to an output either, in a decode or in a group test: a source beyond the
logical groups or below lane 0 is outside [0, Zc), and the leg test opens
the zero source of its receiver. It is kept, because it holds the lanes
that carry no column at zero, and its stuck-at-0 faults cannot change a
response.

Macro fan-out
~~~~~~~~~~~~~

A net that reaches many macro pins keeps its single driver until layout
buffers it across the macro field, so every enable and address of a macro
group should leave a register beside its macros, as in the check store of the
array. ``macro_fanout.rpt`` of each run lists the drivers of more than eight
macro input pins. The unit runs below were made hierarchically, each with its
make target, on the RTL of this document, except the job front end, whose job
delivery and dispatch changed after its run. A layout part is named as it is
(``make synth UNIT=sx_intake_dma_part RTL_F=rtl/sx_ldpc_lookaside.f``).

.. list-table::
   :header-rows: 1

   * - Unit (make target)
     - Nets into more than eight macro pins
     - Change
     - After the change
   * - ``sx_llr_store`` (``make synth UNIT=sx_llr_store``)
     - 336, each 10 pins: the read and write address registers of the 24
       five-column macro groups
     - Each group's RAM is split into parts of at most three macro columns
       (192 and 128 bits), and each part registers its own enables and
       addresses from the store's next-cycle access.
     - none. 95,715 cells (95,037 before), 9,048 flops (8,592), 252 macros,
       80,906 µm² (80,614), worst slack 463.4 ps as before, register to
       register 2,375.0 ps (2,378.8).
   * - ``sx_intake_dma`` (``make synth UNIT=sx_intake_dma_part
       RTL_F=rtl/sx_ldpc_lookaside.f``)
     - 14, each 16 pins: the read and write pointers of the 256-beat buffer
       (two macro rows of eight)
     - The buffer is split into parts of one macro row, and each part keeps
       its own copy of both pointers.
     - none. 15,537 cells (15,407 before), 16 macros, 6,496 µm² (6,490),
       worst slack 1,120.0 ps (1,104.5).
   * - ``sx_out_dma`` (``make synth UNIT=sx_out_dma_part
       RTL_F=rtl/sx_ldpc_lookaside.f``)
     - 12, each 9 pins: the buffer pointers and the read and write enables
       of the 514-bit beat buffer
     - The two half flags of each beat move to a RAM of their own, which is
       64 bits and maps to flops, so the data fills exactly eight macros.
     - none. 24,401 cells (24,015 before), 8 macros (9), 5,625 µm² (5,849),
       worst slack 387.7 ps (394.0).
   * - ``sx_rate_recovery`` (``make synth UNIT=sx_rate_recovery``)
     - 56, each 16 pins: the read and write addresses of the four intake
       buffer RAMs (two macro rows of eight)
     - Each RAM is split into two slices of four macro columns, and each
       slice registers its own enables and addresses a cycle ahead, from
       the arriving piece, the add stage or the combiner's request. The
       512 read data flops at the output are removed, so the combiner's
       read latency stays at two cycles.
     - none (144 slice registers, checked by name in the netlist). 169,521
       cells, 13,696 flops, 64 macros, 37,470 µm², worst slack 589.9 ps
       (``ctx_valid`` to the port ``runs_ready``), register to register
       1,286.8 ps, on b424b89. Two OpenSTA queries run by hand on the
       same netlist give 938.4 ps of slack for the read data within the
       1,200 ps output budget and 1,334.5 ps into a slice address register.
   * - ``sx_harq_combiner`` (``make synth UNIT=sx_harq_combiner``)
     - 14, each 24 pins: the read address of the slot RAM from the combine
       pass and its write address (``{r_slot, id_beat[r_id]}``)
     - The slot RAM is split into one RAM per row of eight macros, and each
       row registers its own read and write enables and addresses. The
       write is registered from the AXI read handshake, where the beat
       count advances, and lands in the cycle of the unregistered write.
       The read
       is registered from the pass's request, and the pass adds the stored
       beat straight from the RAM in the stage that held its register
       before, so the pass keeps its depth and ``test-harq`` its combine
       rates.
     - none. 182,762 cells (184,129 before), 27,638 flops (28,104), 36
       macros, 34,225 µm² (34,527), worst slack 366.5 ps (409.3) on the
       same port-to-port path from ``ibuf_full_valid`` to ``ibuf_rd_en``
       within the 600 ps through budget, register to register 1,637.1 ps
       (1,347.6). ``sx_sb_dma`` alone 19,069 cells (20,023) and worst slack
       1,242.3 ps (1,269.5).
   * - ``sx_np_array`` (``make synth UNIT=sx_np_top``)
     - 28: the read and write enables and addresses of the Q RAM (16 nets,
       each 69 pins), the write address of the sign store
       (``write_edge``, 7 nets, each 35 pins) and its read address
       (``np.p1_next_edge``, 7 nets, each 35 pins)
     - The Q RAM read and write enables and addresses are registered per
       slice of six macro columns a cycle ahead. The sign store is split
       into seven slices of one macro column, each with its own enable and
       edge registers, and keeps the edges for its write address in flops
       of its own (see the Q RAM paragraphs above).
     - none. 709,747 cells, 52,274 flops, 162 macros, 202,509 µm², worst
       slack 986.2 ps from the port ``lanes_data[0]`` to a lane's
       magnitude register within the 1,200 ps input delay, register to
       register 1,541.1 ps (Yosys 107 s, OpenSTA 161 s at 2.7 GB). The run
       before the change gave 669,838 cells, 51,286 flops, 198,155 µm²
       and -525.5 ps, from the port ``p2_valid`` to the Q RAM read enable
       (register to register 501.6 ps), on older RTL of the array.
   * - ``sx_job_front`` (``make synth UNIT=sx_job_front``)
     - none
     -
     -

Size against function
~~~~~~~~~~~~~~~~~~~~~

The shift network and the node-processor array hold most of the decoder's
logic. Their operators were counted in the RTL and compared with what the
function needs. The shift network's figures are those of the earlier run in
the synthesis table above, before its slices were built per position.

The shift network rotates within Z, which a single log shifter cannot do, so
it forms a rotation up by s and one down by Z - s and merges them per lane.
Each of the two networks has 9 levels, and each level of a lane bit is a
select between the bit and a source that is the near lane, the lane one
group further (past a disabled group) or zero. The function therefore needs
2 × 9 × 4,000 = 72,000 such selects and 4,000 merge muxes, and the two stage
cuts hold both networks, so a lane has 50 flops.

.. list-table::
   :header-rows: 1

   * - Shift network
     - Needed
     - Built
   * - level selects (three sources and the bit)
     - 72,000
     - 72,000
   * - flops
     - 20,000 and the select registers
     - 21,065
   * - logic cells
     - about 72,000 AO222-class cells and the select decode
     - 263,177, about 3.5 for each select or merge mux

The structure matches the function, so the excess lies in the mapping. The
netlist has about 3.5 cells for each select, where one AO222 with a decoded
select would do. Two rewrites of the slice were synthesized on their own
with ``make synth UNITS=sx_shift_slice``, against 891 cells and 100 µm² for
the slice as it stands. Decoding each level's three selects once per lane
and forming each bit as one AND-OR of three terms gave 1,015 cells and
110 µm². Leaving the four stage registers ungated in an unused column, which
the function allows because such a column's input and output are gated and
its sources are cut off, gave 1,031 cells and 109 µm². Neither rewrite was
kept, and the excess was not traced further.

Each node-processor lane needs, for the layered min-sum update, one adder
for Q = P - R_old, one for P = Q + R_new, one offset subtraction, the two
comparisons that keep min1 and min2, and the check state of the three layers
in flight. The lane in ``rtl/np/sx_np_lane.sv`` builds more than that (flops
from ``make synth UNITS=sx_np_lane``, operators counted in the RTL):

.. list-table::
   :header-rows: 1

   * - Per lane
     - Needed
     - Built
   * - 11-bit adders
     - 2
     - 4
   * - offset subtractions with the clip at 63
     - 1
     - 1
   * - saturations to 10 bits
     - 2
     - 2
   * - index comparisons
     - 2
     - 2
   * - flops
     - about 90 (57 of check state, column, Q and result)
     - 123

The array reads the sign store and the check store a cycle ahead, so the
old message arrives with its column and the lane forms Q once. The two
extra adders apply the old message's sign and form the negation of Q, which
has an adder of its own to keep the negation off the path into the message
magnitude. The extra flops hold the old check state for the rest of a
layer, the arriving column and the last Q, as listed in
``dv/known_issues.txt``.

Layout
~~~~~~

The layouts up to the node-processor group part ran alone with ``nice make
pnr PNR_UNIT=<unit> PNR_CORES=4`` on the shared machine, which other builds
kept at a load of 11 to 22. The later parts ran two at a time with
``PNR_CORES=3``, beside other layouts, at a load of 12 to 28. Cells are those
of the routed design without fill, decap and tap cells, and the area is the
cells' own area. Run time and peak memory are those of the whole flow
(``time.log``, summed over a resumed layout's runs). The store group,
result writer, gather and row walk runs and the third attempt at the
soft-buffer DMA part ran up to three at a time with ``PNR_CORES=3``. They
and the first attempt at the layer-order ROM used the SDC of dc4e149, which counted the
minimum input delay from the reference register and the maximum input delay
and the output delays from the ideal clock edge. The soft-buffer DMA part's
fourth attempt, ``sx_online_test``, the node-processor lane, the intake part,
the shift group part, the job delivery part, the job calculator part, the
rate recovery's job setup, the combine pass part, the layer walk part and
the layer-order ROM ran with the current SDC (see Constraints), with
the core counts given with each below, and every other run used the SDC of
59ba27d, which counted every port delay from the ideal clock edge. A result
that says "RTL before" marks a part whose RTL has changed since its run, and
a result that names a commit ran on that commit's RTL. A row with "after synthesis" gives the cell count
of the flow's synthesis (macros included), and a slack "after global
routing" is that of the flow's global-route report, on estimated
parasitics.

.. list-table::
   :header-rows: 1

   * - Unit or part
     - Cells
     - Macros
     - Cell area (µm²)
     - Core (µm²)
     - Setup slack WC / BC (ps)
     - Hold slack WC / BC (ps)
     - Router DRC
     - Run time
     - Peak memory
     - Result
   * - ``sx_online_test``
     - 14,536
     - 0
     - 1,850
     - 5,244
     - 1,070.2 / 1,450.4
     - 95.6 / 45.7
     - 0
     - 14.9 min
     - 7.09 GB
     - passed (current SDC, RTL of 7da1c2f)
   * - ``sx_np_lane``
     - 1,702
     - 0
     - 209
     - 558
     - 254.1 / 444.9
     - 70.6 / 34.9
     - 0
     - 5.1 min
     - 1.61 GB
     - passed (current SDC, RTL of 7da1c2f)
   * - ``sx_shift_group_part``
     - 9,302
     - 0
     - 1,185
     - 3,311
     - 969.3 / 1,349.5
     - 149.7 / 70.9
     - 0
     - 13.4 min
     - 5.11 GB
     - passed (current SDC, RTL of 7da1c2f)
   * - ``sx_np_group_part``
     - 25,861
     - 4
     - 3,107 and 6,224 of macros
     - 25,817
     - 52.0 / 348.5
     - 73.2 / 33.5
     - 0
     - 156 min
     - 13.1 GB
     - passed at the third attempt (two earlier attempts killed in
       detailed routing)
   * - ``sx_store_bank_part`` (no longer in the plan)
     - 18,997 after synthesis
     - 126
     - not reached
     - 106,046 and 148,469
     - not reached
     - not reached
     - not reached
     - stopped at 50 min and at 81 min
     - 1.5 GB and 0.69 GB, up to detailed placement
     - stopped twice in detailed placement
   * - ``sx_seq_walk_part``
     - 8,610
     - 0
     - 965
     - 2,832
     - 56.7 / 352.9
     - 95.3 / 47.6
     - 0
     - 45.3 min
     - 6.39 GB
     - passed (current SDC, RTL of 7da1c2f)
   * - ``sx_out_sender_part``
     - 9,564
     - 4
     - 1,293 and 1,124 of macros
     - 6,526
     - 114.2 / 378.1
     - 20.0 / 7.0
     - 0
     - 45 min
     - 4.6 GB
     - passed
   * - ``sx_front_deliver_part``
     - 11,048
     - 6
     - 1,590 and 1,685 of macros
     - 8,783
     - 1,174.3 / 1,494.6
     - 104.2 / 40.6
     - 0
     - 46.3 min
     - 6.45 GB
     - passed (current SDC, RTL of 7da1c2f)
   * - ``sx_raterec_setup``
     - 5,023
     - 0
     - 758
     - 1,970
     - 1,292.4 / 1,582.3
     - 55.1 / 26.6
     - 0
     - 11.7 min
     - 4.73 GB
     - passed (current SDC, RTL of 7da1c2f)
   * - ``sx_lookaside_front_part``
     - 13,708
     - 0
     - 1,921
     - 6,348
     - 16.2 / 323.1
     - 38.3 / 48.3
     - 0
     - 35 min
     - 5.5 GB
     - passed
   * - ``sx_intake_dma_part`` (no longer in the plan)
     - 20,345
     - 16
     - 2,452 and 4,494 of macros
     - 18,327
     - 442.0 / 529.2
     - 48.5 / 8.4
     - 0
     - 61 min
     - 8.9 GB
     - passed (RTL before the buffer pointer copies of each macro row)
   * - ``sx_llr_intake_part``
     - 23,071
     - 0
     - 3,054
     - 12,141
     - 412.6 / 517.0
     - 91.7 / 42.7
     - 0
     - 24.8 min
     - 10.82 GB
     - passed (current SDC, RTL of 7da1c2f)
   * - ``sx_harq_plan_part``
     - 14,599
     - 0
     - 2,248
     - 5,818
     - 246.1 / 438.4
     - 30.7 / 47.3
     - 0
     - 51 min
     - 5.8 GB
     - passed
   * - ``sx_front_calc_part`` (no longer in the plan)
     - 6,889
     - 0
     - 1,038
     - 2,870
     - 1,219.6 / 1,516.6
     - 94.6 / 44.9
     - 0
     - 16.5 min
     - 3.15 GB
     - passed (current SDC, RTL of 7da1c2f)
   * - ``sx_raterec_accum_part`` at 4 lanes a word
     - 17,927
     - 8
     - 2,149 and 2,247 of macros
     - 12,278
     - 477.3 / 1,194.6
     - 46.7 / 19.9
     - 0
     - 53 min
     - 7.0 GB
     - passed (RTL before the registered intake-buffer RAM slices)
   * - ``sx_harq_stage_part``
     - 21,522
     - 0
     - 2,729
     - 7,390
     - 292.4 / 459.1
     - 45.1 / 50.9
     - 0
     - 61 min
     - 6.7 GB
     - passed
   * - ``sx_sb_dma_part``
     - 22,281
     - 24
     - 2,873 and 6,742 of macros
     - not recorded
     - 265.6 / 443.9
     - 80.7 / 18.6
     - 0
     - 170.8 min over two runs
     - 18.25 GB
     - passed at the fourth attempt (current SDC, 30 ps hold margin, RTL of
       eda011e, detailed routing resumed after an out-of-memory kill)
   * - ``sx_harq_ctx_part``
     - 17,703
     - 6
     - 2,235
     - 10,884
     - 33.5 / 317.9
     - 35.2 / 13.8
     - 0
     - 50 min
     - 6.8 GB
     - passed
   * - ``sx_harq_pass_part``
     - 14,430
     - 0
     - 1,957
     - 5,240
     - 40.6 / 339.0
     - 67.2 / 33.9
     - 0
     - 14.7 min
     - 5.54 GB
     - passed (current SDC, RTL of 7da1c2f)
   * - ``sx_store_group_part``
     - 8,509
     - 10
     - 807 and 2,809 of macros
     - 13,548
     - 816.5 / 1,266.1
     - 30.1 / 5.7
     - 0
     - 68.5 min over two runs
     - 5.75 GB
     - passed at the second attempt (30 ps hold margin)
   * - ``sx_raterec_walk_part``
     - 16,669
     - 0
     - 2,513
     - 6,979
     - 69.3 / 952.6
     - 55.9 / 24.3
     - 0
     - 31 min
     - 6.36 GB
     - passed
   * - ``sx_raterec_accum_part`` at 16 lanes a word
     - 42,792
     - 16
     - 5,083 and 4,494 of macros
     - 26,895
     - 166.0 / 1,018.1
     - 74.5 / 4.0
     - 0
     - 125.4 min
     - 17.04 GB
     - passed (current SDC, RTL of 7da1c2f)
   * - ``sx_out_gather``
     - 22,075
     - 0
     - 3,172
     - 8,946
     - 1,427.6 / 1,601.9
     - 97.3 / 41.7
     - 0
     - 129.5 min over two runs
     - 9.44 GB
     - passed (detailed routing resumed after an out-of-memory kill)
   * - ``sx_out_dma_part``
     - 24,849
     - 8
     - 3,501 and 2,247 of macros
     - 15,858
     - 220.6 / 428.8
     - 62.5 / 0.3
     - 0
     - 108.3 min over two runs
     - 9.52 GB
     - passed, resumed once after an out-of-memory kill
   * - ``sx_layer_rom``
     - 24,918
     - 0
     - 2,563
     - 10,716
     - 442.4 / 1,084.9
     - 103.6 / 49.1
     - 0
     - 71.5 min
     - 11.01 GB
     - passed at the second attempt (current SDC, RTL of 7da1c2f)

The lookaside front part passes at 30 % utilization with a setup margin of
50 ps in timing repair, on three cores beside another layout. Its first
attempt, at the shared settings, was killed by the kernel's out-of-memory
handler in detailed routing. The router needed six iterations (2,477, 186,
83, 3, 3 and 0 violations). The worst setup path at WC is the pass-through of
``sx_front_ring_regs`` from ``apb_paddr[1]`` to ``core_paddr[9]``, with
584 ps of the 600 ps that the port budget leaves for a path from port to
port. It compares the address with every register held in the part (four
OR gates in series), forms the pass-through start from it with the setup
phase, the bus state and the push turn, and selects the host's address,
write data and controls onto the core bus through one select net, which
buffers spread over the 47 multiplexed bits. Global routing left this path
2.36 ps short after repair, so the margin did not close it before routing.
The extracted parasitics of the routed design give it 16.2 ps. The path is combinational in the RTL from the host's APB
input to the core's APB output. In the lookaside top it goes on into the
core, which the part leaves out.

The part of the lookaside LLR reader passes on two cores beside another
layout. Its first attempt, at the shared settings, stopped in clock tree
synthesis when hold repair reached the tool's buffer limit (RSZ-0060) with
3,460 buffers added and 73 ps still missing. With the limit raised, the repair
added 4,727 hold buffers, which make up most of the difference between the
part's 20,345 cells and the 14,211 of its wrapper's own synthesis
(``syn/synth.py unit``). The router needed five iterations (5,514, 777, 610,
103 and 0 violations). The peak of 8.9 GB, in detailed routing, is more than
a part of this size took before. The worst setup path at both corners runs
from ``rst_n`` to ``host_rready``. The worst hold path at BC runs from the
read pointer to the read address of a beat-buffer macro, and at WC from
``job_addr[6]`` into the job queue.

The intake part runs with a core at 25 % utilization and a place density
of 0.40, set in its own block of ``syn/config.mk``, because a layout at
35 % utilization still had 295 violations in the third optimization
iteration of detailed routing after 2 h 32 min. On the present RTL, with the
eight-beat FIFO in two slices and the count of packets of jobs that are not
decoded, it was laid out with eight cores beside testbench builds but no
other layout or synthesis (``make pnr PNR_UNIT=sx_llr_intake_part
PNR_CORES=8``). The router finished in five iterations (6,976, 1,193, 781,
18 and 0 violations) and 12.8 minutes, at a peak of 10.8 GB. Its worst setup
path at both corners runs from the input ``rst_n`` to the output
``llr_in_tready``, a path through the part with 600 ps of budget. Its worst
hold path at both corners stays inside the intake, from a read pointer of
the beat FIFO's lower slice (``u_beat_fifo_low.rd_ptr[2]``) into a register
behind the FIFO.

The HARQ planner part passes with every net routed. The rate recovery's job
setup was laid out on the present RTL with the current SDC (``make pnr
PNR_UNIT=sx_raterec_setup PNR_CORES=2``, beside another layout and a CI
run) and routed in six iterations (1,038, 94, 39, 3, 3 and 0 violations) in
8.0 minutes. Its worst setup path at both corners runs from the input
``in_valid`` into the setup's registers, and its worst hold path at both
corners stays inside the setup (``a_rank`` to ``b_rank``).

The four-lane part of the rate-recovery accumulation (``make pnr
PNR_UNIT=sx_raterec_accum_part PNR_CORES=2``) has every net routed after six
router iterations (5,699, 889, 743, 58, 1 and 0 violations), which took 40
of the flow's 53 minutes. Its worst setup path at WC runs
from the combiner's ``rd_buffer`` port through the valid-flag lookup into
``q_written``. Its lane rotates and combiner window have two of the six mux
stages of the 64-lane module, so their paths are shorter than in the
product.

``sx_online_test`` was laid out on the present RTL, with the epoch
manager's closing terms and the 322-beat group test, on eight cores after
the intake part's detailed routing had ended and beside the synthesis of
the inline top (``make pnr PNR_UNIT=sx_online_test PNR_CORES=8``). It has every net routed after seven
router iterations (4,809, 851, 578, 3, 1, 1 and 0 violations) in 9.1
minutes, at a peak of 7.1 GB. Its worst setup path at WC runs from the input
``lane_test_resp_valid`` into the group test's beat source register
(``u_sweep.lane_test.next_beat_source[3]``), and at BC from ``rst_n`` into
the repair map. Its worst hold path at both corners runs inside the epoch
manager, from the open epoch's number into the oldest-epoch register
(``u_epochs.oldest[7]``).

The node-processor lane was laid out on the present RTL with the current
SDC (``make pnr PNR_UNIT=sx_np_lane PNR_CORES=2``, beside another layout and
a CI run). It routed in four iterations (324, 54, 33 and 0 violations). Its
worst setup path at both corners runs through the lane from the input
``store_slot[0]`` to the output ``store_state[8]``, which has 600 ps of the
port budget, and its worst hold path at both corners stays inside the lane,
from ``q_value[5]`` to ``last_q[5]``. The setup slacks and the BC hold slack
equal those of the earlier run with the SDC of 59ba27d, because the path at
each lies inside the lane or runs from port to port, where the insertion
delays of the two port delays cancel.

The shift group part was laid out on the present RTL with the current SDC
(``make pnr PNR_UNIT=sx_shift_group_part PNR_CORES=6``, beside the
synthesis of the inline top and testbench builds). It has every net routed
after seven router iterations (4,194, 1,009, 857, 50, 3, 3 and 0
violations), which took 9.2 minutes. Its worst setup path at both corners
runs from the input ``high_far_class[0]`` into a level register of a slice,
and its worst hold path at both corners stays inside lane 12, from a level
register into the slice's output register. Its 16 lanes map to 9,302 cells,
or 581 a lane, against 638 a lane for the whole network in the full-core
synthesis of 1ad0e25, which also holds the repair map decode and the
per-group select registers that the part leaves out.

The node-processor group part was placed, clock-tree built and globally
routed. The flow's global-route report gives a worst setup slack of
213.4 ps at WC, on the path from the input ``q_ram[163]`` to the output
``q_sign[14]`` through a lane, and a worst hold slack of 1.3 ps at BC, into a
check-store macro, after 8 hold buffers. Both attempts were killed by the
kernel's out-of-memory handler in the first iteration of detailed routing,
when the machine ran out of memory: ``make pnr`` with four cores at a peak
of 10.9 GB, 29 minutes into the flow and with 1,448 violations at 30 % of
the iteration, and ``make pnr-resume`` with three cores at 9.5 GB, 7
minutes after it resumed from the global route. The router held 7.4 to 7.6 GB
at 20 % of the iteration, against 3.3 GB for ``sx_online_test``.

The third attempt (``make pnr PNR_UNIT=sx_np_group_part PNR_CORES=6``) ran
first in its session, with no other layout or full-core synthesis beside it
until its detailed routing ended, but beside Verilator builds, tests and
unit syntheses that kept the load average at 25 to 35. Detailed routing took 102 minutes and eight
iterations, from 6,475 violations after the first to none, and the whole
flow took 156 minutes at a peak of 13.1 GB of resident
memory (``time.log``). The part's RTL (``sx_np_group``, ``sx_np_lane`` and the check-store
share of the RAM wrapper) is the same as that of this document, and the run
used the SDC of 59ba27d.

The store bank part has 12,023 ports, which fill 88 % of the pin slots of
its 328 µm die. Its 126 macros were placed in 216 s, but global placement
diverged (GPL-0998) after its routability mode had inflated the cells by
133 %, and went back to its iteration 673 at an overflow of 0.194. It left
8,532 of the standard cells on top of the macros. Detailed placement was
still moving them after 21 minutes, when the run was stopped so that the
node-processor group could start. This counts as the part's first attempt.

The second attempt (``make pnr PNR_UNIT=sx_store_bank_part PNR_CORES=3``)
turned off the routability and timing modes of global placement
(``GPL_ROUTABILITY_DRIVEN = 0``, ``GPL_TIMING_DRIVEN = 0``) and gave the part
a die at 25 % utilization (387 µm, core 148,469 µm²), where its ports take
75 % of the 16,080 pin slots. These settings sit in the part's own block of
``syn/config.mk``. Global placement then converged at iteration 412 with an
overflow of 0.098. The resizer found 5,361 slew and 200 capacitance
violations and inserted 12,890 buffers in 4,870 nets, and after it 6,205 of
the 61,320 instances stood on macros, because the macro placer spread the
126 macros over the whole die. Detailed placement was stopped after
25 minutes, 81 minutes into the flow at a peak of 0.69 GB, on a machine at a
load of about 24, because routing could not have finished in the time left.
With two attempts made, the part is listed in ``dv/known_issues.txt``.

The store is laid out through ``sx_store_group_part``, one of the 13
macro groups of a bank with its share of the scatter (see Layout parts),
because the whole bank needs about 12,000 ports and a die that the flow did
not place in 81 minutes. The part has 5,494 cells after the flow's synthesis
and 2,233 port bits. Its 10 macros are placed by hand in two rows of five
(``syn/pnr_macro_rows.tcl``), and ``make pnr-step PNR_UNIT=sx_store_group_part
PNR_STEP=floorplan`` set them in a block of 65.8 by 69.2 µm in the middle of a
118.6 µm die (core 13,561 µm² at 25 % utilization), one RAM row a macro row,
with 12 µm channels between the back-to-back pairs.

The first layout (``make pnr PNR_UNIT=sx_store_group_part PNR_CORES=4``,
with the SDC of dc4e149) routed every net with no router DRC violation in
42 minutes at a peak of 6.1 GB, and met setup by 813.6 ps at WC and
1,263.0 ps at BC. It failed hold at BC by 11.6 ps, from a test-data
register of the scatter (``test_data_q[38]``) into the write data of a
macro of the group's second RAM part, and held by 18.3 ps at WC.

The second layout keeps a hold margin of 30 ps in repair
(``HOLD_SLACK_MARGIN`` in the part's block of ``syn/config.mk``), on the RTL
of 6d023b3. Its detailed routing was killed by the kernel's out-of-memory
handler beside two other layouts and was continued with ``make pnr-resume
PNR_UNIT=sx_store_group_part``. It routes every net with no router DRC
violation and passes ``make pnr-check``, with setup slack of 816.5 ps at WC
and 1,266.1 ps at BC and hold slack of 30.1 ps at WC and 5.7 ps at BC. The
two runs took 68.5 minutes together, 25 minutes of them in the killed
routing, at a peak of 5.75 GB.

The layer walk part was laid out on the present RTL, with the first-gap
encoders of the gapped orders, with the current SDC (``make pnr
PNR_UNIT=sx_seq_walk_part PNR_CORES=4``, beside a CI run, a layout and
testbench runs). It routed in seven iterations (6,213, 2,421, 2,081, 56, 4,
4 and 0 violations) in 25.4 of the flow's 45.3 minutes. Its worst setup path
at WC and BC runs through the first-gap encode, from the input
``active_rows[44]`` to the output ``order_gap_start[1]``, which has the
600 ps that the SDC leaves for a path through the part. In the unit this
path runs from the code-block register through the order lookup of the
layer-order ROM to its registers. Its worst hold path at both corners stays
inside the walk, from ``row_flags[2]`` to ``closing``.

The output sender part routed in five iterations (2,382, 335, 118, 6 and 0
violations), which took 28 minutes at a peak of 4.7 GB. Its worst setup path
at both corners runs from the head of the job queue (input ``job[78]``)
through the sender to the output ``message_pop``, a path through the part
with 600 ps of budget, which in the unit runs from the send queue to the
message queue. Its worst hold paths end at the payload buffer macros, from
the input ``payload_wdata[80]`` at WC and from the sender's ``read_beat``
register at BC.

The job delivery part was laid out on the present RTL with the current SDC
(``make pnr PNR_UNIT=sx_front_deliver_part PNR_CORES=6``, beside the
synthesis of the inline top and testbench builds). It routed in seven
iterations (3,002, 366, 211, 3, 1, 1 and 0 violations) in 24.4 minutes, and
meets timing at both corners with every net routed. Its worst setup path at
both corners runs from the input ``dispatch_handle[2]`` into the job table's
registers, its worst hold path at WC from a reject code register to itself,
and at BC from a link register (``next``) into a job table macro.

The job calculator part was laid out on the present RTL with the current
SDC and the shared settings (``make pnr PNR_UNIT=sx_front_calc_part
PNR_CORES=2``, beside another layout and a CI run). It routed in four
iterations (1,592, 167, 90 and 0 violations) in 11.8 minutes. Its worst
setup path at both corners runs from the input ``in_valid`` into the work
register of the segmentation stage, and its setup slack is 135 ps below that
of the run with the SDC of 59ba27d, because the input delay of the current
SDC carries the
clock tree's insertion delay. Its worst hold path at both corners stays
inside the split stage, from the overflow flag of its LBRM divider
(``u_lbrm_divider``) to its work register.

The column staging part passed on its second attempt (``make pnr
PNR_UNIT=sx_harq_stage_part PNR_CORES=2``, two layouts at a time on the
shared machine). The router needed four iterations (4,443, 425, 192 and 0
violations). Its worst setup path at both corners runs from ``rst_n`` to the
output ``load_claim_valid``, and its worst hold paths run from the input
``plan_fill[239]`` into the plan register at WC and from the code-block
state register of the staging back to itself at BC.

The first attempt took its beats and plans straight from ports, so the
column step of the staging, from ``st_meta`` through the plan select to
``st_ready``, was a path from port to port with the 600 ps that the SDC
leaves for it. With 15,613 cells after the
flow's synthesis (core 5,213 µm²) it reached a worst setup slack of
-212.7 ps at WC on that path after global routing (hold 23.6 ps), and was
stopped in the first iteration of detailed routing after 33 minutes at a
peak of 4.7 GB, because it could not meet setup. In the unit this path runs
from the pass's staging queue to its read pointer, and the plans come from
the planner's registers, so the part holds both (see Layout parts).

The soft-buffer DMA part passed at its fourth attempt. The first two
stopped in clock tree synthesis after 6 minutes each. In the first, with the
shared settings, the macro placer set 13 of the 24 macros in a row along the
lower die edge, and detailed placement found no site for 4 leaf buffers of
their clock pins (DPL-0036). The second, with wider macro halos and a core
at 25 % utilization, found 2,105 endpoints short of hold, nearly all of them
bits of the read-data register ``r_data`` loaded from the input
``sb_rdata``, and stopped at the resizer's buffer limit (RSZ-0060) after
6,408 hold buffers with 154.9 ps still missing.

From the third attempt on, the 24 macros are placed by hand in three rows of
eight, one RAM row a macro row (``syn/pnr_macro_rows.tcl``), in a block of
102.9 by 104.8 µm in the middle of the 195.5 µm die with 12 µm channels
between the back-to-back pairs, and the hold-buffer limit is raised to 50 %
as in the LLR reader part. The third attempt ran on the RTL of 1afcf41, in
which every row of eight slot macros has its own registered enables and
addresses, with the SDC of dc4e149. It routed every net with no router DRC
violation but failed hold at BC by 6.6 ps, from a row's registered read
enable (``rd_en_q``) to the read enable of a slot macro, whose clock pin sat
11 to 22 ps later in the clock tree than the register, against a macro hold
time of 50 ps (64 minutes, 14.2 GB).

The fourth attempt (``make pnr PNR_UNIT=sx_sb_dma_part PNR_CORES=5``, resumed
once with ``make pnr-resume PNR_CORES=4`` after the kernel's out-of-memory
handler stopped its detailed routing) ran on the RTL of eda011e, whose DMA
is that of the third attempt, with the current SDC and a hold margin of
30 ps in repair (``HOLD_SLACK_MARGIN``). It routes every net with no router
DRC violation and passes: setup holds by 265.6 ps at WC and 443.9 ps at BC,
on the port-to-port path from ``rst_n`` to ``ctx_wr_err_valid``, and hold
by 80.7 ps at WC and 18.6 ps at BC, from a row's registered read address
(``rd_addr_q``) to a slot macro. After clock tree synthesis the input
delays start from the reference register's clock pin at about 446 ps at WC.
The part has 22,281 cells (2,873 µm²) and its 24 macros 6,742 µm². The two
runs took 170.8 minutes with a peak of 18.25 GB, most of it in detailed
routing beside the test runs of ``.ci/run``.

The macros of the result writer part (``sx_out_dma_part``) are placed by
hand too, 8 macros in rows of five and three, because in its floorplan the
macro placer set them along three edges of the die, most of them with their
pins toward the edge.

The result writer part and the gather of the output unit (``sx_out_gather``)
ran on the RTL of 6d023b3, three cores each, beside the store group part and
other builds. The kernel's out-of-memory handler killed all three in
detailed routing, the store group part at 5.9 GB, the result writer at
9.1 GB after 56 minutes and the gather at 8.7 GB after 84 minutes, 64 of
them in detailed routing with 3,433 violations left at 80 % of the second
router iteration. The flow's global-route reports give the writer a worst
setup slack of 147.0 ps and the gather 1,403.9 ps, with no hold violation in
either, on estimated parasitics. The store group part and the result writer
were continued with ``make pnr-resume``, and so was the gather later.

The gather passes ``make pnr-check``: 22,075 cells, every net routed, no
router DRC violation, setup slack 1,427.6 ps at WC and 1,601.9 ps at BC, hold
slack 97.3 ps and 41.7 ps. Its two runs took 129.5 minutes at a peak of
9.44 GB.

The result writer part passes ``make pnr-check``. Its resumed detailed
routing needed seven iterations (6,797, 388, 187, 2, 1, 1 and 0
violations). The worst setup path at WC runs from a register to the output
``host_wdata[87]`` (220.6 ps), and at BC from ``rst_n`` to ``res_tready``
(428.8 ps). Hold holds by 62.5 ps at WC and by 0.3 ps at BC, on a bit of
``low_data`` into the write data of a beat-buffer macro, after 20 hold
buffers in clock tree synthesis and 9 after global routing. The two runs
took 108.3 minutes at a peak of 9.52 GB. The resumed run was paused for
about 23 minutes while another layout's detailed routing held 14 GB, and a
resume of about 3 minutes that was stopped before its time log was written
is not counted.

The row walk part of the rate recovery (``sx_raterec_walk_part``) ran
later, on the RTL of 6d023b3, beside the gather's resume, and passes. The
router needed four iterations (4,475, 485, 267 and 0 violations). Its worst
setup path at both corners runs from the register ``use_ptr`` to the output
``runs_ready`` (69.3 ps at WC), a path to a port of the part, timed against
the port budget of the SDC. Its worst hold path runs from ``rank_map[10]``
into the stand-in's read-data register.

The accumulation part at 16 lanes a word was laid out on the present RTL
with the current SDC, with no other layout beside it (``make pnr
PNR_UNIT=sx_raterec_accum_part PNR_CORES=6``). It has every net routed after
seven router iterations (13,397, 2,000, 1,393, 52, 6, 6 and 0 violations),
and detailed routing peaked at 17.0 GB. Its worst setup path at both
corners runs from the input ``rd_buffer`` through the valid-flag lookup into
``q_written``, as in the four-lane part. Its worst hold path at WC runs from
the combiner address ``c_addr`` into the write address ``w_addr``, and at BC
(4.0 ps) from a slice's registered write address into its macro. The part
keeps four of the six mux stages of the lane rotates and combiner window,
so the two stages of the 64-lane module that it leaves out are not timed.

The layer-order ROM runs at 25 % utilization and a place density of 0.40,
set in its own block of ``syn/config.mk``, because its first attempt, at
the shared 34 % on the RTL of 6d023b3, left 28,749 violations after the
first iteration of detailed routing and was stopped. The second attempt
(``make pnr PNR_UNIT=sx_layer_rom PNR_CORES=4``, on the present RTL with the
current SDC, beside other layouts and a CI run) routed in eight iterations
(21,921, 7,352, 6,745, 322, 11, 2, 2 and 0 violations) in 59.6 of the
flow's 71.5 minutes, at a peak of 11.0 GB. Its worst setup path at both
corners runs from the input ``write_order_addr[3]`` into the order index
register of the write side, and its worst hold path at both corners is the
hold of a layer-edge base register (``layer_edge_base[13]``) on itself.

The context table part and the combine pass part ran side by side on two
cores each and pass. The context table part has its worst setup path at WC
(33.5 ps) from the input ``flag_slot[0]`` through the 128-way flag select to
the output ``flag_wr_err``, a path through the part with 600 ps of the port
budget, and its worst hold path at BC (13.8 ps) into a parameter RAM macro.
The combine pass part was laid out on the present RTL, in which the pass
takes the stored beat straight from the slot RAM, with the current SDC
(``make pnr PNR_UNIT=sx_harq_pass_part PNR_CORES=4``, beside another
layout). It routed in four iterations (2,806, 200, 119 and 0 violations) in
9.0 minutes. Its worst setup path at both corners (40.6 ps at WC) runs from
the input ``head_item[33]`` to the output ``ibuf_rd_en``, also a path
through the part, and its worst hold path at both corners stays inside the
pass, between two of its pipeline registers (``info_p1`` to ``info_p2``).

Intake and rate recovery
------------------------

The intake cuts a code block's LLRs into chunks of 64 Qm LLRs in two chunk
buffers and hands each chunk to rate recovery as Qm runs, one row a cycle.
A partial last chunk, which a code block has when E/Qm is not a multiple of
64, goes to a separate tail store instead. It leaves one row a cycle on the
tail channel of ``sx_run_if``, after the runs of the code block's other
chunks, while the runs of the next code block leave on the main channel. A
beat that ends one code block and starts the next is written in one cycle:
the end goes to the last chunk or the tail store, and the start, through a
second rotator, to the other chunk buffer.

Rate recovery accumulates on two ports of ``sx_raterec_accum``, one for runs
and one for tail runs, each with its own read, add and write stages. A code
block opens with its first run and closes with its last run or its first
tail run. At that point the tail walk takes over the row positions as they
stand and accumulates the tail into the code block's buffer while the next
code block fills the other buffer, so the two ports never hold the same
buffer. The tail walk starts one cycle after it takes over, because the run
port may still write the buffer, and a code block may not end while the tail
of the one before is still walking, so buffers are handed over in code-block
order. Each position still takes its LLRs in the order given under Rate
recovery in the interface description.

Rank word zero of each intake buffer is held in flip-flops with its own
saturating add. A run that crosses the wrap at Ncb' is accumulated in one
cycle when its part before the wrap starts at rank 64 or above: that part
goes to the banks and the rest to rank word zero. Any other run that
reaches the wrap is cut there and takes a second cycle, as before.

Each of the four intake-buffer RAMs (two buffers of two banks) is built
from two slices of 32 lanes, each four macro columns wide and two macro
rows deep. Every slice has its own read enable, read address, write enable
and write address registers, so that no register or gate drives more than
eight macro pins. The registers are loaded a cycle ahead of the access. An
accumulation port forms its bank words from the piece as it enters the read
stage, and the write port takes its words from the add stage. A combiner
read is issued by the combine pass in the cycle of the request and cannot be
known earlier, so its address spends a cycle in the slice registers, and the
read data leaves the rate recovery from the macros through the word window
and the filler mask without an output register. The read latency therefore
stays at two cycles, and the combine pass adds the fresh LLRs in the cycle
in which the macros return them. ``sx_raterec_accum_chk`` asserts that at
most one of the three requesters reads a RAM in a cycle and that every
slice holds the access of its stage.

The job setup marks each row start as it writes it, and a run whose row
start is in place issues before the setup completes, unless it ends a code
block. Row 0 starts at the first rank in both E sets, so the setup places it
while it reduces the row step.

.. list-table:: Intake rate (``make test-raterec``, throughput cases)
   :header-rows: 1

   * - Case
     - Qm
     - LLRs a clock
     - Lost cycles and cause
   * - ``throughput``
     - 8
     - 64.000
     - none
   * - ``throughput_qm1``
     - 1
     - 63.962
     - 2, the first run waits for row 0 of the job setup
   * - ``throughput_qm2``
     - 2
     - 63.706
     - 15. The first runs wait for rows 0 and 1 of the job setup, and code
       blocks 2, 4 and 6 wait 3 to 4 cycles each for the testbench's
       combiner model to release an intake buffer
   * - ``throughput_qm6``
     - 6
     - 64.000
     - none

The intake gains the tail store of 512 LLRs (4,096 flip-flops) with its own
row gather, a second 512-bit rotator and its lane masks. Rate recovery
gains a second read, add and write pipeline, rank word zero of both buffers
(1,024 flip-flops) with a saturating adder per port, and a third read
address and a second write source for every RAM bank. The rate recovery row
of the synthesis table above predates these changes. After them, ``make
synth UNITS=sx_rate_recovery`` gave 162,678 cells, 14,000 flops, 64 macros,
36,779 µm², a worst slack of 250.6 ps (from the combiner's ``rd_buffer``
port through the rank map to a RAM address, a three-way select) and a
register slack of 1,495.0 ps. The intake row of that table is of the
present RTL.

Online test access
------------------

A group test reaches the lanes of one group through the shift network and
returns the node processors' results to the sweep engine, which compacts
them in a MISR and compares it with a stored signature. It has three parts,
all run in the grant of the group under test: the column test, the bank
step and the leg test.

The column test loads the stored program of ``rtl/gen/sx_sweep_pkg.sv``
into the stage registers of the group, with every source from another group
at zero, so no other group's columns lie in its path. It covers the group's
columns, levels, merge and node processors. Its details are given under
"Column test" below.

The leg test then drives the shift network's cross-group legs, with the
group as receiver. For every level and side whose source is in use, the
source group loads a vector and then its complement at the stage of that
level, and the receiver selects that level alone. Below level 4 the receiver
loads the vector too, because its own lanes are sources there. The near legs
run as one stream and the far legs as another, with each beat's level, side
and source carried down the stages with it, so a pair takes two cycles. Each
pair has its own signature. A leg is skipped when its source is outside the
array, failed, or outside the active half in half width.

A failing pair is arbitrated before a group is charged:

.. list-table::
   :header-rows: 1

   * - Second sub-test
     - Result
     - Charged
   * - the other reader of the same tap (receiver R - 1 or R + 1, other kind)
     - fails
     - source
   * - the other reader of the same tap
     - passes
     - receiver
   * - self test of the source (no other reader in use)
     - fails
     - source
   * - self test of the source
     - passes
     - receiver

A grant that was not forced hands the array back after the column test and
after the near legs when a loaded bank waits, so a code block waits for at
most one part of a group test.

Column test
~~~~~~~~~~~

The program has 322 beats, one a cycle: 224 beats of layers, writes and
passes, and the store step of 98 beats at the end. Each beat stores its
entry stage, node-processor operation, rotation, a 7-bit index into a table
of 70 vectors (64 random ones and six uniform ones for the store step), and
ten bits of lane controls (``np_test_t`` in
``rtl/np/sx_np_pkg.sv``), which travel down the stages with the beat as the
operation does:

.. list-table::
   :header-rows: 1

   * - Field
     - Drives in the lanes of the group under test
     - Cycle, for a beat that reaches the lanes in cycle X
   * - ``slot``
     - the update slot (``b_slot``) and the phase 2 view slot (``c_slot``)
     - X + 1
   * - ``state_slot``
     - ``store_slot``, which selects both the old check state that a
       layer's first column reads and the state folded into the response
     - X
   * - ``parity_slot``
     - ``parity_slot``
     - X
   * - ``follow``
     - ``c_follow``, so the phase 2 view takes the state being updated
     - X + 1
   * - ``source``
     - ``c_source`` of a write beat (RAM, last, now or test)
     - X + 1
   * - ``sign``
     - ``sign_old`` of every lane
     - X

The program starts every slot with a layer's first column before it reads
the slot, starts ``old_q`` with a layer's first column, and reads Q RAM
entry 0 only after a column has written it. The array writes the Q of every
test column to entry 0 in its update stage, and a write beat with the RAM
source reads it back. A RAM source never follows a column beat directly, so
a test read never meets a test write. In a group test the lanes read their
old check state through ``store_slot`` in place of the check store.

While the column test's responses are collected (``state_view``), the array
folds each lane's check state and hard-decision parity into the response.
Lane i of the response carries its result XOR the low ten of the 19 bits
``{parity, store_state}`` of lane i + 8 XOR the high nine bits of lane i + 4
(lanes modulo 16). The flags are not changed, and leg and bank responses are
not folded. A fault inside one lane changes only its own result, flag and
folded bits, and those reach three different response lanes, so it cannot
cancel itself. A shifter fault that changes the columns of two lanes can
cancel in one beat. ``make faultsim`` simulates the slice with the lane and
so counts such faults.

``scripts/gen_sweep.py`` generates the program and the signature from a
cycle-by-cycle model of the 16 lanes and the array's controls. It runs the
program from four random register states and fails unless every response is
the same in all four, so the signature depends on no state from before the
test. A sweep can therefore run between any two code blocks: a grant is
given only from the sequencer's idle state, after the readout, and the next
code block starts at iteration 0, which reads neither the check store nor
the sign store, starts every slot with its first column and writes every Q
RAM entry before phase 2 reads it. ``sx_np_array_chk`` asserts that no
decoder column, phase 2 read or check-store access runs while a test holds
the array, and that the check-store slices are enabled then only for the
store step below. The column test depends on neither the repair mode nor Zc, and
the test and the response select address a physical group, so half width,
a spare in use and the two passes of a circulant at Zc above 192 change
nothing.

Store step
~~~~~~~~~~

The column test ends with a write and read-back of the check store through
the ports and the slot select that a decode uses, so that the store's read
leg into the lanes is tested. Two combinations of lane controls that a beat
otherwise leaves unread mark the step:

.. list-table::
   :header-rows: 1

   * - Beat
     - Action
     - Cycle, for a beat that reaches the lanes in cycle X
   * - ``NP_PASS`` with source Q_RAM (store write)
     - every lane's check state of the beat's ``state_slot``, as
       ``store_state`` shows it, is written to the row named by the beat's
       offset field (0 for row 0, n for row 2^(n - 1))
     - the access is formed in X - 1 from the beat one stage ahead, and the
       store writes in X, before the update of X lands
   * - ``NP_NEXT`` with source Q_RAM, at the head of a layer (store read)
     - row 0 is read and the lanes take it on ``stored`` as the layer's old
       state, with ``own_state`` low for this beat only
     - the access is formed in X - 2 from the first delay stage, the store
       reads in X - 1, and the data arrive in X

A store read two cycles or more after a store write returns it, and a store
read never follows a store write at once, because both would take the one
port in the same cycle. Every access enables all ten slices with the same
address and write flag, and ``sx_np_array_chk`` checks each slice's
registered access against the access of its cycle (``a_check_access``,
``a_test_hold_slice``, ``a_test_store_port``). A grant holds no live check
state, because the next code block starts at iteration 0 and writes each
row before it reads it, so the step uses decode rows and no row is reserved.

Three layers of ``NP_FIRST`` columns from uniform vectors (300 in every lane
except one or two columns) leave check states whose bits complement each
other, (min1, min2, index, sign) = (42, 53, 21, 1), (21, 63, 10, 0) and
(5, 10, 4, 0), in slots 0, 1 and 2. The step then writes one slot to row 0
and reads it back at the head of a layer of small random columns, three
times, with the layers in slots 2, 2, 0 and a fourth short read-back in slot
1. Each read-back head shows as its own state slot one of the other states,
so a stuck ``own_state`` or a bit of the old-state select that takes the
slot changes the layer's Q, and each read-back layer reaches the stored
index, so min2 is used too. After the write of (42, 53, 21, 1) to row 0 the
step writes (21, 63, 10, 0) to rows 1, 2, 4, 8, 16, 32 and 64, so a stuck
address bit at either value makes the read return the later state.

``scripts/gen_sweep.py`` models the check store's rows and the stored read
data, and accepts the program only if each of 69 faults changes the
responses in its model: each of the 18 bits of ``stored`` stuck at 0 and at
1, ``own_state`` stuck at 1 and each bit of the old-state select stuck on
the slot's state, in every one of the 16 lanes, and each of the 7 address
bits stuck at 0 and at 1. The step adds 34 beats to a group test (the base
program was cut from 288 to 224 beats). ``make test-np`` plays the whole
program into ``sx_np_array`` for groups 5 and 24 with the checker bound
(``column_program_g5``, ``column_program_g24``) and compares every response
with the generator's model.

Bank step
~~~~~~~~~

Right after the column test passes, in the same grant, the bank step writes
a reserved row of one LLR store bank, the test row, and reads it back
through the store's normal read path. It covers, for each lane of the
group, the write data from the node-processor array to the store, both legs
of the store's lane mux, the RAM, the written flag, the write-to-read
forward and the read data select. The step is driven by ``sx_test_bank``
and takes the tables ``SWEEP_BANK_VECTORS`` and ``SWEEP_BANK_SIGNATURE`` of
``rtl/gen/sx_sweep_pkg.sv``, which ``scripts/gen_sweep.py`` generates with
the rest of the group test.

The test row is address 136 (``BANK_DEPTH``) of each bank, just above the
odd columns that half width keeps at 68 to 135. The store's RAMs are 137
rows deep. The RAM wrapper already maps 136 rows onto two rows of 128-row
macros, so the test row needs no macro, and a code block keeps every
address it had: 68 columns of BG1, and both halves of a split column at
half width. The decoder, the loader and the readout never address the row.

The step makes four writes, each a vector of the group's 16 lanes, and six
reads:

.. list-table::
   :header-rows: 1

   * - Write
     - Path
     - Read back
   * - ``SWEEP_BANK_VECTORS[0]`` and its complement
     - load leg. The engine gives the vector to the store (``bank_load``),
       whose column scatter puts it on the group's lanes in place of every
       column.
     - once, from the RAM in the next cycle
   * - ``SWEEP_BANK_VECTORS[2]`` and its complement
     - decode leg. The engine drives a pass beat at stage 0 with
       ``beat_store`` set, and the array asserts ``wr_test`` of the bank
       interface a cycle ahead of the lanes' results, as it does for a
       posterior write.
     - twice, in the write cycle through the forward and in the next cycle
       from the RAM

The store returns the group's lanes of each read three cycles after the
read (``bank_read_valid``). The engine compacts the six read-backs in a
MISR of the column test's format and compares it with
``SWEEP_BANK_SIGNATURE``. A mismatch, or fewer than six read-backs within 16
cycles of the last, charges the group under test, as a failing column test
does. A stuck write data bit shows in one of the two complementary vectors
of its leg.

The banks take turns: each step selects the bank the previous one did not,
whatever the banks hold, so consecutive group tests cover both banks.

The engine holds the store's load port for the step (``bank_hold``), about
20 cycles. Requests that can meet the step in the store are resolved as
follows:

.. list-table::
   :header-rows: 1

   * - Request
     - Outcome
   * - bank claim
     - refused for the whole step (``claim_ready`` low), so no claim clears
       the written flags between a test write and its read
   * - column into either bank
     - refused for the whole step (``col_ready`` low). The load-leg writes
       take the column scatter, which both banks share, so a column of the
       other bank written in the same cycle would carry the test vector.
   * - column taken in the cycle before the hold, and the odd half of a
       split column
     - written in the first two cycles of the step, before the first test
       write
   * - load done
     - taken as usual, because it writes nothing
   * - decoder read or write, readout read
     - cannot meet the step, because the step runs inside a grant, which
       the sequencer gives only while it is idle and after the readout of
       the last code block. ``sx_llr_store_chk`` asserts it.
   * - load-leg and decode-leg test writes
     - never in one cycle: the engine issues the load-leg writes at steps 2
       and 4 and the decode beats at steps 4 and 6, and a beat reaches the
       store four cycles later

A loaded bank that waits does not interrupt the step. The grant is handed
back after the step, before the leg test, as it was after the column test.

Cost
~~~~

The leg test adds no data path to the lane slices. The shift network gains
per group a decode of the leg selects, loads and class overrides, and three
registers of beat fields, and the sweep engine the stream, its queue of
pairs in flight and 36 leg signatures of 176 bits. These were counted in the
RTL, and their cells were not counted apart. Both units hold them in the
full-core runs of fa0d56a, 9e349be, 1ad0e25 and 50045a3.

``make test-online`` measured a group test grant at 190 to 201 cycles with
its legs, against about 105 without, and a sweep of an idle decoder at
5,143 cycles against 2,851.

The bank step adds to the store a 137th RAM row and written flag per bank,
a fifth candidate in each lane's column scatter OR, a three-way read
address select and a 25-to-1 select of the group's read data, and to the
array four flip-flops. It adds 17 cycles to every group test. In ``make
test-faults`` (``sweep_load/sweep_time``) a sweep of the idle decoder took
5,569 cycles, and the longest sweep at load took 19,690 cycles at 71.5 %
decoder load, against 19,231 before the bank step and the 250,000 cycles
of the target. During the step the store takes no column, so intake into
the store pauses for about 17 cycles per group test while a code block
loads.
These figures are of the 96-beat column test. With the 288-beat column
test a sweep of the idle decoder takes 10,369 cycles, and a sweep at 75.4 %
decoder load 42,085 cycles (``make test-faults``).

The column test's lane controls add no flip-flop to the lane. The lane
reads its group-test old state through the ``store_slot`` select, which
replaces the fixed read of slot 0, and loses two unread inputs. Each group
gains two control inputs. The array gains a three-stage delay of the ten
control bits, two flip-flops, a select on each Q RAM address, and the fold:
a 25-to-1 select of the group's 304 bits of check state and parity and 304
XOR gates in front of the response register. ``make synth
UNITS="sx_np_lane sx_online_test"`` gave the lane 1,605 cells, 123
flip-flops and 311.6 ps of slack, and ``sx_online_test`` 13,163 cells, 47,616
ROM bits and 999.2 ps of slack, against 13,202 cells and 44,672 ROM bits
before the change. The lane before the change was not synthesized, and the
array after it is in the runs given below.

The column test grew from 96 to 288 beats, so a grant is about 190 cycles
longer. In ``make test-faults`` (``sweep_load/sweep_time``) a sweep of the
idle decoder took 10,369 cycles, against 5,569 before, and the loaded sweeps
took 24,506 cycles at 57.5 % and 21,698 cycles at 52.0 % decoder load, so
no sweep fell in the load window of the target (see
``doc/verification_faults.rst``). In ``make test-online``
(``sweep_time_75_load``, on the unit's array model) the longest sweep at
load took 50,325 cycles at 74.0 % decoder load. The iteration grid of
``make test-top`` meets the iteration target at all 36 points, because a
grant falls between code blocks.

The store step makes the column test 322 beats long, 34 more than before.
It adds to the array the decode of the two store operations and of the row
code, a two-way select in front of each check-store slice's address
register and two terms of its enable, and to the program table six vectors
and a seventh index bit. ``make test-faults`` gave 11,219 cycles for a sweep
of the idle decoder, and 45,873 cycles at 75.5 % decoder load with twelve
iterations a job in ``sweep_load/sweep_time`` (73.9 % with eleven), and
46,185 cycles at 75.7 % on the RTL with the registered Q RAM writes. In
``make test-online`` (``sweep_time_75_load``, with code blocks of 1,400 to
4,200 cycles in place of 1,200 to 3,600) the longest sweep at load takes
77,460 cycles at 75.1 % decoder load. The array and ``sx_online_test`` with
the store step are in the full-core runs of 1ad0e25 and 50045a3, and the
array alone in
``make synth UNIT=sx_np_top`` (see Macro fan-out).

Fault simulation
~~~~~~~~~~~~~~~~

``make faultsim`` (outside CI) measures the test quality of two lanes and
their shifter slices, lane 9 of group 5 (position 89) and lane 3 of group 17
(position 275), with kyupy, as described in ``doc/verification_faults.rst``.
One top-level run of the zc192 case records the whole first group test of
each, from the first cycle of its grant. Each lane and slice is synthesized
from ``syn/faultsim/sx_faultsim_lane.sv`` to simple gates with the slice
legs that the array builds at its position, which the recording names, and
every collapsed stuck-at fault is simulated against the recorded inputs.
``make faultsim-record`` (which needs the top-level testbench) and ``make
faultsim-sim`` run the two halves on their own.

Note that kyupy evaluates a fanout only once all its branches are reached
from an output or a flip-flop. A net with a dangling alias in the netlist
(``assign`` to an unused bus bit) is then never evaluated, and its readers
see a stale value that changes with the Python hash seed. The netlist is
written with split buses, and the run fails when a line that feeds logic is
never evaluated.

The figures below were measured by ``make faultsim`` on the column test of
322 beats with its store step, the bank step and the leg test. Each
recording holds about 495 cycles, 447 of them under test, 388 with the
results sampled into the response and 322 with the check state folded in.
The good machine equals the recorded RTL at every point it compares. No
compared point of a lane's result, flag, check state or parity depends on
the state from before the recording. At the start of the grant about 100
bit-cycles of ``q_word`` and 170 of the slice's taps and output do, and they
are left out. An input bit of the slice that the position does not build
and a tap that no lane of the array reads are no pins of the slice there and
are left out of the fault list. ``q_sign``, which only the sign store reads,
is not compared.

.. list-table::
   :header-rows: 1

   * - Lane
     - Slice legs (high near, high far, low near, low far)
     - Detected
     - At the lane's result and flag only
   * - group 5, lane 9
     - 1ff, 1f8, 07f, 070
     - 6,364 of 6,802, 93.56 %
     - 3,690, 54.25 %
   * - group 17, lane 3
     - 07f, 070, 1ff, 1fc
     - 6,405 of 6,848, 93.53 %
     - 3,662, 53.48 %

The target is 95 %, so it is missed. The first attempt of this design
built the slices per position alone, on the column test of 288 beats, and
gave 92.72 % of 6,802 for lane 9 of group 5 and 92.32 % of 6,848 for lane 3
of group 17, on the same fault list and with the same outputs compared
(93.07 % for lane 9 of group 5 when every slice output and ``q_sign`` were
compared). The second added the store step. A lane-only run on the
model's port trace (``scripts/gen_sweep.py --lane-trace``) gave 92.43 % of
the lane's 3,936 faults for the 288-beat program and 94.05 % for the 322-beat
one, and 94.66 % with a base program of 256 beats (354 in all), which was not
built, because each beat lengthens every group test and the two sweep-time
cases are at the edge of their load windows.

The undetected faults of lane 9 of group 5 fall into these classes (those of
lane 3 of group 17 are alike, 264 in the lane and 179 in the slice):

.. list-table::
   :header-rows: 1

   * - Class
     - Undetected
     - Reason
   * - node-processor lane logic: the result select and saturation, the
       Q and message magnitude of the arrival stage, the index compare and
       the minima registers, the phase 2 view slot (``c_slot``,
       ``c_follow``)
     - 236
     - Not sensitized by the 322 beats. Longer programs reach more of the
       lane (see above) at the cost of the sweep's array time.
   * - slice level chains, merge and stage registers toward the taps and
       the output
     - about 170
     - Levels 4 to 8 see only the two vectors of each leg sub-test and the
       pass-through of the column test. The four-beat leg pairs of the design
       review (R6-2) were not built.
   * - ``used`` held at one, and the zero selects ``high_none`` and
       ``low_none``
     - 26
     - The recorded group is used in every cycle of its own grant. It is
       unused only in the grants of other groups, where the recording does
       not run. The zero select is never on the way to an output in any
       mode (see "Legs by position"), so its stuck-at-0 faults cannot change
       a response.
   * - ``high_shift`` select bits
     - 6
     - Not analysed further.


Earlier figures, all on lane 9 of group 5 with the QN pins in the netlist
and every output compared during the whole test window: 60.89 % with the
column test alone and 68.76 % with the leg test, on the lane before its last
change (9,348 collapsed faults), and 69.44 %, then 69.40 % with the bank
step, on the lane as merged (7,788 collapsed faults). In those
recordings ``store_state`` and ``parity`` depended in every cycle on the
state from before the recording and were never compared.

Not run
-------

These checks of the layout were not run or have no result:

- Twenty-four layouts pass ``make pnr``. Eight ran with the SDC of
  59ba27d: the output sender part, the four-lane accumulation part of
  ``sx_rate_recovery``, the HARQ planner, column staging and context table
  parts, the lookaside front part and the LLR reader part, and the
  node-processor group part at its third attempt. Four ran with the
  SDC of dc4e149: the store group part, the result writer part, the gather
  and the row walk part. Twelve ran with the current SDC:
  ``sx_online_test``, the node-processor lane, the intake part, the shift
  group part, the job delivery part, the job calculator part, the job setup
  and the 16-lane accumulation part of ``sx_rate_recovery``, the combine
  pass part, the layer walk part and
  the layer-order ROM on the present RTL, and the soft-buffer DMA part at its fourth attempt. The store
  bank part has not finished.
- Only twelve layouts have run with the current SDC. The SDC of
  dc4e149 counted the maximum input delay and the output delays from the
  ideal clock edge, and that of 59ba27d every port delay. The setup and
  hold slack of the other layouts' port paths under the current SDC has
  not been measured.
- The rate recovery's accumulation is laid out only at 16 lanes a word,
  with four of the six mux stages of its lane rotates and combiner window.
  ``sx_intake_dma`` is laid out only through its part with a job queue of
  8.
- A layout part times the signals it shares with the rest of its unit at
  ports, with the SDC's port budget. The paths between the copies of a part,
  and to the logic that the part leaves out, have not been timed on a
  layout. The shift group part has none of the wires between groups, and
  the node-processor group part none of the check-store address select.
- At the BC corner the flow warns (STA-1111) that the combinational arcs of
  the XOR2, XNOR2 and HAxp5 cells of the fast library are not found in the
  slow library that is read first. The BC figures of paths through these
  cells have not been checked apart from the rest.
- The full core and the lookaside top are synthesized and timed only
  hierarchically, before placement, where both meet the clock on the
  present RTL (514.8 ps for the inline top and 19.9 ps for the lookaside
  top on 50045a3, see the README). The flattened
  full core and the flattened array (``sx_np_top``) have not finished
  synthesis.
- The gate-level runs of ``make gls`` (see the testbench document) are
  zero-delay and check the netlist of the inline top at its ports only.
  The decode passes on the netlists of aa88944, fa0d56a, 9e349be, 1ad0e25
  and 50045a3, and the reset-from-X check on those of aa88944, fa0d56a,
  1ad0e25 and 50045a3. Only the RTL of 50045a3 is the present RTL. No
  netlist of the
  lookaside top has been simulated, and
  no netlist has been simulated with delays. The platform's Verilog
  model of ``fakeregfile_128x64`` has the ports of a single-port RAM
  (``addr_in``, ``we_in``, ``rd_out``), not those of its LEF and Liberty
  views, so the runs use models of both macros written for them in
  ``dv/gls/``.
- KLayout DRC, LVS and IR-drop analysis are not part of ``make pnr``. The
  macros have no GDS (``GDS_ALLOW_EMPTY``).
- The macros have one Liberty view, which is used at both corners, so the
  macro timing at the fast corner is that of its only view.
- The SDC has no clock uncertainty and no on-chip variation derate.
- The synthesis estimate is not a timing result (see above), and slack does
  not fail ``make synth``.
