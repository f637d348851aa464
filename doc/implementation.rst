Implementation
==============

The receiver is implemented on ASAP7 with one clock, ``clk``, at 220 MHz (4545 ps).
Synthesis maps the RTL onto the RVT standard cells at the slow corner (SS, 0.63 V,
100 C) and writes a netlist in which every RAM wrapper is left as an empty
instance. Layout is done unit by unit. Each unit is synthesized again with its RAM
wrappers built from the platform's register-file macros, and the OpenROAD
flow scripts place and route it on ASAP7, with the slow corner for setup and the fast
corner for hold. The routed netlist is then proved equal to the RTL. The commands of
the synthesis tool, the router and the equivalence checker are kept in ``tools/``
(see ``tools/README.rst``).

Synthesis
---------

We synthesize one module at a time or the whole top. The file list ``rtl/agc.f``
gives the sources of the top. For a unit, the unit's own file is read and any
module that it instantiates is found by name in ``rtl/``, so a unit can be
synthesized before it joins the file list.

.. code-block:: sh

   make synth-unit UNIT=agc_golay_corr PARAMS='MAX_LOG2=6'
   make synth BUILD=small

A flat run of the small top needed more than 14 GB. In a whole-top run the units of
the top and the engines that repeat inside them (``SYN_TOP_KEEP`` in ``syn/syn.mk``)
are therefore kept as modules with their own ports. Each is built once per parameter
set and its instances share that netlist, which holds the small top to 9.7 GB. The
top is still timed as one netlist with the one SDC, including the paths across the
kept ports, and the figures of the summary are those of the whole top. The large top
needs two runs (see Results).

``FLOW_HOME`` must point to the OpenROAD flow scripts, whose ASAP7 platform
supplies the Liberty files. Synthesis runs on at most four threads and under a
memory limit of 14 GB (``SYN_MEM_KB``), so that a run that outgrows the shared
machine stops alone. Each run writes to its own folder under ``build/syn/``, named
after the module and its parameters
(``build/syn/agc_golay_corr.MAX_LOG2-6``) or after the build
(``build/syn/agc_top.small``). The folder contains:

================  ==============================================================
file              contents
================  ==============================================================
``<top>.v``       netlist, RAM wrappers as instances with their parameters
``summary.txt``   cells, flops, area and the two worst setup slacks, which make
                  prints
``timing.rpt``    totals and the ten worst setup paths at the slow corner
``estimate.rpt``  layout estimate of the worst path of each kind, per kept module
``cells.rpt``     cell usage and area
``synth.log``     messages of the run
``stages/``       intermediate designs that guide the equivalence check
================  ==============================================================

The cells that the layout flow bars on ASAP7 are also barred in synthesis (the
``xp`` and ``x1p`` sizes, scan flops and clock gates), so placement has little to
resize. Registers keep the polarity that the RTL gives them, which the
equivalence check needs.

RAM wrappers
~~~~~~~~~~~~

Every array of more than 4,096 bits sits behind ``agc_ram_1r1w``, which instantiates
ASAP7 register-file macros chosen by its ``ADDR_W``. Macros are placed
side by side to cover ``DATA_W``, and deeper arrays are split into banks by the upper
address bits. Where no macro has the exact shape, the nearest larger one is used. The
upper address bits are then tied to 0, and the spare data bits are written as 0 and
never read.

.. list-table::
   :header-rows: 1

   * - wrapper
     - words
     - macro
     - macros per bank
     - banks
   * - ``agc_ram_1r1w``
     - up to 32
     - ``fakeregfile_32x46``
     - ``DATA_W`` / 46, rounded up
     - 1
   * - ``agc_ram_1r1w``
     - 64 and more
     - ``fakeregfile_64x64``
     - ``DATA_W`` / 64, rounded up
     - words / 64

The register files are one-read one-write, so ``agc_ram_1r1w`` needs one macro per
column. Their write mask is tied high. The platform also has ``fakeregfile_128x64``,
but its M4 supply rails start 24 nm from its signal pins, and the router left over
1,000 spacing and end-of-line violations at those pins on ``agc_fifo`` (see Results).
The other two register files keep 72 nm there and route clean, so arrays of 128 words
and more take banks of ``fakeregfile_64x64`` instead, at about 1.7 times the macro
area. Where there are several banks, the read port
keeps the bank of the last read in a register, so ``rd_data`` holds while ``rd_en`` is
low, as before.

The register-file macros are modelled for simulation in ``rtl/macros/``, one file per
macro under its platform name, on one shared core (``agc_macro_regfile``). A read of
the row written in the same cycle returns X, which keeps the old contract of
``agc_ram_1r1w``, and a read port that is not enabled holds its output. The SRAM
macros are not used, and their models were removed with the one-port wrapper, which had
no instance. The models are listed in ``rtl/agc.f`` and in the ``tb.f`` of every unit
test that uses a wrapper.

``make synth`` and ``make synth-unit`` still keep the wrapper as a black box, so
their figures contain no macro. Layout synthesis (see Layout) builds the wrappers
and reads the macros' Liberty files after the cells, so the macros are leaf cells of
the netlist. Each macro has a single Liberty view, which serves both corners. The
register files give read data 218 ps after the clock and ask for 50 ps of setup and
of hold on their inputs.

Delay lines that are written in every cycle follow the same rule as other arrays: a
line of more than 4,096 bits sits behind ``agc_ram_1r1w``. These are the delay lines
of 32 and 16 beats in the forward data engines and the inverse engines, and the lines
of stages 4 to 7 of the slot correlators. The FFT lines register their write data, so
no path runs from a RAM output into a RAM input in one cycle. Both keep the latency of
the flop lines they replace (see ``doc/units/fft.rst`` and ``doc/units/golay_corr.rst``).
In the netlist of ``make synth BUILD=small`` the largest flop arrays left are the
4,096-bit line of correlator stage 3 and the 3,584-bit slots of the status FIFO. The
shapes that the delay lines add, and the register files that hold them, are:

.. list-table::
   :header-rows: 1

   * - line
     - ``DATA_W``
     - ``ADDR_W``
     - register files per line
     - small
     - large
   * - forward data engine, span 32
     - 272
     - 5
     - 6 of 32x46
     - 2
     - 4
   * - forward data engine, span 16
     - 288
     - 4
     - 7 of 32x46, half the rows used
     - 2
     - 4
   * - inverse engine, span 32
     - 352
     - 5
     - 8 of 32x46
     - 2
     - 4
   * - inverse engine, span 16
     - 352
     - 4
     - 8 of 32x46, half the rows used
     - 2
     - 4
   * - slot correlator, stages 4 to 7
     - 272, 288, 304, 320
     - 4
     - 6, 7, 7, 7 of 32x46, half the rows used
     - 4 each
     - 8 each

Constraints
-----------

``syn/constraints.sdc`` serves synthesis of every unit and of the top, and layout.

- One clock, ``clk``, with a period of 4545 ps. ASAP7 works in picoseconds.
- Every input except ``clk`` has an input delay, and every output an output delay,
  of 1363.5 ps maximum (30 % of the period) and 20 ps minimum.
- The delays count from the arrival of ``clk`` at the clock pin of one register of
  the unit (``-reference_pin``), not from the ideal clock edge.
- Resets are timed as data inputs.

The 30 % budget assumes that a unit port meets a register in the neighbouring unit
across top-level wiring, so the far side and the wire take 30 % and the unit keeps
70 %. The same budget at the top level holds for the chip around the receiver. The
20 ps minimum lies below the fastest clock-to-output delay of a flop at the fast
corner (about 34 ps), so hold is checked with margin against a neighbour that
launches straight from a register. Resets are not false paths because they are not buffered before
placement and must reach every flop within the cycle. There are no timing
exceptions.

In the assembled top the register on the far side of a port hangs on the same clock
tree as the registers of the unit. The port delays therefore count from the clock
pin of a register of the unit, the first that the timer lists. Once the clock is
propagated, that arrival holds the insertion delay of the tree, at each corner with
that corner's delays, so a port path is timed like a path between two registers of
one tree. The minimum of 20 ps is then 20 ps after the clock reaches a register on
that tree, and the maximum of 1363.5 ps likewise. While the clock is ideal the
arrival is the clock edge, so synthesis and placement see the same budgets as
before. Synthesis reads the reference pin as the ideal clock at that pin and says
so in a warning. ``make synth-unit UNIT=agc_fft_lanes`` gave the same
cells and slacks with the old and the new file. A unit without registers keeps the
ideal clock edge.

The reference is one register, so a port path also sees the skew between that
register and the register at the unit's end of the path. In ``agc_chan_est_acc``
the reference register sees the clock 224 ps after the edge at WC and 121 ps after
it at BC. Hold repair after CTS adds 2,007 buffers to paths that missed hold by 5 ps
at most, and repair after global routing adds 515 on paths that met it too narrowly.
The skew between two units of the top is not modelled, and must be met when the
top is laid out.

We first tried a virtual clock whose source latency followed the tree after CTS. A
virtual clock has one latency for all corners, so its early latency was the
earliest arrival at BC, and input paths were still padded for hold at WC, by the
difference between the two corners' trees (173 hold buffers in ``agc_fft_lanes``,
none with the reference pin). For the same reason its late latency, taken at WC,
would have made outputs harder to meet for hold at BC.

Layout
------

The small top has about 2.6 million cells, far more than one run of the flow takes on
our machines, so it is laid out unit by unit, as the requirements allow past 40,000
cells. ``make pnr`` lays out every entry of ``PNR_UNITS`` in ``syn/pnr.mk``, and the
entries together take in every module of both builds (see Coverage of the top):

- A unit of up to about 40,000 cells is laid out whole, and so is a larger one that one
  run of the flow still takes, up to ``agc_chan_est_align`` with 313,693 cells after
  layout.
- A unit past that, or whose wiring does not fit one run, is laid out with its large
  sub-units as blocks (see Sub-units as blocks): the three FFT engines, the CIR unit,
  the weight engine, the band-edge unit, the tracker bins, the 4x4 weight cell and
  the front end.
- The top, ``agc_fft_weights`` and ``agc_eq_demap`` are laid out through their units
  and sub-units. The logic that joins those units inside them is not laid out.
- The large build is laid out through the units whose parameters differ from the small
  build's and that stay near 40,000 cells or less at the large build's parameters, and
  through the modules that only it has (the copy alignment and the 4x4 weight cell).
  Its larger units are laid out at the small build's parameters, the reduced sizes that
  the requirements allow.

Each entry is a make rule whose prerequisites are the entries of its blocks, so a unit
follows its blocks, and the abstract of a block is written once, right after its own
layout. ``PNR_JOBS`` entries run at a time (by default a quarter of the cores, at least
one), each on ``PNR_CORES`` cores, and the entries are started last first, so that the
long chains of blocks begin early. A unit that fails does not stop the others. The
report at the end lists every entry of ``PNR_UNITS`` and fails if any is missing, lacks
a figure or is not closed. Each entry's output goes to ``build/pnr/<entry>.log``.
``make pnr-unit`` lays out one unit, ``make pnr-check`` repeats the equivalence check
and the figures of a finished layout, and ``make pnr-report`` prints the figures again
(``PNR_REPORT_UNITS=all`` for every folder under ``build/pnr``).

.. code-block:: sh

   make pnr
   make pnr PNR_JOBS=3
   make pnr-unit UNIT=agc_fifo PARAMS='DATA_W=384 DEPTH_LOG2=8'
   make pnr-check UNIT=agc_cfo_sco_est
   make pnr-report

For each unit the target runs four steps:

- Synthesis with ``tools/synth.tcl`` as in ``make synth-unit``, but with the RAM
  wrappers built and the macros' Liberty files read, into ``build/pnr/<unit>/syn/``.
- The flow scripts with ``syn/config.mk``, the unit as ``DESIGN_NAME`` and that
  netlist as ``SYNTH_NETLIST_FILES``, on three cores (``PNR_CORES``) and under a
  limit of 8 GB of address space (``PNR_MEM_KB``), which some units raise
  (``PNR_MEM_KB_<unit>``, see Settings per unit). The flow's folders go to
  ``build/pnr/<unit>/``, named as in ``make synth-unit``.
- The equivalence check of the routed netlist (``6_final.v``) against the RTL of the
  unit (``EQ_CMD``), with the synthesis stages as hints. Macros are compared at their
  pins. Only a proof counts as a pass, and the exit code is kept in
  ``equivalence.txt``.
- ``syn/pnr_report.py``, which prints the row of the unit.

Every run uses the one configuration ``syn/config.mk`` and the one SDC
``syn/constraints.sdc``. Setup is timed at the WC corner and hold at the BC corner,
and the reports give both checks at both corners. The macros are listed in
``syn/macros.mk`` and enter the flow through ``ADDITIONAL_LEFS`` and
``ADDITIONAL_LIBS``. They have no GDS (``GDS_ALLOW_EMPTY``). The halo around a macro
is 10 um. The register files have every signal pin on one edge at the M4 pitch, and
with a halo of 2 um two macros placed pin side to pin side left a 4 um channel.

Two hooks of our own are run by the flow:

================================  ======================================================
hook                              purpose
================================  ======================================================
``syn/pnr_hold.tcl`` (after CTS)  hold repair with a cap of 60 % new buffers
                                  (``HOLD_BUFFER_PERCENT``) and the flow's hold
                                  margin, then legalization (see Hold at the ports)
``syn/pnr_summary.tcl`` (after    writes ``6_summary.txt``: cells without fill, tap and
the final report)                 decap cells, macros, their areas, utilization of the
                                  core, unrouted nets, and the worst setup and hold
                                  slack at WC and at BC
================================  ======================================================

The report script reads ``6_summary.txt``, the router's violation count in the
metrics of the route step (``5_2_route.json``) and ``equivalence.txt``. A unit is
closed when every net is routed, the router leaves no violation, no slack is negative
at either corner and the equivalence check passes. A missing report or figure fails
the script, as does a unit that is not closed. Layout is not part of CI.

Hold at the ports
~~~~~~~~~~~~~~~~~

Before the port delays were referred to a register of the unit (see Constraints),
an input was launched at the ideal clock edge plus the 20 ps minimum, while the flop
or macro that captured it saw the whole insertion delay of the clock tree (about
270 ps at WC on the first layouts of ``agc_fifo``). Hold repair then padded nearly
every input path of a unit laid out alone, although in the assembled top these
paths run between registers on one tree. ``agc_chan_est_acc`` grew from 29,500
cells after synthesis to 87,640 with 44,326 hold buffers, and needed a cap of
100 % new buffers. With the delays on the tree it closes with 2,522 hold buffers
under the default cap, and 42,195 cells in all (see Results).

The flow's own hold repair stops at its cap of 20 % new buffers, which left
``agc_fifo`` at -154 ps at WC with the old constraints. The hook repairs hold again
with a cap of 60 %, and with the flow's hold margin (``HOLD_SLACK_MARGIN``, 0 by
default). A unit can raise either through ``PNR_VARS_<unit>`` in ``syn/pnr.mk``,
with the reason beside it. ``agc_chan_est`` repairs hold with 10 ps in hand,
because its first run on the tree met hold after CTS on placement estimates and
then missed it by 0.5 ps at WC after routing, on an input that is captured
straight into a flop. No unit raises the cap now.

Sub-units as blocks
~~~~~~~~~~~~~~~~~~~

A unit past 40,000 cells can also be laid out with its large sub-units as blocks,
taken from their own layouts. ``PNR_BLOCKS_<unit>`` in ``syn/pnr.mk`` names them.
Synthesis and the equivalence check keep the blocks as black boxes, and the flow
places the abstract of each block, which holds the outline, pins and obstructions
of its layout (LEF) and a timing model per corner (Liberty). ``make pnr-abstract``
writes the abstract and a copy of the GDS from the routed block, with the clock
propagated and the extracted parasitics, and ``make pnr-unit`` runs it for a block
that has none. The routed netlist of the unit is proved equal to its RTL with the
blocks compared at their pins, and each block is proved in its own row.

- A block is a sub-unit at one set of parameters, laid out before the unit and written
  as an entry of ``PNR_UNITS`` (``agc_fft_sdf:STRIDE_LOG2=4,IN_DW=17,OUT_DW=18``). A
  list named after an entry's block name (``PNR_BLOCKS_agc_fft512_OUT_W_19_SCALE_LOG2_2``)
  serves that entry alone, in place of the list named after the module. The
  flow's netlist reader refuses parameters on an instance, so ``syn/pnr_blocks.py``
  fills in the defaults of the RTL, matches the parameters of every block instance to
  a listed block and gives the instance that block's name. An instance that matches no
  block stops the run.
- A block at its default parameters keeps the module name. Any other is named after
  its folder, with dots and dashes turned into underscores
  (``agc_fft_sdf_STRIDE_LOG2_4_IN_DW_17_OUT_DW_18``), so that every parameter set is a
  macro of its own. ``syn/pnr_abstract.py`` writes the LEF, the Liberty models and the
  GDS of the block under that name.
- The reference of the equivalence check names a box at other than its defaults by the
  module and a hash of its parameters. Before the proof, each block instance of the
  routed netlist takes the name of the box at the same instance of the reference. The
  check fails if an instance is missing or belongs to another module.
- A block is routed up to M6 (``MAX_ROUTING_LAYER``), and its supply pins are the
  M6 stripes of its own grid. The unit's grid (``syn/pnr_pdn_blocks.tcl``) is the
  standard one with M7 stripes added, which cross the blocks and drop onto those
  pins. Signals of the unit cross a block on M7 only.
- A block that has blocks of its own (``agc_cir_fft`` in ``agc_fw_cir``, ``agc_fft512``
  in ``agc_eq_track``) is routed up to M7, and its supply pins are its M7 stripes. The unit around it adds M8 stripes,
  which drop onto those pins, and routes its signals around the block, because the
  platform's wire parasitics end at M7.
- After the grid is built, ``syn/pnr_pdn_check.tcl`` checks both supplies for parts
  cut off from the grid, in the check's floorplan mode because the cells are not yet
  placed. A part cut off, such as a block pin that the grid misses, stops the grid step
  with the failed nets named. The result of each net is written to ``2_4_supply.txt``,
  and the report script counts a unit with blocks (``blocks.txt``, written by
  ``make pnr-unit``) as closed only when both nets pass.

Timing across a block border uses the block's model, whose clock-to-output delays
and input checks contain the block's own clock tree. The paths inside a block are
those of its own row.

Settings per unit
~~~~~~~~~~~~~~~~~

Every unit runs with the one configuration, and ``syn/pnr.mk`` gives the few that
differ a setting of their own (``PNR_VARS_<unit>``) or a higher limit of address space
(``PNR_MEM_KB_<unit>``), each with its reason beside it. The detailed router reserves
address space for a grid of the whole die, so the limit grows with the die, although
resident memory stays far lower. None of these settings touches the clock, the port
delays, the corners or a check.

.. list-table::
   :header-rows: 1

   * - unit
     - setting
     - reason
   * - ``agc_frame_seq``
     - ``CORE_UTILIZATION=15``
     - its 2,633 port bits (3,001 pins in all) do not fit the perimeter of the default die
   * - ``agc_chan_est_align``
     - pins on every track, 16 GB
     - its 19,412 port bits need more than the 13,048 places that every second track of the perimeter gives, and the router stopped under 8 GB at 5.2 GB resident
   * - ``agc_chan_est``
     - ``HOLD_SLACK_MARGIN=10``
     - hold met after the clock tree fell to -0.5 ps at WC after routing, on an input captured straight into a flop
   * - ``agc_fw_weight_cell``
     - ``CORE_UTILIZATION=55``
     - packed so that the weight engine's die stays small
   * - ``agc_fw_weights``
     - ``CORE_UTILIZATION=60``, 12 GB
     - made of large blocks; at 75 % too few tracks were left between a cell and the die edge for the cell's bus
   * - ``agc_fw_track_edge``
     - ``CORE_UTILIZATION=60``, 12 GB
     - made of large blocks; at 40 % its die of 447 um stopped the detailed router under 8 GB at 1.5 GB resident
   * - ``agc_fw_cir``
     - ``CORE_UTILIZATION=75``, 20 GB, no IR drop analysis
     - made of blocks that hold blocks, with supply stripes on M8, which has no resistance on the platform
   * - ``agc_eq_track``
     - ``CORE_UTILIZATION=75``, ``CORE_ASPECT_RATIO=0.5``, 20 GB, no IR drop analysis
     - as the CIR unit; at 40 % its die of 719 um stopped the router under 8 GB, and its two engines, 318 um square, do not fit a square core at 75 %
   * - ``agc_fw_quad_cell``
     - 20 GB
     - 283,518 cells of its own logic around its blocks, on a die of 646 um
   * - ``agc_front_end``
     - ``CORE_UTILIZATION=50``, 32 GB, four of its eight sub-units as blocks
     - see below

The front end is laid out with its four large sub-units as blocks (the search and slot
correlators, the detector and the derotator with its resampler, ten instances in the
small build) and its other four sub-units flat among them. The unit's signals cross a
block on M7 alone, which runs vertically, so every horizontal run between blocks takes
a channel between them. With all eight sub-units as blocks (15 instances), global
routing overflowed by 4.3 million tracks at 75 % utilization and by 38,000 tracks at
50 %, and the run stopped there. The small sub-units bring 590 to 3,000 pins each on
blocks of 60 to 116 um, and their wiring crowded the channels. With the four large
blocks at 50 % the overflow left after global routing was 5 tracks, and the layout
closed.

Results
-------

Every figure below was measured with the target in the first column, on the RTL in
the tree at the time. Units were still being added and changed, so the target must
be rerun before a figure is quoted. WNS is the worst setup slack at the slow corner
in picoseconds. The timer column comes from static timing of the netlist with wires
estimated from the area and an ideal clock. The estimate column adds port buffers,
a clock tree and buffered wide nets, and it also times the RAM pins.

.. list-table::
   :header-rows: 1

   * - target
     - unit and parameters
     - cells
     - flops
     - WNS timer
     - WNS estimate
   * - ``synth-unit``
     - ``agc_golay_corr`` ``MAX_LOG2=8``
     - 84,944
     - 21,718
     - 2163
     - 650
   * - ``synth-unit``
     - ``agc_golay_corr`` ``MAX_LOG2=6``
     - 46,328
     - 10,762
     - 2298
     - 1815
   * - ``synth-unit``
     - ``agc_input_cond``
     - 8,254
     - 1,324
     - 1152
     - 1063
   * - ``synth-unit``
     - ``agc_derot_resamp``
     - 80,072
     - 9,118
     - 290
     - 352
   * - ``synth-unit``
     - ``agc_regs``
     - 22,305
     - 5,743
     - 1520
     - 1725
   * - ``synth-unit``
     - ``agc_fifo`` ``DATA_W=384 DEPTH_LOG2=8``
     - 2,478
     - 798
     - 2091
     - 339
   * - ``synth-unit``
     - ``agc_detector``
     - 45,923
     - 10,119
     - 935
     - 819
   * - ``synth-unit``
     - ``agc_cfo_sco_est``
     - 33,136
     - 4,944
     - 152
     - 371
   * - ``synth-unit``
     - ``agc_timing_regress``
     - 18,981
     - 3,204
     - 256
     - 490
   * - ``synth-unit``
     - ``agc_timing_regress`` ``NUM_CHAINS=4``
     - 37,961
     - 6,356
     - 217
     - 349
   * - ``synth-unit``
     - ``agc_cordic``
     - 6,034
     - 1,335
     - 650
     - 799
   * - ``synth-unit``
     - ``agc_eq_cordic``
     - 2,780
     - 401
     - 1202
     - 1242
   * - ``synth-unit``
     - ``agc_eq_cordic`` ``VECTORING=0``
     - 2,808
     - 437
     - 1256
     - 1321
   * - ``synth-unit``
     - ``agc_frame_seq``
     - 8,461
     - 1,945
     - 387
     - 149
   * - ``synth-unit``
     - ``agc_front_end``
     - 743,258
     - 183,371
     - 300
     - 393
   * - ``synth-unit``
     - ``agc_chan_est``
     - 111,542
     - 19,400
     - 586
     - 66
   * - ``synth-unit``
     - ``agc_chan_est`` ``NUM_CHAINS=4 NUM_STREAMS=4``
     - 587,544
     - 73,285
     - 46
     - 63
   * - ``synth-unit``
     - ``agc_chan_est_stats``
     - 75,529
     - 7,201
     - 404
     - 158
   * - ``synth-unit``
     - ``agc_chan_est_stats`` ``NUM_CHAINS=4 NUM_STREAMS=4``
     - 215,655
     - 16,351
     - 128
     - 134
   * - ``synth-unit``
     - ``agc_chan_est_align`` ``NUM_CHAINS=4``
     - 266,938
     - 26,607
     - 799
     - 221
   * - ``synth-unit``
     - ``agc_denoise``
     - 74,729
     - 10,892
     - 696
     - 262
   * - ``synth-unit``
     - ``agc_fft512``
     - 89,245
     - 15,653
     - 523
     - 641
   * - ``synth-unit``
     - ``agc_cir_fft`` ``IN_W=16 OUT_W=18``
     - 80,926
     - 14,312
     - 773
     - 551
   * - ``synth-unit``
     - ``agc_ifft512``
     - 101,522
     - 16,979
     - 374
     - 602
   * - ``synth-unit``
     - ``agc_fft_weights``
     - 1,469,343
     - 296,109
     - 188
     - 343
   * - ``synth-unit``
     - ``agc_fw_quad_cell`` (large build's 4x4 cell)
     - 614,805
     - 95,055
     - 302
     - 58
   * - ``synth-unit``
     - ``agc_fw_apply``
     - 87,784
     - 7,122
     - -217
     - 8
   * - ``synth-unit``
     - ``agc_fw_apply`` ``NUM_CHAINS=4 NUM_STREAMS=4``
     - 321,531
     - 23,410
     - -44
     - 139
   * - ``synth-unit``
     - ``agc_fw_delay_rot``
     - 41,302
     - 1,619
     - 797
     - 984
   * - ``synth-unit``
     - ``agc_fw_delay_rot`` ``NUM_STREAMS=4``
     - 70,174
     - 2,835
     - 793
     - 982
   * - ``synth-unit``
     - ``agc_eq_demap``
     - 472,858
     - 89,040
     - 118
     - 172

Units without parameters were built with their defaults, which are those of the
small build. The slowest run was ``agc_fft_weights`` at 7 minutes and 8.8 GB. The
rows of ``agc_golay_corr`` with ``MAX_LOG2=8``, ``agc_fft512``, ``agc_cir_fft`` and
``agc_ifft512`` were rerun after the long delay lines moved into RAM wrappers and the
CIR engines were pruned. The rows of ``agc_front_end``, ``agc_fft_weights`` and
``agc_eq_demap``, which contain those engines, predate both changes, so the whole-top
figures below are the current ones for them. The rows of ``agc_chan_est``,
``agc_chan_est_stats`` and ``agc_fw_quad_cell`` were rerun after the changes described
under Failing paths, and so were the rows of ``agc_cordic`` and ``agc_cfo_sco_est``
after the CORDIC change. The two rows of ``agc_eq_cordic`` (the equalizer's own CORDIC,
vectoring and rotating) were added then.

The row of ``agc_derot_resamp`` was rerun on e212ea8, after every lane's Farrow tap
select was registered in the buffer (``units/derot_resamp.rst``). On the tree before
that change (ce12022) the same run gave 80,602 cells, 9,042 flops, 149 ps in the timer
and 245 ps in the estimate. Its worst timer path then ran from the ``load_at`` port to
the buffer's insertion flag, and it now runs from that port to a lane's tap select.
The unit has no parameters, so the four instances of the large build are the same
netlist, and a run with the large build's parameters stops at the unknown parameter.

The copy alignment of the large build, ``agc_chan_est_align``, has 39,108 um^2 of cells
with one tap generator for all chains and a filter streamed one lag a cycle from the
RAMs, against 122,494 um^2 in its earlier form with four tap generators and a replay
from three buffered words. The tap generator alone (``make synth-unit
UNIT=agc_chan_est_taps PARAMS='NUM_CHAINS=4'``) has 56,694 cells and 7,815 um^2, and the
largest part of the rest is the filter's 544 products of 12 or 10 by 16 bits. Its worst
path runs from the bin's tag into the tap sums of the tap generator. The large
``agc_chan_est`` row contains it and was synthesized whole in 3.7 GB. Its worst paths
are those of the unit without the alignment, the slot tag into the add stage in the
timer and the precursor scaling in the estimate (``doc/units/chan_est.rst``).

The delay correction ``agc_fw_delay_rot`` was added to the back end later, with a
row per build, and the apply array ``agc_fw_apply`` lost a stage at the same time (see
``doc/units/fft_weights.rst``). The worst path of the delay correction in both runs
starts at the bins input, with the 30 % input budget, and ends after the two products
and the sum of the rotation. The apply array misses in the timer in both runs. Its ten
worst paths all run from the registered forward bins, which drive every stream's
products, through one 18 x 18 product into its register. That stage is unchanged, and
it also missed before (by 293 ps in the small build). The estimate, which buffers the
wide nets, meets it. The row of ``agc_fft_weights`` contains neither change yet,
and the whole-top figures below contain both.

Decision update
~~~~~~~~~~~~~~~

The tracker's decision update ``agc_fw_track_update`` (``doc/units/fft_weights.rst``) was
synthesized alone with the parameters of each build, beside one forward data engine
``agc_fft512`` with its parameters in ``agc_fft_weights``. Area is that of the standard
cells, and the RAM wrappers (the forward bin store and the H copy) are black boxes.

.. list-table::
   :header-rows: 1

   * - target
     - unit and parameters
     - cells
     - flops
     - area (um^2)
     - WNS timer
     - WNS estimate
   * - ``synth-unit``
     - ``agc_fw_track_update`` ``NUM_CHAINS=2 NUM_STREAMS=2 CIR_ROUNDS=1``
     - 189,169
     - 28,610
     - 28,000
     - 683
     - 431
   * - ``synth-unit``
     - ``agc_fw_track_update`` ``NUM_CHAINS=4 NUM_STREAMS=4 CIR_ROUNDS=2``
     - 405,781
     - 58,966
     - 60,593
     - 514
     - 106
   * - ``synth-unit``
     - ``agc_fft512`` ``IN_W=12 OUT_W=18 SCALE_LOG2=2``
     - 90,020
     - 15,927
     - 13,454
     - 860
     - 642

The small build's update is about two forward engines in area and the large build's
about four and a half, against the two and four engines of the builds. The worst path
in both runs is the accumulation of the band-edge sums, from the register of the
block's first word through the select of the 60-bit accumulators and their adder. The
estimate of the small build also shows the H copy's read into the products of ``M``.
The small build's update is laid out whole (Layout per unit).

Tracker bins
~~~~~~~~~~~~

The tracker bins of the equalizer (``units/eq_demap.rst``) add, per stream, a forward
engine with the parameters of the forward data engines but ``OUT_W`` 19, a rotating
CORDIC and the rotation of lanes 1 and 6, all in ``agc_eq_track``. We synthesized it
alone with the stream counts of both builds, its engine alone, and ``agc_eq_demap``
with it in both builds and, on the tree before it (8e3108c), without it in the small
build.

.. list-table::
   :header-rows: 1

   * - target
     - unit and parameters
     - cells
     - flops
     - area (um^2)
     - WNS timer
     - WNS estimate
   * - ``synth-unit``
     - ``agc_eq_track``
     - 186,487
     - 31,952
     - 27,932
     - 379
     - 488
   * - ``synth-unit``
     - ``agc_eq_track`` ``NUM_STREAMS=4``
     - 367,927
     - 63,169
     - 55,333
     - 993
     - 394
   * - ``synth-unit``
     - ``agc_fft512`` ``IN_W=12 OUT_W=19 SCALE_LOG2=2``
     - 90,145
     - 15,943
     - 13,463
     - 363
     - 642
   * - ``synth-unit``
     - ``agc_eq_demap``
     - 593,627
     - 88,868
     - 86,849
     - 530
     - 515
   * - ``synth-unit``
     - ``agc_eq_demap``, tree before the tracker bins
     - 408,845
     - 56,704
     - 58,777
     - 195
     - 462
   * - ``synth-unit``
     - ``agc_eq_demap`` ``NUM_CHAINS=4 NUM_STREAMS=4``
     - 1,155,074
     - 169,889
     - 169,484
     - 146
     - 388

The engines are 96 % of the unit's area, and the unit adds 48 % to the area of
``agc_eq_demap``. Its worst paths in the timer lie inside an engine, from the twiddle
register of the first twiddle multiplier into its partial product, as in the engines'
own runs. The worst paths of ``agc_eq_demap`` with the unit lie outside it, from the
delay line's short-read flag into a rotation product of an LLR lane (small build) and
from the GI word of the ``eqb_ctx`` input through the Golay recursion into the block
descriptor (large build). In the large build the unit is a third of the area of
``agc_eq_demap``.

Each engine brings the two delay lines of a forward data engine behind
``agc_ram_1r1w`` (spans of 32 and 16 beats, ``DATA_W`` 272 and 288), so the small build
gains four of those lines and the large build eight. ``make synth-unit`` keeps them as
black boxes, so the figures above contain no macro. The whole-top figures below were
taken while the top left ``trk_*`` open, so they contain neither this unit nor the
decision update.

Whole top
~~~~~~~~~

``make synth`` builds the whole top with the units and repeated engines kept (see
Synthesis). The small build fits one run. The large build did not fit, because two
runs (the units of the top kept, then also the repeated engines) stopped at the
14 GB limit with 12.9 GB and 12.4 GB resident. Its back end ``agc_fft_weights`` is
therefore synthesized in a run of its own, which is an empty box in the run of the
rest, and ``make synth`` sums the two (``summary_all.txt``). The paths between the
back end and its neighbours are timed in the back end's run with the 30 % port budget,
and in the other run only up to the ports of the neighbouring units, with budgets that
synthesis sets itself. They have not been timed end to end.

``make synth-stitch`` stitches the netlists of such a split run and has the router's
static timer read them as one design. That timer has no wire model before placement
and does not time the RAM pins. On the large build it ran out of memory under the
14 GB limit twice (with four threads and with one, 11.9 GB resident), so the large top
has not been timed as one netlist.

The large rows below predate the decision update, the drift noise, the smaller copy
alignment and the table snapshot, and were not run again. The small row is
``make synth`` on a clean clone of tree 1cfc2d4, with all of them and with the
accumulator's lane control described below, which took 3 min 32 s and peaked at 11.9 GB
resident. On tree 32cf9d5, before that change, the same run gave 3,346,985 cells,
552,861 flops and 495,406 um^2, and missed the timer by 22 ps on one endpoint, from the
estimator's slot tag register through the position subtract and the lane control into
the accumulator's ``a_neg[2]``, with +268 ps in the layout estimate. ``make synth BUILD=large`` on tree e6f867d gave the back end alone 4,632,499 cells, 693,784 flops and 685,081 um^2, with +142 ps in the timer and -5 ps in the layout estimate, and the run of the rest of the top then stopped out of memory under the 14 GB limit, so the large top has no figure on this tree. The units that
these changes touch were synthesized alone as well (their own sections), and the
channel estimator, the equalizer, the band-edge unit, the decision update and the
register block meet the clock there.

.. list-table::
   :header-rows: 1

   * - target
     - run
     - cells
     - flops
     - area (um^2)
     - WNS timer
     - WNS estimate
     - peak memory
   * - ``synth BUILD=small``
     - whole top
     - 3,347,398
     - 553,138
     - 495,493
     - 335
     - 246
     - 11.9 GB
   * - ``synth BUILD=large``
     - ``agc_fft_weights``
     - 4,111,699
     - 624,968
     - 608,241
     - 233
     - 3
     - 11.2 GB (both runs)
   * - ``synth BUILD=large``
     - rest of the top
     - 2,905,161
     - 518,533
     - 425,775
     - -34
     - 117
     - 11.2 GB (both runs)
   * - ``synth BUILD=large``
     - sum of both runs
     - 7,016,860
     - 1,143,501
     - 1,034,016
     - -34
     - 3
     - --

The cells, flops and area of a large build are the sum of its two runs. RAM macros are
not in the area. The small row was run on tree 47c6daa, which has each lane's Farrow
tap select registered in the buffer. It took 5 min 17 s with four threads. Its peak
memory is the largest resident size that ``/usr/bin/time -v`` gave for the run of
``make synth``. The large rows were run on tree b9c83aa, the RTL of the release, and
took 10 minutes together. All runs were made on a machine shared with other jobs. The
back end grew by 1.4 million cells in the large build before its run, most of it the
band-edge unit's own weight cells.

The path into ``a_neg`` and ``a_xb`` had run through two carry chains of full-adder
cells after the clamped position: the lane's position (``pos + j``) and, in the second
copy of a large CEF, its offset from the copy's start, ahead of the segment shift. Its
margin in the timer of earlier runs ranged from 65 ps down to -22 ps as the rest of the
top changed around an unchanged estimator. The accumulator now registers
every lane bound less the lane number in the stage that registers the frame geometry,
so each lane compares the clamped position itself, and forms the segment from the high
bits of the position and of the lane's offset plus the carry out of the low bits, which
is a compare. The stage A registers hold the same values in every cycle: a miter of the
old and new accumulator, which is not kept in the tree, was proved by k-induction with
SymbiYosys at both builds' parameters. The unit adds 95 flops. In the small top the worst path of the timer (+335 ps) now runs from
``start_idx_reg`` into ``a_neg[7]``.

On the release RTL the rest of the large top missed the timer by 34 ps on five paths
in the resamplers of chains 0 and 2, from the Farrow phase ``mu_reg`` of the buffer
through the tap select into the Farrow's coefficient registers. The tap select drives
nets of about 100 loads, which the timer sees unbuffered and before any repair. The
same path missed by 151 ps in the small top in the run before the L-STF watchdog,
whose netlist differs only in the frame sequencer, and met by 57 ps in the large
build's earlier run, so synthesis places that fan-out differently from run to run and
the path has little margin in the timer. The layout estimate of every run meets the
clock (117 ps here), and ``agc_derot_resamp``, which holds the path, met setup with
940 ps at the slow corner after layout.

Each lane's tap select is now registered in the buffer, with one copy for the I and
one for the Q multiplexers, which synthesis keeps apart (``units/derot_resamp.rst``).
No path runs from ``mu_reg`` to the coefficient registers any more, and
``agc_derot_resamp`` meets setup after layout (Layout per unit). The
small top of 47c6daa has no resampler path among its ten worst. The large top has not
been synthesized again since, so its rows are those of the release RTL.

A flat run of the small top had run out of memory after 7.5 minutes at 14.4 GB.

Layout per unit
~~~~~~~~~~~~~~~

Every row below comes from one run of ``make pnr`` on a clean clone, on a machine of
eight cores and 24 GB shared with other jobs (synthesis of the top, simulations and the
CI run), with the defaults there: two entries at a time (``PNR_JOBS``), each on three
cores. The clone started on tree da96532 and was moved to 1cfc2d4 while the run went
on. The two trees differ only in ``rtl/agc_chan_est_acc.v``, which only the entries
``agc_chan_est_acc`` and ``agc_chan_est`` read, and both of those ran on 1cfc2d4, as did
90 of the 116 entries (``tree.txt`` of each entry). The run took 3 h 8 min and ended
with exit 0: all 116 entries closed. No process of it passed 5.2 GB resident (the
detailed router of ``agc_chan_est_align``), and the build folder took 36 GB at the end.
The tree that carries this note differs from 1cfc2d4 in documents, in one comment of
``syn/pnr.mk`` and in ``agc_chan_est_acc``, which since takes ``copy2_start - j`` from the
low bits of its copy-2 start bound instead of a second register that held the same
value; the entries ``agc_chan_est_acc`` and ``agc_chan_est`` and ``make synth`` were not
run again after that change. The longest entries were the front end (39 minutes, most of it in the equivalence
check), the copy alignment (29 minutes) and the 4x4 weight cell (15 minutes, after its
three blocks). The table is printed by
``python3 syn/pnr_report.py --rst`` from the entries' folders, in the order of
``PNR_UNITS``.

The detector's preemption window was widened to ``n - 3`` to ``n + 2`` after that run.
Its row comes from a later ``make pnr`` on a clean clone of tree 33cbc3d that listed the
detector, both search correlators, the derotator and the front end as its entries. The
detector's entry closed in 9 minutes and the front end's, with the new detector as a
block, 41 minutes after its blocks, on a machine shared with the CI run. The rows of
the detector and the front end come from that run, and the rows of the other units
still come from the run before the change.

.. list-table::
   :header-rows: 1

   * - unit and parameters
     - cells after synthesis
     - cells
     - macros
     - area (um^2)
     - utilization (%)
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - DRC
     - equivalence
     - closed
   * - ``agc_denoise_index``
     - 82
     - 120
     - 0
     - 11
     - 56.7
     - 874
     - 134
     - 1366
     - 87.0
     - 0
     - pass
     - yes
   * - ``agc_denoise_gain``
     - 146
     - 169
     - 0
     - 15
     - 46.7
     - 1020
     - 130
     - 1432
     - 84.8
     - 0
     - pass
     - yes
   * - ``agc_chan_est_recip``
     - 523
     - 556
     - 0
     - 50
     - 43.8
     - 289
     - 146
     - 1081
     - 92.4
     - 0
     - pass
     - yes
   * - ``agc_fft_lanes``
     - 1,127
     - 1,659
     - 0
     - 196
     - 51.2
     - 2192
     - 31.5
     - 2706
     - 24.1
     - 0
     - pass
     - yes
   * - ``agc_fft_round``
     - 1,513
     - 2,172
     - 0
     - 232
     - 51.8
     - 2464
     - 40.9
     - 2830
     - 27.5
     - 0
     - pass
     - yes
   * - ``agc_fft_w8``
     - 1,664
     - 2,231
     - 0
     - 306
     - 47.2
     - 2275
     - 10.4
     - 2734
     - 13.5
     - 0
     - pass
     - yes
   * - ``agc_eq_golay``
     - 2,048
     - 2,199
     - 0
     - 233
     - 42.9
     - 325
     - 160
     - 1094
     - 97.0
     - 0
     - pass
     - yes
   * - ``agc_fw_beta_inv``
     - 2,094
     - 2,233
     - 0
     - 288
     - 41.8
     - 2326
     - 40.9
     - 2944
     - 24.7
     - 0
     - pass
     - yes
   * - ``agc_fw_buffer``
     - 3,350
     - 7,007
     - 24
     - 6,317
     - 41.8
     - 2843
     - 35.1
     - 2947
     - 6.9
     - 0
     - pass
     - yes
   * - ``agc_fft_sdf``
     - 2,939
     - 3,978
     - 6
     - 1,091
     - 43.2
     - 2087
     - 34.8
     - 2644
     - 3.1
     - 0
     - pass
     - yes
   * - ``agc_eq_cordic``
     - 2,780
     - 2,939
     - 0
     - 416
     - 42.0
     - 1999
     - 44.2
     - 2825
     - 28.2
     - 0
     - pass
     - yes
   * - ``agc_eq_cordic`` ``VECTORING=0``
     - 2,808
     - 2,979
     - 0
     - 441
     - 41.8
     - 2161
     - 37.7
     - 2830
     - 25.2
     - 0
     - pass
     - yes
   * - ``agc_fifo`` ``DATA_W=384 DEPTH_LOG2=8``
     - 3,282
     - 6,560
     - 24
     - 6,340
     - 41.6
     - 2449
     - 44.2
     - 2829
     - 12.3
     - 0
     - pass
     - yes
   * - ``agc_eq_noise``
     - 3,380
     - 3,589
     - 0
     - 479
     - 41.8
     - 1950
     - 32.6
     - 2594
     - 25.4
     - 0
     - pass
     - yes
   * - ``agc_cordic``
     - 6,034
     - 6,536
     - 0
     - 1,031
     - 42.1
     - 1355
     - 29.7
     - 2293
     - 19.4
     - 0
     - pass
     - yes
   * - ``agc_eq_packer``
     - 6,145
     - 7,699
     - 0
     - 1,006
     - 46.1
     - 2612
     - 29.4
     - 2896
     - 20.2
     - 0
     - pass
     - yes
   * - ``agc_frame_seq``
     - 8,724
     - 11,689
     - 0
     - 1,417
     - 17.8
     - 985
     - 31.4
     - 1411
     - 22.6
     - 0
     - pass
     - yes
   * - ``agc_eq_llr_lane``
     - 7,806
     - 8,257
     - 0
     - 1,093
     - 41.8
     - 1136
     - 57.3
     - 2197
     - 33.6
     - 0
     - pass
     - yes
   * - ``agc_input_cond``
     - 9,650
     - 10,309
     - 0
     - 1,401
     - 41.9
     - 1470
     - 27.2
     - 2336
     - 17.9
     - 0
     - pass
     - yes
   * - ``agc_eq_record``
     - 8,477
     - 9,695
     - 0
     - 1,321
     - 43.5
     - 1184
     - 25.6
     - 2216
     - 15.4
     - 0
     - pass
     - yes
   * - ``agc_eq_output``
     - 11,996
     - 26,965
     - 112
     - 28,929
     - 41.5
     - 1494
     - 8.8
     - 1665
     - 10.7
     - 0
     - pass
     - yes
   * - ``agc_denoise_cir``
     - 10,460
     - 11,389
     - 0
     - 1,550
     - 42.3
     - 1726
     - 42.1
     - 2488
     - 26.7
     - 0
     - pass
     - yes
   * - ``agc_nco``
     - 11,154
     - 11,713
     - 0
     - 1,223
     - 41.8
     - 1949
     - 37.1
     - 2568
     - 28.3
     - 0
     - pass
     - yes
   * - ``agc_resamp_buffer``
     - 11,833
     - 13,703
     - 5
     - 2,214
     - 43.1
     - 982
     - 31.1
     - 1676
     - 23.8
     - 0
     - pass
     - yes
   * - ``agc_eq_gi_track``
     - 12,726
     - 13,463
     - 0
     - 1,839
     - 41.6
     - 1096
     - 30.2
     - 2176
     - 18.5
     - 0
     - pass
     - yes
   * - ``agc_golay_stage``
     - 12,950
     - 14,232
     - 0
     - 1,996
     - 42.7
     - 1936
     - 28.5
     - 2573
     - 19.9
     - 0
     - pass
     - yes
   * - ``agc_resamp_prefilter``
     - 13,877
     - 15,470
     - 0
     - 2,142
     - 42.4
     - 1554
     - 39.0
     - 2394
     - 26.3
     - 0
     - pass
     - yes
   * - ``agc_timing_regress``
     - 22,996
     - 24,361
     - 0
     - 3,537
     - 41.6
     - 909
     - 22.3
     - 2062
     - 16.0
     - 0
     - pass
     - yes
   * - ``agc_fw_control``
     - 26,916
     - 29,438
     - 0
     - 4,161
     - 42.5
     - 755
     - 33.0
     - 1299
     - 22.7
     - 0
     - pass
     - yes
   * - ``agc_fft_twiddle``
     - 21,422
     - 23,130
     - 0
     - 3,241
     - 42.0
     - 2466
     - 11.0
     - 2835
     - 13.4
     - 0
     - pass
     - yes
   * - ``agc_regs``
     - 33,613
     - 39,115
     - 19
     - 7,316
     - 42.8
     - 1833
     - 24.6
     - 2534
     - 19.8
     - 0
     - pass
     - yes
   * - ``agc_resamp_farrow``
     - 28,336
     - 30,681
     - 0
     - 4,413
     - 42.1
     - 1573
     - 10.9
     - 2402
     - 12.6
     - 0
     - pass
     - yes
   * - ``agc_chan_est_acc``
     - 31,291
     - 42,859
     - 34
     - 8,897
     - 44.6
     - 471
     - 5.6
     - 1864
     - 11.5
     - 0
     - pass
     - yes
   * - ``agc_cfo_sco_est``
     - 35,822
     - 39,198
     - 0
     - 5,487
     - 42.2
     - 1063
     - 17.9
     - 2139
     - 15.7
     - 0
     - pass
     - yes
   * - ``agc_fw_delay_rot``
     - 41,302
     - 44,670
     - 0
     - 5,906
     - 42.2
     - 1120
     - 40.0
     - 2194
     - 28.4
     - 0
     - pass
     - yes
   * - ``agc_detector``
     - 48,078
     - 50,518
     - 0
     - 7,151
     - 41.4
     - 1400
     - 27.6
     - 2331
     - 18.3
     - 0
     - pass
     - yes
   * - ``agc_golay_corr`` ``MAX_LOG2=6``
     - 46,328
     - 49,180
     - 0
     - 7,042
     - 41.7
     - 2852
     - 28.7
     - 3038
     - 20.0
     - 0
     - pass
     - yes
   * - ``agc_chan_est_stats``
     - 76,139
     - 81,948
     - 0
     - 11,312
     - 41.8
     - 943
     - 14.2
     - 2102
     - 15.6
     - 0
     - pass
     - yes
   * - ``agc_denoise``
     - 74,824
     - 87,672
     - 60
     - 17,510
     - 42.4
     - 1304
     - 5.8
     - 2267
     - 3.6
     - 0
     - pass
     - yes
   * - ``agc_fw_weight_cell``
     - 74,807
     - 80,299
     - 0
     - 11,646
     - 57.4
     - 1184
     - 15.1
     - 2834
     - 14.2
     - 0
     - pass
     - yes
   * - ``agc_derot_resamp``
     - 80,080
     - 85,785
     - 5
     - 12,135
     - 41.6
     - 1131
     - 21.2
     - 2166
     - 12.7
     - 0
     - pass
     - yes
   * - ``agc_golay_corr`` ``MAX_LOG2=8``
     - 85,161
     - 93,098
     - 27
     - 15,974
     - 41.8
     - 2856
     - 27.9
     - 3022
     - 13.8
     - 0
     - pass
     - yes
   * - ``agc_fw_apply``
     - 87,784
     - 95,451
     - 0
     - 13,648
     - 42.2
     - 1100
     - 11.0
     - 1750
     - 12.2
     - 0
     - pass
     - yes
   * - ``agc_chan_est``
     - 133,909
     - 155,505
     - 34
     - 24,728
     - 43.2
     - 1624
     - 12.1
     - 1751
     - 12.7
     - 0
     - pass
     - yes
   * - ``agc_fw_track_start``
     - 1,457
     - 1,595
     - 0
     - 174
     - 43.1
     - 849
     - 11.8
     - 2058
     - 14.0
     - 0
     - pass
     - yes
   * - ``agc_regs_fold``
     - 8,466
     - 9,722
     - 0
     - 1,228
     - 44.1
     - 1312
     - 63.6
     - 1565
     - 36.7
     - 0
     - pass
     - yes
   * - ``agc_fw_track_factor``
     - 75,668
     - 80,218
     - 0
     - 11,092
     - 41.5
     - 1746
     - 22.1
     - 2748
     - 13.9
     - 0
     - pass
     - yes
   * - ``agc_fft_sdf`` ``ROT_BIT=7``
     - 3,423
     - 4,470
     - 6
     - 1,147
     - 43.0
     - 1998
     - 28.9
     - 2597
     - 2.8
     - 0
     - pass
     - yes
   * - ``agc_fft_sdf`` ``STRIDE_LOG2=4 IN_DW=17 OUT_DW=18``
     - 3,024
     - 4,236
     - 7
     - 1,214
     - 43.3
     - 2075
     - 28.3
     - 2630
     - 3.7
     - 0
     - pass
     - yes
   * - ``agc_fft_w8`` ``DW=18 A_BIT=6``
     - 5,084
     - 5,851
     - 0
     - 772
     - 43.8
     - 2032
     - 35.0
     - 2616
     - 25.2
     - 0
     - pass
     - yes
   * - ``agc_fft_sdf`` ``STRIDE_LOG2=3 IN_DW=18 OUT_DW=19``
     - 7,056
     - 7,766
     - 0
     - 1,192
     - 42.8
     - 2018
     - 32.8
     - 2614
     - 21.0
     - 0
     - pass
     - yes
   * - ``agc_fft_twiddle`` ``DW=19``
     - 24,565
     - 26,709
     - 0
     - 3,749
     - 42.2
     - 2187
     - 11.6
     - 2777
     - 13.3
     - 0
     - pass
     - yes
   * - ``agc_fft_sdf`` ``STRIDE_LOG2=2 IN_DW=19 OUT_DW=20 ROT_BIT=4``
     - 5,521
     - 6,271
     - 0
     - 881
     - 43.3
     - 1831
     - 29.5
     - 2524
     - 17.9
     - 0
     - pass
     - yes
   * - ``agc_fft_sdf`` ``STRIDE_LOG2=1 IN_DW=20 OUT_DW=21``
     - 3,814
     - 4,541
     - 0
     - 622
     - 44.6
     - 1898
     - 25.5
     - 2551
     - 20.4
     - 0
     - pass
     - yes
   * - ``agc_fft_w8`` ``DW=21 A_BIT=3``
     - 6,176
     - 7,117
     - 0
     - 922
     - 43.7
     - 1840
     - 36.1
     - 2523
     - 23.5
     - 0
     - pass
     - yes
   * - ``agc_fft_sdf`` ``STRIDE_LOG2=0 IN_DW=21 OUT_DW=22``
     - 3,202
     - 3,957
     - 0
     - 527
     - 45.4
     - 1824
     - 24.7
     - 2527
     - 20.1
     - 0
     - pass
     - yes
   * - ``agc_fft_twiddle`` ``DW=22 FINE=1``
     - 22,711
     - 24,786
     - 0
     - 3,544
     - 42.4
     - 2162
     - 15.9
     - 2710
     - 13.5
     - 0
     - pass
     - yes
   * - ``agc_fft_lanes`` ``IN_DW=22 OUT_DW=23 ROT_BIT=1``
     - 1,534
     - 2,265
     - 0
     - 268
     - 50.7
     - 1884
     - 31.4
     - 2556
     - 24.7
     - 0
     - pass
     - yes
   * - ``agc_fft_lanes`` ``SPAN_LOG2=1 IN_DW=23 OUT_DW=23 HALVE=1``
     - 1,830
     - 2,585
     - 0
     - 306
     - 49.4
     - 1883
     - 31.3
     - 2544
     - 24.4
     - 0
     - pass
     - yes
   * - ``agc_fft_w8`` ``DW=23``
     - 2,438
     - 3,265
     - 0
     - 443
     - 47.4
     - 1934
     - 6.8
     - 2566
     - 9.2
     - 0
     - pass
     - yes
   * - ``agc_fft_lanes`` ``SPAN_LOG2=0 IN_DW=23 OUT_DW=23 HALVE=1``
     - 1,831
     - 2,589
     - 0
     - 306
     - 49.4
     - 1889
     - 35.1
     - 2547
     - 26.4
     - 0
     - pass
     - yes
   * - ``agc_fft_round`` ``IN_DW=23``
     - 1,481
     - 2,137
     - 0
     - 231
     - 51.6
     - 2437
     - 40.6
     - 2817
     - 27.1
     - 0
     - pass
     - yes
   * - ``agc_fft_sdf`` ``IN_DW=22 OUT_DW=22 HALVE=1``
     - 4,329
     - 6,039
     - 8
     - 1,526
     - 43.9
     - 1867
     - 30.7
     - 2547
     - 9.5
     - 0
     - pass
     - yes
   * - ``agc_fft_sdf`` ``STRIDE_LOG2=4 IN_DW=22 OUT_DW=22 HALVE=1 ROT_BIT=7 CONJ=1``
     - 5,002
     - 6,578
     - 8
     - 1,579
     - 43.4
     - 1820
     - 26.2
     - 2510
     - 4.1
     - 0
     - pass
     - yes
   * - ``agc_fft_w8`` ``DW=22 A_BIT=6 CONJ=1``
     - 6,718
     - 7,702
     - 0
     - 1,001
     - 43.6
     - 1793
     - 34.2
     - 2500
     - 22.2
     - 0
     - pass
     - yes
   * - ``agc_fft_sdf`` ``STRIDE_LOG2=3 IN_DW=22 OUT_DW=22 HALVE=1``
     - 8,801
     - 9,665
     - 0
     - 1,447
     - 42.5
     - 1928
     - 33.7
     - 2566
     - 20.5
     - 0
     - pass
     - yes
   * - ``agc_fft_twiddle`` ``DW=22 CONJ=1``
     - 27,827
     - 30,129
     - 0
     - 4,262
     - 42.4
     - 2152
     - 8.0
     - 2684
     - 9.2
     - 0
     - pass
     - yes
   * - ``agc_fft_sdf`` ``STRIDE_LOG2=2 IN_DW=22 OUT_DW=22 HALVE=1``
     - 5,964
     - 6,776
     - 0
     - 961
     - 43.4
     - 1897
     - 31.2
     - 2552
     - 19.7
     - 0
     - pass
     - yes
   * - ``agc_fft_sdf`` ``STRIDE_LOG2=1 IN_DW=22 OUT_DW=22 HALVE=1 ROT_BIT=4 CONJ=1``
     - 5,284
     - 6,117
     - 0
     - 798
     - 44.1
     - 1787
     - 34.8
     - 2499
     - 21.6
     - 0
     - pass
     - yes
   * - ``agc_fft_w8`` ``DW=22 A_BIT=3 CONJ=1``
     - 6,564
     - 7,556
     - 0
     - 983
     - 43.8
     - 1854
     - 35.5
     - 2523
     - 23.2
     - 0
     - pass
     - yes
   * - ``agc_fft_sdf`` ``STRIDE_LOG2=0 IN_DW=22 OUT_DW=22 HALVE=1``
     - 3,836
     - 4,612
     - 0
     - 596
     - 44.8
     - 1855
     - 30.5
     - 2542
     - 22.4
     - 0
     - pass
     - yes
   * - ``agc_fft_twiddle`` ``DW=22 FINE=1 CONJ=1``
     - 22,032
     - 24,156
     - 0
     - 3,472
     - 42.4
     - 2215
     - 7.2
     - 2957
     - 10.6
     - 0
     - pass
     - yes
   * - ``agc_fft_lanes`` ``IN_DW=22 OUT_DW=22 HALVE=1``
     - 1,754
     - 2,480
     - 0
     - 292
     - 50.0
     - 1926
     - 39.5
     - 2571
     - 27.1
     - 0
     - pass
     - yes
   * - ``agc_fft_lanes`` ``SPAN_LOG2=1 IN_DW=22 OUT_DW=22 HALVE=1 ROT_BIT=1 CONJ=1``
     - 1,690
     - 2,412
     - 0
     - 284
     - 50.0
     - 1902
     - 34.1
     - 2568
     - 24.7
     - 0
     - pass
     - yes
   * - ``agc_fft_w8`` ``DW=22 CONJ=1``
     - 2,338
     - 3,114
     - 0
     - 424
     - 47.2
     - 1943
     - 5.9
     - 2568
     - 10.6
     - 0
     - pass
     - yes
   * - ``agc_fft_lanes`` ``SPAN_LOG2=0 IN_DW=22 OUT_DW=22 HALVE=1``
     - 1,756
     - 2,477
     - 0
     - 292
     - 50.0
     - 1927
     - 38.1
     - 2568
     - 25.3
     - 0
     - pass
     - yes
   * - ``agc_fft_round`` ``IN_DW=22 OUT_W=16``
     - 1,319
     - 1,909
     - 0
     - 206
     - 51.5
     - 2542
     - 40.0
     - 2868
     - 26.8
     - 0
     - pass
     - yes
   * - ``agc_fft_sdf`` ``STRIDE_LOG2=2 IN_DW=23 OUT_DW=24 ROT_BIT=4``
     - 6,623
     - 7,522
     - 0
     - 1,057
     - 43.3
     - 1614
     - 26.9
     - 2404
     - 17.3
     - 0
     - pass
     - yes
   * - ``agc_fft_twiddle`` ``DW=23``
     - 28,752
     - 31,311
     - 0
     - 4,408
     - 42.3
     - 2035
     - 13.5
     - 2748
     - 12.4
     - 0
     - pass
     - yes
   * - ``agc_fft_sdf`` ``STRIDE_LOG2=1 IN_DW=24 OUT_DW=25``
     - 4,511
     - 5,393
     - 0
     - 741
     - 44.5
     - 1688
     - 23.4
     - 2450
     - 18.6
     - 0
     - pass
     - yes
   * - ``agc_fft_w8`` ``DW=25 A_BIT=3``
     - 7,789
     - 8,918
     - 0
     - 1,142
     - 43.6
     - 1653
     - 41.2
     - 2425
     - 26.7
     - 0
     - pass
     - yes
   * - ``agc_fft_sdf`` ``STRIDE_LOG2=0 IN_DW=25 OUT_DW=26``
     - 3,887
     - 4,782
     - 0
     - 627
     - 45.5
     - 1529
     - 28.7
     - 2380
     - 21.7
     - 0
     - pass
     - yes
   * - ``agc_fft_twiddle`` ``DW=26 FINE=1``
     - 26,384
     - 29,010
     - 0
     - 4,153
     - 42.7
     - 2038
     - 11.2
     - 2742
     - 12.1
     - 0
     - pass
     - yes
   * - ``agc_fft_lanes`` ``IN_DW=26 OUT_DW=26 ROT_BIT=1``
     - 1,759
     - 2,603
     - 0
     - 308
     - 50.8
     - 1718
     - 32.6
     - 2468
     - 25.9
     - 0
     - pass
     - yes
   * - ``agc_fft_lanes`` ``SPAN_LOG2=1 IN_DW=26 OUT_DW=26``
     - 1,759
     - 2,603
     - 0
     - 308
     - 50.8
     - 1725
     - 28.6
     - 2472
     - 22.5
     - 0
     - pass
     - yes
   * - ``agc_fft_w8`` ``DW=26``
     - 2,744
     - 3,690
     - 0
     - 500
     - 47.4
     - 1767
     - 4.8
     - 2487
     - 9.4
     - 0
     - pass
     - yes
   * - ``agc_fft_lanes`` ``SPAN_LOG2=0 IN_DW=26 OUT_DW=26``
     - 1,758
     - 2,603
     - 0
     - 308
     - 50.8
     - 1694
     - 31.7
     - 2466
     - 24.4
     - 0
     - pass
     - yes
   * - ``agc_fft_round`` ``IN_DW=26``
     - 1,547
     - 2,254
     - 0
     - 236
     - 52.6
     - 2521
     - 40.4
     - 2859
     - 27.2
     - 0
     - pass
     - yes
   * - ``agc_fw_track_start`` ``NUM_CHAINS=4``
     - 4,475
     - 4,733
     - 0
     - 518
     - 42.0
     - 1121
     - 14.0
     - 2196
     - 15.3
     - 0
     - pass
     - yes
   * - ``agc_eq_packer`` ``NUM_STREAMS=4``
     - 12,680
     - 15,938
     - 0
     - 2,029
     - 46.2
     - 2592
     - 45.4
     - 2889
     - 27.7
     - 0
     - pass
     - yes
   * - ``agc_eq_record`` ``NUM_STREAMS=4``
     - 11,884
     - 13,403
     - 0
     - 1,825
     - 43.3
     - 1219
     - 29.6
     - 2230
     - 19.1
     - 0
     - pass
     - yes
   * - ``agc_fw_buffer`` ``NUM_CHAINS=4 BUF_BLOCKS=8``
     - 8,191
     - 20,766
     - 96
     - 24,478
     - 41.6
     - 2543
     - 23.7
     - 2835
     - 6.4
     - 0
     - pass
     - yes
   * - ``agc_timing_regress`` ``NUM_CHAINS=4``
     - 45,474
     - 48,342
     - 0
     - 7,054
     - 41.6
     - 843
     - 26.5
     - 2032
     - 20.3
     - 0
     - pass
     - yes
   * - ``agc_cfo_sco_est`` ``NUM_CHAINS=4``
     - 56,187
     - 61,866
     - 0
     - 8,579
     - 42.3
     - 443
     - 26.5
     - 1833
     - 23.6
     - 0
     - pass
     - yes
   * - ``agc_frame_seq`` ``NUM_CHAINS=4 NUM_STREAMS=4``
     - 9,471
     - 12,830
     - 0
     - 1,564
     - 18.1
     - 734
     - 22.8
     - 1292
     - 14.9
     - 0
     - pass
     - yes
   * - ``agc_eq_output`` ``NUM_STREAMS=4``
     - 22,061
     - 51,826
     - 224
     - 57,556
     - 41.5
     - 837
     - 13.0
     - 1529
     - 11.2
     - 0
     - pass
     - yes
   * - ``agc_regs`` ``NUM_CHAINS=4 NUM_STREAMS=4``
     - 34,340
     - 40,173
     - 19
     - 7,427
     - 42.9
     - 1735
     - 24.7
     - 2479
     - 18.9
     - 0
     - pass
     - yes
   * - ``agc_fw_control`` ``NUM_CHAINS=4 BUF_BLOCKS=8 FEED_ROUNDS=2 START_GAP=255``
     - 27,415
     - 30,035
     - 0
     - 4,247
     - 42.5
     - 698
     - 31.3
     - 1274
     - 20.7
     - 0
     - pass
     - yes
   * - ``agc_fw_delay_rot`` ``NUM_STREAMS=4``
     - 70,174
     - 77,413
     - 0
     - 10,556
     - 42.4
     - 1038
     - 34.3
     - 2171
     - 19.4
     - 0
     - pass
     - yes
   * - ``agc_fw_control`` ``START_GAP=0``
     - 26,898
     - 29,434
     - 0
     - 4,159
     - 42.5
     - 787
     - 31.3
     - 1297
     - 22.6
     - 0
     - pass
     - yes
   * - ``agc_fw_track_update``
     - 189,905
     - 207,279
     - 34
     - 37,583
     - 41.7
     - 1083
     - 31.9
     - 2697
     - 12.8
     - 0
     - pass
     - yes
   * - ``agc_fft_round`` ``IN_DW=23 OUT_W=19``
     - 1,542
     - 2,202
     - 0
     - 240
     - 51.1
     - 2448
     - 31.7
     - 2824
     - 24.5
     - 0
     - pass
     - yes
   * - ``agc_chan_est_align``
     - 266,938
     - 313,693
     - 0
     - 42,606
     - 43.6
     - 975
     - 27.1
     - 2098
     - 19.8
     - 0
     - pass
     - yes
   * - ``agc_fw_quad_output``
     - 33,855
     - 37,721
     - 0
     - 5,135
     - 42.7
     - 1279
     - 7.0
     - 2262
     - 6.1
     - 0
     - pass
     - yes
   * - ``agc_fw_quad_gram``
     - 87,871
     - 99,265
     - 0
     - 13,016
     - 42.6
     - 1799
     - 13.7
     - 2785
     - 14.2
     - 0
     - pass
     - yes
   * - ``agc_fw_quad_schur``
     - 216,170
     - 235,109
     - 0
     - 32,781
     - 41.9
     - 740
     - 13.7
     - 2012
     - 15.7
     - 0
     - pass
     - yes
   * - ``agc_fw_track_edge``
     - 54,379
     - 66,700
     - 12
     - 80,139
     - 60.8
     - 1116
     - 35.9
     - 2185
     - 18.2
     - 0
     - pass
     - yes
   * - ``agc_fft512`` ``SCALE_LOG2=2``
     - 16
     - 13,762
     - 15
     - 41,254
     - 41.3
     - 1988
     - 20.1
     - 2593
     - 11.5
     - 0
     - pass
     - yes
   * - ``agc_ifft512``
     - 16
     - 16,588
     - 15
     - 46,278
     - 41.3
     - 1681
     - 69.3
     - 2434
     - 29.3
     - 0
     - pass
     - yes
   * - ``agc_cir_fft``
     - 4,392
     - 19,099
     - 11
     - 35,828
     - 41.6
     - 2000
     - 27.5
     - 2606
     - 19.9
     - 0
     - pass
     - yes
   * - ``agc_fw_cir``
     - 3,117
     - 23,171
     - 27
     - 354,265
     - 75.4
     - 1398
     - 86.4
     - 2263
     - 4.1
     - 0
     - pass
     - yes
   * - ``agc_fw_weights``
     - 7,485
     - 14,969
     - 8
     - 169,057
     - 60.2
     - 2474
     - 18.4
     - 2861
     - 4.0
     - 0
     - pass
     - yes
   * - ``agc_front_end``
     - 86,006
     - 148,211
     - 10
     - 304,677
     - 50.9
     - 829
     - 29.1
     - 2066
     - 22.4
     - 0
     - pass
     - yes
   * - ``agc_fw_quad_cell``
     - 283,518
     - 311,385
     - 3
     - 168,452
     - 40.6
     - 1175
     - 37.3
     - 2773
     - 16.7
     - 0
     - pass
     - yes
   * - ``agc_fft512`` ``OUT_W=19 SCALE_LOG2=2``
     - 16
     - 17,669
     - 15
     - 41,624
     - 41.6
     - 1821
     - 57.8
     - 2513
     - 29.4
     - 0
     - pass
     - yes
   * - ``agc_eq_track``
     - 19,102
     - 23,014
     - 2
     - 205,910
     - 75.2
     - 1833
     - 18.2
     - 2542
     - 13.6
     - 0
     - pass
     - yes

Cells after synthesis are those of layout synthesis, with the RAM wrappers built and
any blocks as black boxes, so for a unit with blocks they count its own logic. Cells
are standard cells after layout, without fill, tap and decap cells, so they include the
buffers of repair and of the clock tree. Macros are the RAM macros and the blocks. The
area is that of the cells and the macros, including the outlines of the blocks, and
utilization is that area over the core. Slacks are in ps, at the slow corner (WC) and
the fast corner (BC), after extraction of the routed design. DRC counts the router's
violations at the end of the route. Every net of every row is routed, and every unit
with blocks passed the supply check.

An entry is a module at its defaults, which are those of the small build, unless
parameters are given. The three FFT engines build their stages from the same modules,
each instance with its own widths, halving, rotation and conjugation, so the stages
are laid out at every parameter set that the engines give them (the lists
``PNR_BLOCKS_agc_fft512``, ``PNR_BLOCKS_agc_ifft512`` and ``PNR_BLOCKS_agc_cir_fft``), as
well as at the modules' defaults. The CIR engine replaces stages 1 to 3 with its own
pruned input logic, and the twiddle ROM is laid out inside its twiddle stage. The
engine of the tracker bins differs from the forward data engine in its rounding stage
alone.

Eight entries miss the timer of their own layout synthesis and meet setup after layout,
where repair sizes and buffers their paths. The timer uses wire loads from the area and
no buffering of wide nets, and the layout estimate of synthesis meets each of them.

.. list-table::
   :header-rows: 1

   * - unit and parameters
     - WNS timer
     - WNS estimate
     - setup WC after layout
   * - ``agc_fw_quad_schur``
     - -459
     - 17
     - 740
   * - ``agc_chan_est_acc``
     - -249
     - 54
     - 471
   * - ``agc_fw_apply``
     - -217
     - 8
     - 1100
   * - ``agc_eq_llr_lane``
     - -156
     - 27
     - 1136
   * - ``agc_eq_record``
     - -109
     - 135
     - 1184
   * - ``agc_timing_regress`` ``NUM_CHAINS=4``
     - -88
     - 1
     - 843
   * - ``agc_eq_output`` ``NUM_STREAMS=4``
     - -77
     - 785
     - 837
   * - ``agc_cfo_sco_est`` ``NUM_CHAINS=4``
     - -66
     - 90
     - 443

``agc_chan_est_acc`` alone misses from the ``slot_tag`` input, with its 30 % budget,
through the position subtract into the lane control. Inside ``agc_chan_est`` that input
comes from a register, and the whole small top meets the timer (see Whole top).

``agc_fifo`` with ``DATA_W=384 DEPTH_LOG2=8`` was first laid out with its 256 words in
two banks of ``fakeregfile_128x64``. The router left 1,817 violations with the 2 um
halo, and 1,144 with the 10 um halo, all at the macros' M4 pins and supply rails. The
wrapper therefore builds arrays of 128 words and more from ``fakeregfile_64x64``
(see RAM wrappers).

Coverage of the top
~~~~~~~~~~~~~~~~~~~

Every module of both builds is laid out in at least one entry of ``make pnr``, whole,
as a block or inside a unit that is laid out whole. The list gives the hierarchy of the
top and how each module is laid out. "Whole" means an entry of its own at the small
build's parameters unless others are named.

.. list-table::
   :header-rows: 1

   * - module
     - layout
   * - ``agc_top``
     - through its six units; its own logic, one combinational select, is not laid out
   * - -- ``agc_regs``
     - whole, at both builds' parameters
   * - -- -- ``agc_regs_fold``
     - whole, and inside ``agc_regs``; ``agc_regs_axil``, ``agc_regs_status_fifo`` and ``agc_fold_queue`` inside ``agc_regs``
   * - -- ``agc_front_end``
     - whole, with its four large sub-units as blocks and the other four flat among them; the large build's at the small build's parameters
   * - -- -- ``agc_input_cond``
     - whole, and inside the front end
   * - -- -- ``agc_golay_corr`` ``MAX_LOG2=6`` and ``MAX_LOG2=8``
     - whole, as blocks of the front end
   * - -- -- -- ``agc_golay_stage``
     - whole at its defaults, and inside both correlators
   * - -- -- ``agc_detector``
     - whole, as a block of the front end
   * - -- -- ``agc_derot_resamp``
     - whole, as a block of the front end
   * - -- -- -- ``agc_nco``, ``agc_resamp_prefilter``, ``agc_resamp_buffer``, ``agc_resamp_farrow``
     - whole, and inside the resampler
   * - -- -- ``agc_cfo_sco_est``
     - whole, at both builds' parameters, and inside the front end
   * - -- -- -- ``agc_cordic``
     - whole, and inside the estimator
   * - -- -- ``agc_timing_regress``
     - whole, at both builds' parameters, and inside the front end; ``agc_timing_regress_fit`` inside it
   * - -- -- ``agc_frame_seq``
     - whole, at both builds' parameters, and inside the front end
   * - -- ``agc_chan_est``
     - whole; the large build's at the small build's parameters
   * - -- -- ``agc_chan_est_acc``, ``agc_chan_est_recip``, ``agc_chan_est_stats``
     - whole
   * - -- -- -- ``agc_chan_est_align`` (large build only)
     - whole, with ``agc_chan_est_taps`` and ``agc_chan_est_sincos`` inside it
   * - -- ``agc_denoise``
     - whole; the large build's at the small build's parameters
   * - -- -- ``agc_denoise_cir``, ``agc_denoise_gain``, ``agc_denoise_index``
     - whole, and inside the denoiser; ``agc_denoise_thresh`` inside ``agc_denoise_cir``
   * - -- ``agc_fft_weights``
     - through its units; its own logic (the alignment of the forward bins, two RAM lines and the selects between its units) is not laid out
   * - -- -- ``agc_fft512`` ``SCALE_LOG2=2``
     - whole, with its 15 stages as blocks
   * - -- -- -- ``agc_fft_sdf``, ``agc_fft_w8``, ``agc_fft_twiddle``, ``agc_fft_lanes``, ``agc_fft_round``
     - whole at their defaults and at every parameter set that the three engines give them; ``agc_fft_twiddle_rom`` inside the twiddle stage
   * - -- -- ``agc_fw_control``
     - whole, at its defaults, at the small build's start gap and at the large build's parameters
   * - -- -- ``agc_fw_buffer``
     - whole, at both builds' parameters
   * - -- -- ``agc_fw_cir``
     - whole, with its four CIR engines as blocks, each with its 11 stages as blocks; the large build's at the small build's parameters
   * - -- -- ``agc_fw_weights``
     - whole, with its eight weight cells as blocks; the large build's through its 4x4 cell below
   * - -- -- -- ``agc_fw_weight_cell`` (small build only)
     - whole, as a block
   * - -- -- -- ``agc_fw_beta_inv``, ``agc_fw_delay``
     - whole, and inside the weight engine; ``agc_fw_noise_exp`` inside it
   * - -- -- -- ``agc_fw_quad_cell`` (large build only)
     - whole, with its Gram, Schur and output stages as blocks
   * - -- -- -- -- ``agc_fw_quad_gram``, ``agc_fw_quad_schur``, ``agc_fw_quad_output``
     - whole, as blocks; ``agc_fw_block_norm`` and ``agc_fw_cdot`` inside them
   * - -- -- ``agc_fw_track_start``
     - whole, at both builds' parameters
   * - -- -- ``agc_fw_track_update``
     - whole; ``agc_fw_track_upd_bins`` inside it; the large build's at the small build's parameters
   * - -- -- ``agc_fw_track_edge``
     - whole, with its factor and two weight cells as blocks; the large build's at the small build's parameters
   * - -- -- -- ``agc_fw_track_factor``
     - whole, as a block; ``agc_fw_track_drift`` and ``agc_fw_track_rsqrt_rom`` inside it
   * - -- -- ``agc_fw_apply``
     - whole; the large build's at the small build's parameters
   * - -- -- ``agc_fw_delay_rot``
     - whole, at both builds' parameters
   * - -- ``agc_eq_demap``
     - through its units; its own logic (the delay line of the bins, the block descriptors and the selects between its units) is not laid out
   * - -- -- ``agc_ifft512``
     - whole, with its 15 stages as blocks
   * - -- -- ``agc_eq_track``
     - whole, with its two engines (``agc_fft512`` ``OUT_W=19 SCALE_LOG2=2``, each with its 15 stages as blocks) as blocks; ``agc_eq_track_chips``, ``agc_eq_track_rotate``, its CORDICs and FIFOs flat; the large build's at the small build's parameters
   * - -- -- ``agc_eq_golay``, ``agc_eq_noise``, ``agc_eq_llr_lane``
     - whole
   * - -- -- ``agc_eq_gi_track``
     - whole; ``agc_eq_cordic``, both kinds, whole and inside it
   * - -- -- ``agc_eq_packer``, ``agc_eq_record``, ``agc_eq_output``
     - whole, at both builds' parameters; ``agc_eq_db_table`` inside the record
   * - -- -- ``agc_fifo`` ``DATA_W=384 DEPTH_LOG2=8``
     - whole; the other FIFOs, ``agc_ram_1r1w`` with its register files, ``agc_recip`` and the ROMs inside the units that hold them

A sub-unit that a unit instantiates at other parameters than its own entries is laid
out at those parameters only inside that unit, and only where the unit is laid out
whole. The logic that joins the units of the top, of ``agc_fft_weights`` and of
``agc_eq_demap`` has no layout: those three are past 40,000 cells and are laid out
unit by unit, as the requirements allow. They were not laid out whole with their
units as blocks: ``agc_fw_cir`` and ``agc_eq_track`` hold blocks that hold blocks, so
their supply pins are on M8, beside units with pins on M6 and M7, and
``syn/pnr_pdn_blocks.tcl`` builds a grid for blocks whose supply pins share one layer.

Failing paths
-------------

Two rounds of RTL changes closed the paths of the detector, the CFO and SCO
estimator, the CORDIC, the frame sequencer, the channel estimator, the twiddle
multiply of both FFT engines, the weight cells and the equalizer. The timing
regression first missed by 252 ps in its 18x18 fit products and by 165 ps from the
weight port through the filter multiply. Its products are now split into two 18x9
halves, and the filter gains are registered. Every unit in the
table now meets 4545 ps in the timer and in the estimate. The clock stays at 4545 ps.

The inverse engine with its long delay lines in RAM first missed the estimate by 12 ps
on a path from the RAM output through the halving butterfly back into the RAM input.
Registering the write data of those lines closed it (602 ps).

Before the changes below, the whole small top missed the timer by 254 ps on the
precursor scaling of the channel estimator (``pre_ratio_reg`` to
``u_stats.head_scaled``). ``agc_chan_est_stats`` formed the 32 x 16 product of a
precursor power and the pre-ratio, rounded it up and saturated it in one stage. The
head register now holds the product over 256 with a sticky bit, and comparing that
with twice the main-tap power gives the same flags, so the stage holds the multiply
alone. The ratios, the cut length and the rounding half of the noise variance are
registered at the port of the statistics block, and the delay-spread product is
formed in two halves over two cycles, ahead of its first use. Flags, results and
latencies are unchanged. Alone the statistics block went from -364 ps to 273 ps in the
timer (its worst path had run from the spread ratio port into the spread floor), and
in the whole small top the channel estimator now keeps 104 ps.

A later run of the whole small top missed the timer by 70 ps (412 ps in total) on ten
endpoints in the CORDIC of the CFO and SCO estimator, from ``down_reg`` of stages 5
and 7 to the ``x``, ``y``, ``x_down`` and ``y_down`` registers of the next stage. That
register picked the candidate of the stage before and, through the sign of the picked
``y``, the direction of the first rotation, so it drove 73 loads ahead of two 28-bit
adders. The CORDIC now keeps the pick and the sign of the picked ``y`` in one register
per datapath, and the sign is formed in the stage before (see
``doc/units/cfo_sco_est.rst``). Angles and latency are unchanged. Alone the CORDIC went
from 394 ps to 650 ps in the timer.

By the time of the change, other changes to the front end had moved those paths to
307 ps in the whole small top, and the divider of the timing regression had become the
worst path. We ran ``make synth BUILD=small`` on the tree just before the CORDIC change
and on the tree with it:

.. list-table::
   :header-rows: 1

   * - figure
     - before
     - after
   * - worst CORDIC path in the timer (ps)
     - 307
     - 621
   * - worst path of the equalizer's CORDIC in the timer (ps)
     - 810
     - 790
   * - WNS timer (ps)
     - -26
     - -50
   * - failing endpoints in the timer
     - 40
     - 60
   * - WNS estimate (ps)
     - 214
     - 204

The two CORDIC rows come from the same runs with a list of the 3,000 worst endpoints
added to the synthesis reports, because ``timing.rpt`` shows only the ten worst. The
equalizer's CORDIC has no pick register and keeps 790 ps in the top, so it was left as
it is.

Before the radix-8 divider (``doc/units/timing_regress.rst``), every failing endpoint
of the small top was in the restoring divider of the timing regression, from
``div_num_reg[0]`` to ``div_num_reg[1]`` in ``agc_timing_regress_fit`` of one chain.
Each stage of that divider chained three trial subtractions, each followed by the
select of the remainder, and the worst endpoint missed by 50 ps. The radix-8 stages
form seven trial subtractions side by side and pick three quotient bits at once, and
the small top now meets the timer (see Whole top).

In the back end of the large build the timer missed by 29 ps, and the estimate kept
3 ps, on the variable shift and subtract of the 4x4 cells (``sh_q37_reg`` to
``u38_values`` in ``agc_fw_quad_cell``). Both alignment shifts of ``U = Qa - Pa W2`` now
sit in the stage before, where ``Qa`` is a plain register and the ``Pa W2`` sums leave
time, so the stage of ``U`` holds only the 50-bit subtraction. Values and latency are
unchanged. The back end's run now meets the timer with 213 ps and the estimate with
175 ps. Its worst path in the timer is the alignment of ``R'`` in ``agc_fw_quad_schur``
(``sh_r1_reg`` to ``r16_values``), which has the same form.

Not yet run
-----------

- Layout of the whole top, and of ``agc_fft_weights`` and ``agc_eq_demap`` whole (see
  Coverage of the top).
- Layout of ``agc_fw_track_edge``, the FFT engines, ``agc_fw_weights``,
  ``agc_fw_quad_cell``, ``agc_eq_track`` and ``agc_front_end`` flat. They are laid out
  with their sub-units as blocks.
- Layout of the large build's units that are past 40,000 cells at its parameters (the
  front end, the channel estimator, the denoiser, the apply array, the decision update,
  the band-edge unit, the weight and CIR units and the tracker bins). They are laid out
  at the small build's parameters.
- Gate-level simulation of the routed netlists.
- A DRC or LVS deck beyond the router's own checks, which ASAP7 lacks here.
