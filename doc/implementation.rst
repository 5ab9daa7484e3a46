==================================
offing-gbdt Implementation Notes
==================================

1. Synthesis
============

``make synth`` synthesizes ``ofg_top`` at full size for the ASAP7 platform of
the OpenROAD flow and times the netlist with OpenSTA at the slow corner.
``SYNTH_TOP`` names a unit to be synthesized alone instead. ``OFG_PARAMS``
gives top-level parameters as name and value pairs (for example
``GROUPS 1 LANES 4``), as in layout, so that a unit can be synthesized at a
reduced size. ``FLOW_HOME`` names the installed flow, whose platform files,
adder map and ABC script are used.

The RTL is read by the slang front end of Yosys with ``SYNTHESIS`` defined and
assertions ignored. The design is elaborated twice. The plain RAM wrappers give
every array at its exact size for the array checks below, and the macro
wrappers (``OFG_SYN_MACROS``) give the netlist that is mapped, with every array
over 4,096 bits tiled from ASAP7 macros. Instances that elaborate to the same
netlist are synthesized once. A shared module above 10,000 lines of elaborated
netlist (the comparator lanes, group, push and update logic) keeps its
hierarchy, and in ``ofg_top`` every unit keeps its own, so that the report can
give figures per unit.

Yosys runs its generic synthesis with ``-noabc`` and the flow's Kogge-Stone
adder map, maps the flops to the sequential library, and then runs ABC once
with the flow's speed script at a delay target of 2,560 ps. The cells are the
RVT cells of the slow (SS) corner, less those that the platform keeps out of
synthesis (the ``x1p`` and ``xp`` drive strengths, scan flops and clock
gates). The six fakeram7 and fakeregfile macros of the platform are read as
black boxes. The design uses two of them, fakeram7_128x64 and
fakeregfile_128x64.

The netlist is timed whole, with its hierarchy, at 2.56 ns against the SDC of
the layout. Nothing is placed yet, so the delays are those of the cells with
their pin loads and no wire. The reset fans out to every flop and is buffered
only in layout, so recovery and removal checks and paths from ``rst_n`` and the
reset synchronizer are left to ``make pnr``. The reset nets are given an ideal
transition, because their unbuffered fanout gives them a slew of tens of
nanoseconds, which a gate that takes the reset as data would pass on.

In the chip every port of a unit is driven or sampled by a flop of a
neighbouring unit on the same clock tree. Port delays are therefore counted
from the clock pin of one flop of the unit, and every data input is driven by
a BUFx2 cell. Before clock-tree synthesis that pin sees the ideal clock edge,
so the figures of ``make synth`` do not depend on which flop it is. Each side
of a unit boundary gets a share of the cycle, as given in the table.

.. list-table::
   :header-rows: 1
   :widths: 18 12 10 60

   * - Ports
     - Delay
     - Value
     - Reason
   * - Data inputs
     - Maximum
     - 768 ps
     - The driving unit launches from a flop and can add up to 30 % of a
       cycle of logic
   * - Data inputs
     - Minimum
     - 20 ps
     - The fastest ASAP7 flop switches about 32 ps after its clock at the
       fast corner, and the rest covers skew between the reference flop and
       the real driver
   * - Outputs
     - Maximum
     - 768 ps
     - The receiving unit can spend up to 30 % of a cycle before its capture
       flop
   * - Outputs
     - Minimum
     - −10 ps
     - Hold time of a capture flop placed directly behind the port

For every unit the report gives the worst setup slack of paths that start and
end inside it, the worst setup slack of paths that enter it through its data
inputs, and the worst hold slack into it. An entering path can end in another
unit when the signal passes through without a register. Hold is reported
only, because layout repairs it. The run fails when a setup path misses, when
an array over 4,096 bits is not mapped to macros or a smaller one is not kept
in flops, when a port lacks a separate minimum or maximum delay, or when a
section of the tool output is missing or cannot be read. An array over
4,096 bits that ``syn/synth_report.py`` knows by a ``synth::`` id may stay in
flops while that id is listed in ``dv/known_issues.txt``, and is then
reported without failing the run. The 16 comparator node-record arrays of
64 × 92 bits are the only such case (``synth::cmp_record_arrays``), because
every word is read in the same cycle, which no macro of the platform offers.

The full-design ``make synth`` run on commit b4472b2 took 49 minutes with a
peak of 12.7 GB, while a layout and test builds shared the machine. OpenSTA
needs 12.7 GB of free memory for the full design.

The figures of that run are given per unit in the table. The RTL of commit
b4472b2 is that of commit 9e4ce64. In the ``ofg_top`` row the setup figure
inside is the worst of the design, and the entering figure is the worst path
between units.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Commit
     - Cells
     - Macros
     - Area µm²
     - Setup inside
     - Setup entering
     - Hold
     - Make target
   * - ofg_rx
     - Full
     - b4472b2
     - 7,584
     - 8 fakeregfile_128x64
     - 3,244
     - +1,607.3 ps
     - +527.2 ps
     - +5.3 ps
     - ``make synth``
   * - ofg_msg
     - Full
     - b4472b2
     - 114,825
     - 24 fakeregfile_128x64
     - 19,892
     - +434.0 ps
     - +338.6 ps
     - +67.2 ps
     - ``make synth``
   * - ofg_ist
     - Full
     - b4472b2
     - 60,532
     - 156 fakeregfile_128x64
     - 50,174
     - +863.9 ps
     - +1,137.3 ps
     - +67.2 ps
     - ``make synth``
   * - ofg_fsb
     - Full
     - b4472b2
     - 19,348
     - 56 fakeregfile_128x64
     - 17,817
     - +789.4 ps
     - +349.9 ps
     - +67.2 ps
     - ``make synth``
   * - ofg_cmp
     - Full
     - b4472b2
     - 2,484,694
     - None
     - 309,536
     - +768.9 ps
     - +1,360.8 ps
     - +68.4 ps
     - ``make synth``
   * - ofg_acc
     - Full
     - b4472b2
     - 22,058
     - 32 fakeram7_128x64
     - 13,694
     - +220.8 ps
     - +349.9 ps
     - +78.0 ps
     - ``make synth``
   * - ofg_trg
     - Full
     - b4472b2
     - 33,787
     - 2 fakeregfile_128x64
     - 5,014
     - +1,546.7 ps
     - +827.0 ps
     - +83.6 ps
     - ``make synth``
   * - ofg_log
     - Full
     - b4472b2
     - 6,495
     - 2 fakeregfile_128x64
     - 1,484
     - +1,547.4 ps
     - +1,306.8 ps
     - +47.3 ps
     - ``make synth``
   * - ofg_mdl
     - Full
     - b4472b2
     - 49,035
     - None
     - 6,881
     - +1,354.2 ps
     - +338.6 ps
     - +42.6 ps
     - ``make synth``
   * - ofg_csr
     - Full
     - b4472b2
     - 39,508
     - None
     - 5,794
     - +1,633.7 ps
     - +1,168.4 ps
     - +18.9 ps
     - ``make synth``
   * - ofg_top
     - Full
     - b4472b2
     - 2,837,871
     - 280
     - 433,532
     - +220.8 ps
     - +338.6 ps
     - +5.3 ps
     - ``make synth``

The 280 macros (32 fakeram7_128x64 and 248 fakeregfile_128x64) take
79,254 µm² of the area. Every path meets, with no negative slack in total. The
worst path runs from a leaf memory of acc to its decision register. The worst
path between units runs from the message type register of msg through mdl and
back to the landing-row registers of msg.

``make synth SYNTH_TOP=<unit>`` times the unit alone against the port budgets
above, so its entering figures are not comparable with those of the full
design. The table gives the runs of the units whose layout size or port timing
needed them. The ofg_csr and ofg_cmp runs are on commit 1a27008, whose RTL of
these units is that of commit 9e4ce64, and the ofg_trg run is on commit
c2420e7, which holds the halt change. ofg_cmp is synthesized at its layout
size.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Commit
     - Cells
     - Area µm²
     - Setup inside
     - Setup entering
     - Hold
     - Make target
   * - ofg_trg
     - Full
     - c2420e7
     - 33,692
     - 5,007
     - +1,540.2 ps
     - +904.8 ps
     - −13.1 ps
     - ``make synth SYNTH_TOP=ofg_trg``
   * - ofg_csr
     - Full
     - 1a27008
     - 39,046
     - 5,707
     - +1,579.4 ps
     - +814.2 ps
     - +5.3 ps
     - ``make synth SYNTH_TOP=ofg_csr``
   * - ofg_cmp
     - ``GROUPS 1 LANES 4``
     - 1a27008
     - 37,665
     - Not recorded
     - Not recorded
     - +782.3 ps at the exit outputs
     - Not recorded
     - ``make synth SYNTH_TOP=ofg_cmp OFG_PARAMS="GROUPS 1 LANES 4"``

The hold figure of ofg_trg alone is negative because the 101 write-data pins
of its register files are wired straight from its inputs. Their minimum input
delay of 20 ps falls short of the 50 ps hold of the macros, so layout must
repair them.

2. Layout
=========

Each unit is laid out alone by the OpenROAD flow, from its own synthesis to
detailed routing, and checked at the slow (WC) and fast (BC) corners at
2.56 ns.

2.1 Flow and constraints
------------------------

``make pnr`` runs the stock OpenROAD flow on each unit in turn, from one config
(``syn/pnr/config.mk``) and one SDC (``syn/pnr/constraints.sdc``), the SDC that
``make synth`` times against. The whole design is far past the
specification's limit of 40,000 cells, so it is laid out unit by unit. The
make variables in the table select what is run.

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - Variable
     - Default
     - Use
   * - ``PNR_UNITS``
     - All ten units, from ofg_rx to ofg_csr
     - Units to lay out, one after another
   * - ``OFG_PARAMS``
     - The reduced size of the unit, if it has one
     - Top-level parameters as name and value pairs. When it is set, even to
       nothing, it applies to every unit named.
   * - ``NUM_CORES``
     - Every core of the machine
     - Threads of the flow steps

When the flow has finished a unit, ``syn/pnr/report.tcl`` loads the final
database with its extracted parasitics, counts the nets of more than one pin
that have no wire, and gives the worst setup and hold slack at each corner.
``syn/pnr/summary.py`` then prints one row per unit with its cells, unrouted
nets, router violations, slack, run time and peak memory. A unit passes when
every net is routed, detailed routing ends with no violation and no slack is
negative at either corner. ``make pnr`` fails when any unit does not pass.

Every unit takes the settings of the config in the table, unless section 2.2
gives it its own.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Value
   * - ``SYNTH_HDL_FRONTEND``, ``SYNTH_ARGS``
     - ``slang``, ``-noabc``
   * - ``ADDER_MAP_FILE``
     - Empty, which keeps adders out of full-adder cell chains. Those ripple
       and are too slow for 2.56 ns.
   * - ``VERILOG_DEFINES``
     - ``-DOFG_SYN_MACROS``
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - The six fakeram7 and fakeregfile macros
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
   * - ``CORE_UTILIZATION``
     - 40
   * - ``CORE_ASPECT_RATIO``
     - 1
   * - ``CORE_MARGIN``
     - 2 µm
   * - ``PLACE_DENSITY``
     - 0.60
   * - ``MACRO_PLACE_HALO``
     - 2 µm by 2 µm
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps

Every port delay is counted from the clock pin of one flop of the unit
(section 1). After clock-tree synthesis that pin carries the insertion delay
of the tree at each corner, as the flop of the neighbouring unit would.
Against the bare clock, every input hold check would carry the whole insertion
delay, about 100 ps at the fast corner and 180 ps at the slow one, and hold
repair would fill it with buffers.

Hold is repaired with a margin of 20 ps, so that the shifts of detailed routing
leave the fast corner at or above zero. The routed clock wires to the macros
can take more than 10 ps from a path that ends at a macro input, which needs
50 ps of hold. In ``make pnr`` on commit 859e67f, a margin of 5 ps left ofg_acc
7.0 ps short of hold at the fast corner at an address pin of a fakeram7_128x64,
because detailed routing took about 12 ps of it. The layout of ofg_log on
commit 42f2b00 was made with the margin of 5 ps.

A unit past 40,000 cells is laid out at a reduced size where its parameters
allow one. ``syn/pnr.sh`` sets the sizes in the table unless ``OFG_PARAMS`` is
given. The full-size figures are those of ``make synth`` on commit b4472b2.

.. list-table::
   :header-rows: 1

   * - Unit
     - Layout size
     - Cells at layout size
     - Cells at full size
   * - ofg_msg
     - ``LANDINGS 1 TYPES 2`` (one landing per cycle, two message types)
     - 47,333 in the synthesis step of ``make pnr`` on commit b4472b2
     - 114,825
   * - ofg_cmp
     - ``GROUPS 1 LANES 4`` (one group of four lanes)
     - 37,665 in ``make synth SYNTH_TOP=ofg_cmp OFG_PARAMS="GROUPS 1 LANES 4"``
       on commit 1a27008
     - 2,484,694
   * - ofg_ist
     - Full
     - 60,476 in the synthesis step of ``make pnr`` on commit b4472b2
     - 60,532
   * - ofg_mdl
     - Full
     - 48,184 in the synthesis step of ``make pnr`` on commit b4472b2
     - 49,035

ofg_ist and ofg_mdl have no size parameter and are laid out at full size.
ofg_msg stays above 40,000 cells at its reduced size. Memory rules out the full
sizes of ofg_msg and ofg_cmp. Detailed routing of ofg_ist on commit b4472b2, at
60,476 cells, peaked at 23.2 GB, above the 23 GB of the machine, and the full
ofg_msg and ofg_cmp are about two and forty times its size.

2.2 Unit settings
-----------------

Every unit is laid out from the settings of the config except ofg_fsb,
ofg_ist, ofg_cmp, ofg_msg and ofg_trg, for which ``syn/pnr.sh`` passes the
settings in the tables below and in the text. ofg_mdl has no macro and needs no setting of its own.

ofg_fsb has 5,431 pins and 56 register files, each with about 210 connected
pins on one 33.6 µm edge. Its decision stream runs from input ports to output
ports through logic and no register. In the first attempt, ``make pnr`` on
commit 456b5d0 at the defaults, global routing did not converge. 97 % of its
overflow lay over the register files or within their 2 µm halos, where cell
rows are cut, and the 3,808 tie cells of the macro pins sat 28 µm from their
pins on average. After clock-tree synthesis and repair the unit missed setup by
3.1 ps at the output ``fsb_trg_seq`` and hold by 35.4 ps at read-address pins
of the directory register files. The settings in the table answer these three
misses.

.. list-table::
   :header-rows: 1
   :widths: 18 22 20 40

   * - Setting
     - ofg_fsb
     - Default
     - Reason
   * - ``CORE_UTILIZATION``
     - 22
     - 40
     - The 56 macros with their halos take 47,400 µm² of an 82,800 µm² core,
       and the pins fill 45 % of the edge slots instead of 60 %
   * - ``MACRO_PLACE_HALO``
     - 6 µm by 4 µm
     - 2 µm by 2 µm
     - A 6 µm halo leaves 12 µm between macro columns, with 8 µm of cell
       rows beside the pins for tie cells and drivers. A 4 µm halo leaves
       8 µm between macro rows for the horizontal routes that only M6 can
       carry over a macro.
   * - ``CTS_ARGS``
     - Clusters of one macro (2 clock pins within 10 µm)
     - Clusters of 4 clock pins within 67 µm
     - A macro clock pin loads 25 fF. The default clusters gave leaf wires of
       up to 170 ps at the fast corner and macro clocks up to 181 ps after
       the flops that drive the read addresses.
   * - ``IO_CONSTRAINTS``
     - ``syn/pnr/ofg_fsb_io.tcl``
     - None
     - The 209 pins of ``acc_fsb_dec_*``, ``ist_fsb_done_*`` and
       ``fsb_trg_*`` share 48 µm in the middle of the bottom edge. Port
       drive, port buffers and wires to pins on the far side took 334 ps of
       the 1,027 ps path from ``ist_fsb_done_ctx`` to ``fsb_trg_seq`` that
       missed setup.
   * - ``POST_CTS_TCL``
     - ``syn/pnr/hold_passes.tcl``
     - None
     - Hold repair is called again, up to four times, while it still adds
       cells

The repair is called again because ofg_fsb passes ``ist_fsb_land_value``
straight to 96 bits of ``fsb_cmp_push_value``. Such a path keeps a hold slack
of +10 ps against the 20 ps margin, and the repair backs out every buffer it
puts on it. Each backed-out buffer resets the repair's count of inserted
buffers, so one call ends after one or two passes however much hold is left
elsewhere.

ofg_ist has 156 register files (43,820 µm²) beside 7,731 µm² of cells after the
synthesis step of ``make pnr``. Its RTL has not changed since commit 3ddbf77.
In the first attempt, on that commit at the defaults, the macro placer took
36 minutes on them, raised its utilization to 0.80 and left 4 µm gaps between
macro columns, where detailed placement found no legal site for tie cells and
buffers. Its register files are therefore placed by a script, with the settings
in the table.

.. list-table::
   :header-rows: 1
   :widths: 22 24 14 40

   * - Setting
     - ofg_ist
     - Default
     - Reason
   * - ``CORE_UTILIZATION``
     - 30
     - 40
     - Channels of 23.3 µm between the macro stacks, 11.7 µm for each pin
       edge
   * - ``MACRO_PLACEMENT_TCL``
     - ``syn/pnr/ofg_ist_macros.tcl``
     - None
     - Every register file is placed by memory and tile, so the macro placer
       is skipped and the halo has no effect

The script stands the register files in 20 stacks of up to eight, four below
and four above a street through the middle of the core. Stacks alternate
between MY and R0, so that the pin edges of two stacks face each of the ten
channels and the other stacks stand back to back. A channel holds one tile
column of both map ways, the six quantizer tables or sixteen rows of one
slot-state tile column, so the write data and read multiplexers of its tiles
stay in the rows between their pins.

ofg_cmp at ``GROUPS 1 LANES 4`` has no macros, but in ``make pnr`` on commit
9e4ce64 it needed 1.8 times the global-route wire of ofg_trg for about the same
cell area (339 mm against 186 mm). In that run at the defaults its cells filled
83 % of the core at a density of 0.60, and the first pass of detailed routing
left 19,834 violations, 9,498 of them M2 end-of-line keepouts at cell pins. It
is therefore laid out with the settings in the table.

.. list-table::
   :header-rows: 1
   :widths: 18 24 18 40

   * - Setting
     - ofg_cmp
     - Default
     - Reason
   * - ``CORE_UTILIZATION``
     - 30
     - 40
     - A third more core area for the same cells
   * - ``PLACE_DENSITY``
     - 0.40
     - 0.60
     - Cells spread over the whole core, with 8.7 instead of 11.6 pins per
       µm²
   * - ``FASTROUTE_TCL``
     - ``syn/pnr/ofg_cmp_fastroute.tcl``
     - 25 % derating on M2 to M7
     - M2 derated to 50 % and M3 to 40 %, which cuts their demand per µm² by
       27 % and 15 % in global routing and moves the longer wires to M4 and M5

The pin densities and layer demand in the table compare that run with a
second ``make pnr`` run with these settings on the same RTL, which was taken
through global routing only.

At its reduced size ofg_msg has ten register files (2,809 µm²), 5,946 µm² of
cells and 750 pins after the synthesis step of ``make pnr`` on commit b4472b2.
The figures below come from runs of that commit through placement and global
routing. Its outputs ``msg_fsb_alloc_bank`` and ``msg_fsb_alloc_epoch`` are
wired straight from ``mdl_msg_bank`` and ``mdl_msg_epoch`` (17 bits), as 96
bits of ofg_fsb are. It keeps the default floorplan and macro placement and
takes the two ofg_fsb settings in the table.

.. list-table::
   :header-rows: 1
   :widths: 18 24 18 40

   * - Setting
     - ofg_msg
     - Default
     - Reason
   * - ``CTS_ARGS``
     - Clusters of one macro (2 clock pins within 10 µm)
     - Clusters of 4 clock pins within 67 µm
     - The macro placer packs the ten register files in rows 4 µm apart, with
       the same 25 fF clock pins as in ofg_fsb
   * - ``POST_CTS_TCL``
     - ``syn/pnr/hold_passes.tcl``
     - None
     - The 17 wired bits end each hold repair call early. After placement
       they held +10.2 ps of hold at the fast corner and the register-file
       write data +8.1 ps, both under the 20 ps margin.

ofg_msg does not take the ofg_fsb halo. With a halo of 6 µm by 4 µm, the paths
from ``u_tables.pw_data_q`` to ``u_tables.extent_q``, where the four template
entries of a beat are compared one after another, fell from +13.6 ps to
−49.0 ps on global-route parasitics with ideal clocks.

ofg_trg writes the trigger fields from its ports ``fsb_trg_*`` straight into
the write data of its table register file. The clock pin of that register
file sits behind five delay buffers of the macro tree, and in ``make pnr`` on
commit a185b46 detailed routing of its clock net took about 22 ps from these
paths after the repair on global-route parasitics had met the 20 ps margin.
The fast corner then missed hold by 1.8 ps at ``wdata_in[63]`` from
``fsb_trg_seq[8]``, and two more paths by 0.1 ps. ofg_trg is therefore
repaired with ``HOLD_SLACK_MARGIN`` 40. With it, ``make pnr`` on commit
ea63772 passed with +19.3 ps of hold at the fast corner.

2.3 Memory and run time
-----------------------

Layout runs one unit at a time. Detailed routing of a unit of 20,000 cells or
more needs 10 to 18 GB of the machine's 23 GB, and ofg_ist needs more, so no
other large job (``make synth``, a gate-level build) should run beside it.
``make pnr`` with several units lays them out one after another. The table
gives the run time and peak memory recorded for the layout of each unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cores
     - Run time
     - Peak memory
   * - ofg_rx
     - 4e2b4e9
     - 6
     - 19 min
     - 5.2 GB
   * - ofg_msg
     - None
     - None
     - No complete run
     - Not recorded
   * - ofg_ist
     - b4472b2
     - 7
     - 156 min, 57 of them in detailed routing
     - 23.2 GB in detailed routing, with a 16 GB swap file
   * - ofg_fsb
     - 456b5d0
     - 7
     - No complete run
     - Not recorded
   * - ofg_cmp
     - 9e4ce64
     - Not recorded
     - No complete run
     - 13.8 GB in the first pass of detailed routing
   * - ofg_acc
     - 97868bf
     - 6
     - 76 min
     - 13.9 GB
   * - ofg_trg
     - ea63772
     - 6
     - 74 min
     - 11.9 GB
   * - ofg_log
     - 42f2b00
     - 2
     - Not recorded
     - Not recorded
   * - ofg_mdl
     - 3317cb2
     - 6
     - 202 min, 146 of them in the routing step
     - 16.8 GB in detailed routing
   * - ofg_csr
     - 94ad3db
     - 5
     - 93 min
     - 14.3 GB in detailed routing

ofg_trg ran beside the last half hour of a CI run and of a gate-level build,
and ofg_mdl beside a CI run that took about two of the eight cores. The first
attempt on ofg_trg at its current RTL (commit a185b46, settings of the config)
took 134 minutes at 11.7 GB beside a gate-level build, test builds and a CI
run. In global routing of ``make pnr`` on commit b4472b2, ofg_msg needed 333
mm of wire against 367 mm for ofg_mdl, so a complete run of ofg_msg is
expected to need about as much time and memory as ofg_mdl.

The RTL of ofg_csr has changed since the commit in the table, and ofg_msg,
ofg_fsb and ofg_cmp have no complete run. These four units have therefore not
passed ``make pnr`` on their current RTL.

3. Gate-level simulation
========================

``make gls`` runs outside CI. It synthesizes each unit by the flow of
``make synth`` and simulates its netlist in Icarus Verilog 13 with the ASAP7
cell models of the platform and the macro models of ``rtl/common/macros``, so
every flop and memory starts at X. ofg_cmp is synthesized at two groups of
eight lanes (``GROUPS 2 LANES 8``), because the full unit has 2.5 million
cells. Reset is held from time zero for 16 cycles with the other inputs idle.
The control outputs of each unit (valids, readies, interrupts, AXI handshakes,
event strobes and enables, listed per unit in ``dv/gls/run_gls.py``) must be
known in each of the 5,000 cycles after the release, which covers the
4,096-cycle memory walk of ofg_ist. Each unit gives one result
(``gls::<unit>``).

One top-level test then runs on the netlists (``gls::top_smoke``).
``top.test_smoke::test_smoke`` runs on ``ofg_top`` with the nine other units
as netlists and ofg_cmp as RTL. No reduced ``ofg_top`` can run it, because
groups, lanes and slots are fixed by the image format and the reference
model, and the landing queue depth must be a power of two above eight. The
test runs in Verilator, because Icarus cannot elaborate the comparator RTL (a
constant function call in a generate scope index).

Verilator inlines the cell instances of the nine unit netlists (351,549 on the
RTL of commit 9e4ce64) in a time that grows with about the square of the cell
count. A build of the netlists of commit 94ad3db with the ASAP7 cell models had
not finished verilation after 59 minutes at 9.2 GB. The smoke model is
therefore built from each unit netlist with its cells replaced by their
functions from the Liberty files and flattened by Yosys. Every flop keeps its
clock edge and its asynchronous clear or preset. The smoke build is the memory
peak of the run, so it is verilated on one thread and compiled on two.

The smoke test checks neither unknown (X) values, because Verilator is
two-state, nor the priority of clear and preset in DFFASRHQNx1, whose Liberty
function stands in for the vendor model. The Icarus reset checks run on the
vendor cell models and start from X, so they cover both, but only through
reset.

``dv/gls/run_gls.py --reuse`` keeps the netlists already in its build folder
instead of synthesizing the units again. The last gate-level run was a whole
``make gls`` on commit 05b893b, which holds the ofg_trg halt change. It
synthesized all ten units, and all ten reset checks and ``test_smoke`` passed.
It took 157 minutes beside a layout, test builds and a CI run. The smoke build
took about 50 minutes of that with a peak of 5.4 GB, of which Verilator took
605 s, and ``test_smoke`` ran for 34 s. The full-size ofg_cmp and ``ofg_top``
netlists (2.5 and 2.8 million cells) have not been simulated.
