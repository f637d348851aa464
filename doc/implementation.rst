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
our machines, so we lay it out unit by unit. A unit of up to about 40,000 cells is
laid out whole, and a larger one through its sub-units, with them as blocks (see
Sub-units as blocks) or at reduced parameters. Several larger units were also laid out
whole, because one run of the flow still took them in a few minutes, up to
``agc_chan_est`` with 134,055 cells after layout synthesis. ``make pnr`` lays out
every entry of ``PNR_UNITS`` in ``syn/pnr.mk`` in turn and prints the figures of
every unit folder. The list holds the units of the small build, smallest first, then the FFT
stages at the engines' parameters, the units at the large build's parameters and last
the units with blocks. ``make pnr-unit`` lays out one unit, ``make pnr-check`` repeats
the equivalence check and the figures of a finished layout, and ``make pnr-report``
prints the figures again.

.. code-block:: sh

   make pnr
   make pnr-unit UNIT=agc_fifo PARAMS='DATA_W=384 DEPTH_LOG2=8'
   make pnr-check UNIT=agc_cfo_sco_est
   make pnr-report

For each unit the target runs four steps:

- Synthesis with ``tools/synth.tcl`` as in ``make synth-unit``, but with the RAM
  wrappers built and the macros' Liberty files read, into ``build/pnr/<unit>/syn/``.
- The flow scripts with ``syn/config.mk``, the unit as ``DESIGN_NAME`` and that
  netlist as ``SYNTH_NETLIST_FILES``, on three cores (``PNR_CORES``) and under a
  memory limit of 8 GB (``PNR_MEM_KB``). The flow's folders go to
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
  as an entry of ``PNR_UNITS`` (``agc_fft_sdf:STRIDE_LOG2=4,IN_DW=17,OUT_DW=18``). The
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
- A block that has blocks of its own (``agc_cir_fft`` in ``agc_fw_cir``) is routed up
  to M7, and its supply pins are its M7 stripes. The unit around it adds M8 stripes,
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

An earlier layout of ``agc_frame_seq``, run by hand before ``make pnr`` existed, missed
hold at its input ports. It is replaced by its row under Layout per unit.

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
The unit was not laid out.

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
alignment and the table snapshot, and were not run again. The small top was run again
on tree 51bbc4c, with all of them, in 9 minutes: 3,320,393 cells, 550,223 flops,
491,681 um^2, +51 ps in the timer and +124 ps in the layout estimate. Its worst path
runs from the estimator's slot tag register into the accumulator's ``a_neg``, as
before. The small row of the table is the earlier run on tree 47c6daa. ``make synth BUILD=large`` on tree e6f867d gave the back end alone 4,632,499 cells, 693,784 flops and 685,081 um^2, with +142 ps in the timer and -5 ps in the layout estimate, and the run of the rest of the top then stopped out of memory under the 14 GB limit, so the large top has no figure on this tree. The units that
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
     - 2,874,075
     - 479,912
     - 425,581
     - 19
     - 259
     - 9.7 GB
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

The small top meets the timer with 19 ps, on the channel estimator's capture
accumulator (``slot_tag_reg[0]`` to ``u_acc.a_neg[5]``), as in the earlier runs. That
path runs through two carry chains of full-adder cells. On the release RTL the same
path kept 65 ps (2,869,900 cells, 425,289 um^2, 224 ps in the estimate). The channel
estimator has not changed since, so the loss of 46 ps comes from synthesis, which maps
the same logic differently when the rest of the top changes. The ten worst paths of
the timer all end in the accumulator's ``a_neg`` and ``a_xb`` registers, with 19 ps to
180 ps, and none of them runs through a resampler. The estimate meets the clock with
259 ps, and its latest path runs from ``u_stats.pre_ratio_reg`` to
``u_stats.head_scaled``, also in the channel estimator.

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
``agc_derot_resamp`` meets setup with 1114 ps after layout (Layout per unit). The
small top of 47c6daa has no resampler path among its ten worst. The large top has not
been synthesized again since, so its rows are those of the release RTL.

A flat run of the small top had run out of memory after 7.5 minutes at 14.4 GB.

Layout per unit
~~~~~~~~~~~~~~~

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
     - tree
   * - ``agc_fw_delay``
     - 16
     - 34
     - 0
     - 4
     - 64
     - 3064
     - 13
     - 3127
     - 15
     - 0
     - pass
     - yes
     - e6c8be8
   * - ``agc_denoise_index``
     - 82
     - 120
     - 0
     - 11
     - 57
     - 874
     - 134
     - 1366
     - 87
     - 0
     - pass
     - yes
     - aeba0c7
   * - ``agc_denoise_gain``
     - 146
     - 169
     - 0
     - 15
     - 47
     - 1020
     - 130
     - 1432
     - 85
     - 0
     - pass
     - yes
     - aeba0c7
   * - ``agc_chan_est_recip``
     - 523
     - 556
     - 0
     - 50
     - 44
     - 289
     - 146
     - 1081
     - 92
     - 0
     - pass
     - yes
     - aeba0c7
   * - ``agc_fft_lanes``
     - 1,127
     - 1,659
     - 0
     - 196
     - 51
     - 2192
     - 32
     - 2706
     - 24
     - 0
     - pass
     - yes
     - bf94c6d
   * - ``agc_fft_round``
     - 1,513
     - 2,172
     - 0
     - 232
     - 52
     - 2464
     - 41
     - 2830
     - 28
     - 0
     - pass
     - yes
     - bf94c6d
   * - ``agc_fft_w8``
     - 1,664
     - 2,231
     - 0
     - 306
     - 47
     - 2275
     - 10
     - 2734
     - 14
     - 0
     - pass
     - yes
     - bf94c6d
   * - ``agc_eq_golay``
     - 2,048
     - 2,199
     - 0
     - 233
     - 43
     - 325
     - 160
     - 1094
     - 97
     - 0
     - pass
     - yes
     - aeba0c7
   * - ``agc_fw_beta_inv``
     - 2,094
     - 2,233
     - 0
     - 288
     - 42
     - 2326
     - 41
     - 2944
     - 25
     - 0
     - pass
     - yes
     - aeba0c7
   * - ``agc_eq_cordic``
     - 2,780
     - 2,939
     - 0
     - 416
     - 42
     - 1999
     - 44
     - 2825
     - 28
     - 0
     - pass
     - yes
     - aeba0c7
   * - ``agc_eq_cordic`` ``VECTORING=0``
     - 2,808
     - 2,979
     - 0
     - 441
     - 42
     - 2161
     - 38
     - 2830
     - 25
     - 0
     - pass
     - yes
     - aeba0c7
   * - ``agc_fft_sdf``
     - 2,939
     - 3,978
     - 6
     - 1,091
     - 43
     - 2087
     - 35
     - 2644
     - 3
     - 0
     - pass
     - yes
     - bf94c6d
   * - ``agc_fifo`` ``DATA_W=384 DEPTH_LOG2=8``
     - 3,282
     - 6,560
     - 24
     - 6,340
     - 42
     - 2449
     - 44
     - 2829
     - 12
     - 0
     - pass
     - yes
     - e6c8be8
   * - ``agc_fw_buffer``
     - 3,350
     - 7,007
     - 24
     - 6,317
     - 42
     - 2843
     - 35
     - 2947
     - 7
     - 0
     - pass
     - yes
     - e6c8be8
   * - ``agc_eq_noise``
     - 3,380
     - 3,589
     - 0
     - 479
     - 42
     - 1950
     - 33
     - 2594
     - 25
     - 0
     - pass
     - yes
     - aeba0c7
   * - ``agc_fw_track_start`` ``NUM_CHAINS=4``
     - 4,475
     - 4,733
     - 0
     - 518
     - 42
     - 1121
     - 14
     - 2196
     - 15
     - 0
     - pass
     - yes
     - c5c7387
   * - ``agc_cordic``
     - 6,034
     - 6,536
     - 0
     - 1,031
     - 42
     - 1355
     - 30
     - 2293
     - 19
     - 0
     - pass
     - yes
     - bf94c6d
   * - ``agc_eq_packer``
     - 6,145
     - 7,699
     - 0
     - 1,006
     - 46
     - 2612
     - 29
     - 2896
     - 20
     - 0
     - pass
     - yes
     - 60ab33e
   * - ``agc_eq_llr_lane``
     - 7,794
     - 8,156
     - 0
     - 1,090
     - 41
     - 1134
     - 61
     - 2186
     - 33
     - 0
     - pass
     - yes
     - aeba0c7
   * - ``agc_frame_seq``
     - 8,724
     - 11,714
     - 0
     - 1,416
     - 18
     - 981
     - 30
     - 1406
     - 20
     - 0
     - pass
     - yes
     - 572e90e
   * - ``agc_fw_buffer`` ``NUM_CHAINS=4 BUF_BLOCKS=8``
     - 8,191
     - 20,766
     - 96
     - 24,478
     - 42
     - 2543
     - 24
     - 2835
     - 6
     - 0
     - pass
     - yes
     - a2a66c0
   * - ``agc_eq_record``
     - 8,477
     - 9,695
     - 0
     - 1,321
     - 44
     - 1184
     - 26
     - 2216
     - 15
     - 0
     - pass
     - yes
     - 60ab33e
   * - ``agc_input_cond``
     - 9,650
     - 10,309
     - 0
     - 1,401
     - 42
     - 1470
     - 27
     - 2336
     - 18
     - 0
     - pass
     - yes
     - bf94c6d
   * - ``agc_denoise_cir``
     - 10,460
     - 11,389
     - 0
     - 1,550
     - 42
     - 1726
     - 42
     - 2488
     - 27
     - 0
     - pass
     - yes
     - bf94c6d
   * - ``agc_resamp_buffer``
     - 11,833
     - 13,703
     - 5
     - 2,214
     - 43
     - 982
     - 31
     - 1676
     - 24
     - 0
     - pass
     - yes
     - e212ea8
   * - ``agc_nco``
     - 11,154
     - 11,713
     - 0
     - 1,223
     - 42
     - 1949
     - 37
     - 2568
     - 28
     - 0
     - pass
     - yes
     - bf94c6d
   * - ``agc_eq_record`` ``NUM_STREAMS=4``
     - 11,884
     - 13,403
     - 0
     - 1,825
     - 43
     - 1219
     - 30
     - 2230
     - 19
     - 0
     - pass
     - yes
     - c5c7387
   * - ``agc_eq_output``
     - 11,993
     - 27,945
     - 112
     - 28,987
     - 42
     - 1464
     - 14
     - 1659
     - 14
     - 0
     - pass
     - yes
     - e6c8be8
   * - ``agc_eq_packer`` ``NUM_STREAMS=4``
     - 12,680
     - 15,938
     - 0
     - 2,029
     - 46
     - 2592
     - 45
     - 2889
     - 28
     - 0
     - pass
     - yes
     - c5c7387
   * - ``agc_eq_gi_track``
     - 12,719
     - 13,479
     - 0
     - 1,841
     - 42
     - 1119
     - 29
     - 2182
     - 19
     - 0
     - pass
     - yes
     - bf94c6d
   * - ``agc_golay_stage``
     - 12,950
     - 14,232
     - 0
     - 1,996
     - 43
     - 1936
     - 28
     - 2573
     - 20
     - 0
     - pass
     - yes
     - 60ab33e
   * - ``agc_resamp_prefilter``
     - 13,877
     - 15,470
     - 0
     - 2,142
     - 42
     - 1554
     - 39
     - 2394
     - 26
     - 0
     - pass
     - yes
     - bf94c6d
   * - ``agc_fw_control``
     - 26,916
     - 29,438
     - 0
     - 4,161
     - 42
     - 755
     - 33
     - 1299
     - 23
     - 0
     - pass
     - yes
     - 572e90e
   * - ``agc_fft_twiddle``
     - 21,422
     - 23,130
     - 0
     - 3,241
     - 42
     - 2466
     - 11
     - 2835
     - 13
     - 0
     - pass
     - yes
     - 60ab33e
   * - ``agc_fw_track_edge``
     - 23,593
     - 30,070
     - 8
     - 81,334
     - 40
     - 2066
     - 25
     - 2803
     - 19
     - 0
     - pass
     - yes
     - 07ab5c6
   * - ``agc_regs``
     - 29,446
     - 32,680
     - 0
     - 4,548
     - 43
     - 1806
     - 28
     - 2513
     - 24
     - 0
     - pass
     - yes
     - 52a14fc
   * - ``agc_timing_regress``
     - 22,996
     - 24,361
     - 0
     - 3,537
     - 42
     - 909
     - 22
     - 2062
     - 16
     - 0
     - pass
     - yes
     - 60ab33e
   * - ``agc_resamp_farrow``
     - 28,336
     - 30,681
     - 0
     - 4,413
     - 42
     - 1573
     - 11
     - 2402
     - 13
     - 0
     - pass
     - yes
     - e212ea8
   * - ``agc_chan_est_acc``
     - 31,741
     - 42,195
     - 34
     - 8,857
     - 44
     - 498
     - 1
     - 1886
     - 10
     - 0
     - pass
     - yes
     - 9bfae5a
   * - ``agc_cfo_sco_est``
     - 35,822
     - 39,196
     - 0
     - 5,491
     - 42
     - 1076
     - 10
     - 2145
     - 11
     - 0
     - pass
     - yes
     - 572e90e
   * - ``agc_fw_delay_rot``
     - 41,302
     - 44,670
     - 0
     - 5,906
     - 42
     - 1120
     - 40
     - 2194
     - 28
     - 0
     - pass
     - yes
     - 60ab33e
   * - ``agc_timing_regress`` ``NUM_CHAINS=4``
     - 45,474
     - 48,342
     - 0
     - 7,054
     - 42
     - 843
     - 26
     - 2032
     - 20
     - 0
     - pass
     - yes
     - a2a66c0
   * - ``agc_golay_corr`` ``MAX_LOG2=6``
     - 46,328
     - 49,236
     - 0
     - 7,042
     - 42
     - 2807
     - 27
     - 3023
     - 18
     - 0
     - pass
     - yes
     - 60ab33e
   * - ``agc_detector``
     - 46,973
     - 49,564
     - 0
     - 7,013
     - 42
     - 1367
     - 31
     - 2310
     - 24
     - 0
     - pass
     - yes
     - 573f257
   * - ``agc_chan_est_stats``
     - 76,139
     - 81,948
     - 0
     - 11,312
     - 42
     - 943
     - 14
     - 2102
     - 16
     - 0
     - pass
     - yes
     - 9bfae5a
   * - ``agc_fw_weight_cell``
     - 74,807
     - 80,144
     - 0
     - 11,649
     - 42
     - 1181
     - 37
     - 2842
     - 15
     - 0
     - pass
     - yes
     - 0feb290
   * - ``agc_denoise``
     - 74,824
     - 87,672
     - 60
     - 17,510
     - 42
     - 1304
     - 6
     - 2267
     - 4
     - 0
     - pass
     - yes
     - e6c8be8
   * - ``agc_derot_resamp``
     - 80,080
     - 85,616
     - 5
     - 12,120
     - 42
     - 1114
     - 30
     - 2160
     - 20
     - 0
     - pass
     - yes
     - e212ea8
   * - ``agc_cir_fft`` ``IN_W=16 OUT_W=18``
     - 80,926
     - 86,893
     - 0
     - 12,650
     - 42
     - 2096
     - 19
     - 2742
     - 13
     - 0
     - pass
     - yes
     - e6c8be8
   * - ``agc_golay_corr`` ``MAX_LOG2=8``
     - 85,161
     - 93,336
     - 27
     - 15,974
     - 42
     - 2875
     - 22
     - 3027
     - 14
     - 0
     - pass
     - yes
     - 60ab33e
   * - ``agc_fw_apply``
     - 87,784
     - 95,451
     - 0
     - 13,648
     - 42
     - 1100
     - 11
     - 1750
     - 12
     - 0
     - pass
     - yes
     - e6c8be8
   * - ``agc_chan_est``
     - 134,055
     - 155,688
     - 34
     - 24,738
     - 43
     - 1574
     - 10
     - 1740
     - 10
     - 0
     - pass
     - yes
     - 9bfae5a

   * - ``agc_fw_track_start``
     - 1,457
     - 1,595
     - 0
     - 174
     - 43
     - 849
     - 12
     - 2058
     - 14
     - 0
     - pass
     - yes
     - 52a14fc
   * - ``agc_regs_fold``
     - 8,466
     - 9,722
     - 0
     - 1,228
     - 44
     - 1312
     - 64
     - 1565
     - 37
     - 0
     - pass
     - yes
     - 52a14fc
   * - ``agc_fw_track_factor``
     - 51,485
     - 55,129
     - 0
     - 7,649
     - 42
     - 2258
     - 40
     - 2780
     - 20
     - 0
     - pass
     - yes
     - 0feb290

Cells after synthesis are those of layout synthesis, with the RAM wrappers built.
Cells are standard cells after layout, without fill, tap and decap cells, so they
include the buffers of repair and of the clock tree. The area is that of these cells
and the macros, and utilization is that area over the core. Slacks are in ps, at the
slow corner (WC) and the fast corner (BC), after extraction of the routed design. DRC
counts the router's violations at the end of the route. Every net of every row is
routed.

Rows on 9bfae5a (``agc_chan_est_acc``, ``agc_chan_est_stats`` and ``agc_chan_est``)
come from the RTL in which the accumulator keeps the sum bits below each tap's LSB,
the noise sums are formed from those bits and the main tap of each chain is taken at
lag 0 or at the chain's own lag. Each was laid out with ``make pnr-unit UNIT=<unit>``
on three cores, one run at a time, and ``agc_chan_est`` whole with the hold margin of
10 ps that ``syn/pnr.mk`` gives it. The three runs took 2, 4.5 and 5 minutes from
synthesis to the end of the check and peaked at 0.9, 1.9 and 3.0 GB resident.

Rows on 572e90e (``agc_frame_seq``, ``agc_fw_control`` and ``agc_cfo_sco_est``) come
from the RTL with the descriptor queue of eight places, the estimator's clear that
drops CORDIC results in flight and the frame sequencer's ``cycle_dropped`` input. Each
was laid out with ``make pnr-unit UNIT=<unit>`` on three cores, one run at a time, and
``agc_cfo_sco_est`` with ``PNR_MEM_KB=12000000``. The frame sequencer and the estimator
are blocks of ``agc_front_end``, so they are routed up to M6, and these rows are also
their rows as blocks. Each run took one to three minutes from synthesis to the end of
the check and peaked at 1.0 GB resident or less, and every check passed with the
reference's x held to its value.

Rows on 52a14fc and d538e43 come from the release's RTL, laid out with ``make
pnr-unit`` on two cores, two units at a time: ``agc_regs`` and the new
``agc_fw_track_start`` and ``agc_regs_fold``. Those trees differ from each other only
outside ``rtl/`` and ``syn/``.

The row on 573f257 is ``agc_detector`` with the preemption candidate taken among
``n - 2`` to ``n + 1`` in every state (``units/detector.rst``), laid out again with
``make pnr-unit UNIT=agc_detector PNR_CORES=3``. The detector is a block of
``agc_front_end``, so the run is routed up to M6, and the same run gives its row among
the front end's blocks (Sub-units as blocks). It took 4 minutes 10 seconds from
synthesis to the end of the check and peaked at 1.1 GB resident. Against the block
layout of the RTL before the change (1f7042c), synthesis gave 55 cells fewer and
layout 308 fewer, and setup at WC gained 15 ps. The row it replaces here (b1a24bb) was
routed up to M7. No ECO or metal change was made on any of these layouts.

Rows on e212ea8 (``agc_derot_resamp``, ``agc_resamp_buffer`` and
``agc_resamp_farrow``) were laid out again with ``make pnr-unit`` on two cores, one unit
at a time, after the Farrow tap select moved into the buffer. The whole resampler
gained 174 ps of setup slack at WC over d538e43 and the Farrow alone 232 ps over
60ab33e, while the buffer alone lost 226 ps. The worst WC path of the resampler now
runs from the ``load_at`` port to a lane's tap select, and that of the buffer alone from
``s_valid`` to a tap select. The RTL of every other row is unchanged in this release.

Every other row comes from ``make pnr`` on the tree named in the last column, on three cores
of a shared machine, and each unit was laid out at its default parameters, which are
those of the small build, unless parameters are given. The trees differ only in the
layout scripts and in the RAM wrappers, which these units do not use unless they have
macros. Runs made before the tree was recorded are marked 2c56775, the tree whose
layout scripts they used. Most units took one to five minutes from synthesis to the
end of the check, and the largest up to about ten. On the trees from e6c8be8 on, the
checks of ``agc_denoise`` and ``agc_fw_delay_rot`` took 13 and 16 minutes.

Rows on e6c8be8 and the trees after it (b8fa091, 60ab33e and bf94c6d) were laid out
one unit at a time with ``make pnr-unit``, the step that ``make pnr`` runs for each
entry, with the port delays counted from a register of the unit (see Constraints). These
trees differ from e6c8be8 only in the hold margin of ``agc_chan_est``, in the
memory budget of the equivalence check and in this note. The run of ``agc_detector`` marked
"changed" started while the budget was being made a variable, at its old value.
The row of ``agc_cir_fft`` ``IN_W=16 OUT_W=18`` is the flat layout of the CIR engine.
``make pnr-unit`` now lays the engine out with its stages as blocks, so that row
cannot be made again while ``PNR_BLOCKS_agc_cir_fft`` names them.
Rows on aeba0c7 were laid out with ``make pnr-unit`` on two cores, two units at a
time. They replace the last rows that had been laid out with the port delays on the
ideal clock edge (trees 300a646, c99efb3 and 2c56775). ``agc_denoise_index``,
``agc_denoise_gain``, ``agc_chan_est_recip`` and ``agc_eq_golay`` have no registers,
so they keep the ideal edge, and their figures came out as before. The other five
lost their padding at the inputs and are in the list below.

Rows on 0feb290 and 07ab5c6 (``agc_fw_track_factor``, ``agc_fw_weight_cell`` and
``agc_fw_track_edge``) were laid out in the same way. These trees differ from aeba0c7
only in the block settings under ``syn/`` and in the equivalence script, which can
name black boxes. The factor and the weight cell were laid out with routing up to M6,
as blocks of ``agc_fw_track_edge``. On aeba0c7 with routing up to M7 they had closed
with 55,107 and 80,354 cells and slacks within 18 ps of these.

``agc_fw_track_edge`` has 192,813 cells in ``make synth-unit UNIT=agc_fw_track_edge``
on 07ab5c6. Its parameters come from the build. They choose between the 2x2 and the
4x4 weight cell and set the number of H banks, and both builds keep two weight cells
and the factor, so neither set takes the unit below 40,000 cells. It was laid out with
the factor and its two weight cells as blocks (see Sub-units as blocks). Its row
counts its own logic, 23,593 cells after synthesis: the H memory and its write
control, the block settings, the products and rounding of the block's channel, the
noise of the pass and the output lines. The eight macros are the three blocks and the
five register files of the H memory. The blocks' outlines, which include the free core
of their own layouts, make up most of the area. The supply check found no part of
either supply cut off from the grid, and the equivalence check compared the eight
macros at their pins.

The drift noise of the band-edge weights (``units/fft_weights.rst``, Band-edge weights)
came after that layout, which was not run again. It added four or eight
``agc_fw_track_drift`` inside the factor, the level and scale memories and the column
scaling. ``make synth-unit UNIT=agc_fw_track_edge`` gives 248,164 cells, 32,401
registers and 36,179 um^2 on tree ca278b1 against 192,813, 26,679 and 28,410 um^2 on
8e3108c, the tree before it, and with ``PARAMS='NUM_CHAINS=4 NUM_STREAMS=4
CIR_ROUNDS=2'`` 1,434,040 cells, 183,940 registers and 208,412 um^2 against 1,314,803,
173,098 and 191,386 um^2, RAM macros not counted. Both meet the timer (296 ps and
190 ps) and the layout estimate (401 ps and 47 ps). The factor alone grew from 51,485
to 75,668 cells (2 chains) and from 101,376 to 148,044 (4 chains). The unit's rows
below keep the laid-out tree's figures.

Five units were also laid out at the parameters of the large build, where these differ
from the small build's: ``agc_fw_track_start`` with ``NUM_CHAINS=4``,
``agc_eq_packer`` and ``agc_eq_record`` with ``NUM_STREAMS=4``, ``agc_fw_buffer`` with
``NUM_CHAINS=4 BUF_BLOCKS=8`` and ``agc_timing_regress`` with ``NUM_CHAINS=4``. The
last has 45,474 cells after synthesis, a little past the usual limit, and took about
five minutes. These rows are on c5c7387 and a2a66c0, which differ from 0feb290 only in
the block settings under ``syn/`` and in this note. The other units whose parameters
differ in the large build were not laid out at them.

With the port delays on the ideal edge, hold padding made up much of the cell count
of units with many input bits or RAM macros. We reran first the units that had grown
most in layout, then the others in turn. Their cells after layout, with the port
delays on the ideal edge and on the tree, were:

.. list-table::
   :header-rows: 1

   * - unit and parameters
     - cells after synthesis
     - cells, ideal edge
     - cells, on the tree
   * - ``agc_fft_lanes``
     - 1,127
     - 2,208
     - 1,659
   * - ``agc_fft_round``
     - 1,513
     - 2,519
     - 2,172
   * - ``agc_fft_w8``
     - 1,664
     - 3,135
     - 2,231
   * - ``agc_fw_beta_inv``
     - 2,094
     - 2,284
     - 2,233
   * - ``agc_eq_cordic``
     - 2,780
     - 3,030
     - 2,939
   * - ``agc_eq_cordic`` ``VECTORING=0``
     - 2,808
     - 3,111
     - 2,979
   * - ``agc_fft_sdf``
     - 2,939
     - 5,606
     - 3,978
   * - ``agc_fifo`` ``DATA_W=384 DEPTH_LOG2=8``
     - 3,282
     - 12,747
     - 6,560
   * - ``agc_fw_buffer``
     - 3,350
     - 11,480
     - 7,007
   * - ``agc_eq_noise``
     - 3,380
     - 3,658
     - 3,589
   * - ``agc_cordic``
     - 6,034
     - 6,645
     - 6,536
   * - ``agc_eq_packer``
     - 6,145
     - 9,793
     - 7,699
   * - ``agc_eq_llr_lane``
     - 7,794
     - 8,253
     - 8,156
   * - ``agc_frame_seq``
     - 8,083
     - 17,307
     - 11,115
   * - ``agc_eq_record``
     - 8,477
     - 12,068
     - 9,695
   * - ``agc_input_cond``
     - 9,650
     - 11,028
     - 10,309
   * - ``agc_denoise_cir``
     - 10,460
     - 11,476
     - 11,389
   * - ``agc_resamp_buffer``
     - 11,136
     - 17,496
     - 12,850
   * - ``agc_nco``
     - 11,154
     - 11,937
     - 11,713
   * - ``agc_eq_output``
     - 11,993
     - 58,586
     - 27,945
   * - ``agc_eq_gi_track``
     - 12,719
     - 14,111
     - 13,479
   * - ``agc_golay_stage``
     - 12,950
     - 16,709
     - 14,232
   * - ``agc_resamp_prefilter``
     - 13,877
     - 16,761
     - 15,470
   * - ``agc_fw_control``
     - 19,774
     - 27,369
     - 22,104
   * - ``agc_fft_twiddle``
     - 21,422
     - 25,163
     - 23,130
   * - ``agc_regs``
     - 22,491
     - 27,958
     - 24,540
   * - ``agc_timing_regress``
     - 22,996
     - 26,490
     - 24,361
   * - ``agc_resamp_farrow``
     - 28,497
     - 32,995
     - 30,940
   * - ``agc_chan_est_acc``
     - 29,490
     - 87,640
     - 40,718
   * - ``agc_fw_delay_rot``
     - 41,302
     - 46,075
     - 44,670
   * - ``agc_golay_corr`` ``MAX_LOG2=6``
     - 46,328
     - 51,460
     - 49,236
   * - ``agc_detector``
     - 46,441
     - 54,419
     - 49,527
   * - ``agc_chan_est_stats``
     - 56,338
     - 67,447
     - 61,385
   * - ``agc_fw_weight_cell``
     - 74,807
     - 82,335
     - 80,354
   * - ``agc_denoise``
     - 74,824
     - 110,645
     - 87,672
   * - ``agc_derot_resamp``
     - 80,437
     - 90,756
     - 85,708
   * - ``agc_cir_fft`` ``IN_W=16 OUT_W=18``
     - 80,926
     - 90,171
     - 86,893
   * - ``agc_golay_corr`` ``MAX_LOG2=8``
     - 85,161
     - 96,838
     - 93,336
   * - ``agc_fw_apply``
     - 87,784
     - 129,184
     - 95,451
   * - ``agc_chan_est``
     - 110,809
     - 172,518
     - 131,420

``agc_fifo`` with ``DATA_W=384 DEPTH_LOG2=8`` was first laid out with its 256 words in
two banks of ``fakeregfile_128x64``. The router left 1,817 violations with the 2 um
halo, and 1,144 with the 10 um halo and the hold hook, all at the macros' M4 pins and
supply rails, and extraction then refused the layout. Its setup and hold were met
(2567 ps and 65 ps at WC, 2887 ps and 33 ps at BC, from placement parasitics), and the
routed netlist was proved equal to the RTL. The row above is the run with four banks
of ``fakeregfile_64x64``.

Four units miss the timer of synthesis alone and meet setup after layout, where
repair sizes and buffers their paths: ``agc_fw_apply`` (-217 ps in the timer, 1100 ps
at WC after layout), ``agc_eq_record`` (-195 ps and 1254 ps on cd838e2, -109 ps and 1184 ps on 60ab33e), ``agc_eq_llr_lane``
(-190 ps, 1134 ps) and ``agc_timing_regress`` with ``NUM_CHAINS=4`` (-88 ps, 843 ps).
The timer of synthesis uses wire loads from the area and no buffering of wide nets,
which the layout estimate of synthesis already met (8, 80, 9 and 1 ps).

``agc_chan_est_acc`` misses the timer alone by 272 ps in layout synthesis, from the
``slot_tag`` input with its 30 % budget into ``a_neg``. Inside ``agc_chan_est`` that
input comes from a register, and the whole small top meets the timer on this path.
Layout repair meets setup (498 ps at WC). With the port delays on the ideal edge, the
first layout stopped in CTS, because hold repair reached the 60 % cap with -143 ps
left on the ``a_xc`` registers, which capture ``slot_xc`` straight from the inputs. A
second run with the cap at 100 % closed with 44,326 hold buffers. With the port
delays on the tree it closed under the default cap.

The routed netlist of ``agc_cir_fft`` with ``IN_W=16 OUT_W=18`` was first not
proved. On 70740f3 the checker stopped after about ten minutes with its budget spent
(exit 2). On e6c8be8, in ``make pnr``, it stopped after 20 minutes because the
checker of the proof ran out of memory under the budget of 7 GB (exit 2). Both runs
held the reference's x, and its findings name no x. The check was then repeated on
the same layout on b8fa091, with a budget of 14 GB and the process limit of the
check raised to 16 GB, and it passed in about two minutes:

.. code-block:: sh

   make pnr-check UNIT=agc_cir_fft PARAMS='IN_W=16 OUT_W=18' EQ_RSS_GB=14 PNR_MEM_KB=16000000

Its row is that of the layout on e6c8be8, with this check.

FFT stages at the engines' widths
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The three FFT engines build their stages from the same modules, each instance with
its own widths, halving, rotation and conjugation. No instance uses the defaults at
which the modules are laid out above, and no two instances share a parameter set. We
read the sets from the elaborated engines, with the parameters that the design gives
the engines: ``agc_fft512`` with ``IN_W=12 OUT_W=18 SCALE_LOG2=2`` (as in
``agc_fft_weights``), ``agc_ifft512`` with ``IN_W=18 OUT_W=16`` (as in
``agc_eq_demap``) and ``agc_cir_fft`` with ``IN_W=16 OUT_W=18`` (as in
``agc_fw_cir``). These are the same in both builds. Each set was laid out with
``make pnr-unit`` on two cores, two units at a time, and the parameters that differ
from the module's defaults are given with the module. The CIR engine replaces
stages 1 to 3 with its own pruned input logic, so it has no instance of them. The
twiddle ROM is laid out inside its twiddle stage.

.. list-table::
   :header-rows: 1

   * - engine
     - instance
     - module and parameters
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
     - tree
   * - ``agc_fft512``
     - ``u_stage1``
     - ``agc_fft_sdf`` ``ROT_BIT=7``
     - 3,423
     - 4,519
     - 6
     - 1,152
     - 43
     - 1968
     - 27
     - 2586
     - 3
     - 0
     - pass
     - yes
     - 0e75512
   * - ``agc_fft512``
     - ``u_stage2``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=4 IN_DW=17 OUT_DW=18``
     - 3,024
     - 4,240
     - 7
     - 1,212
     - 43
     - 2066
     - 31
     - 2632
     - 4
     - 0
     - pass
     - yes
     - 0e75512
   * - ``agc_fft512``
     - ``u_rot2``
     - ``agc_fft_w8`` ``DW=18 A_BIT=6``
     - 5,084
     - 5,844
     - 0
     - 772
     - 44
     - 2017
     - 36
     - 2612
     - 24
     - 0
     - pass
     - yes
     - 81f5108
   * - ``agc_fft512``
     - ``u_stage3``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=3 IN_DW=18 OUT_DW=19``
     - 7,056
     - 7,810
     - 0
     - 1,193
     - 43
     - 2019
     - 26
     - 2612
     - 18
     - 0
     - pass
     - yes
     - 0e75512
   * - ``agc_fft512``
     - ``u_twiddle3``
     - ``agc_fft_twiddle`` ``DW=19``
     - 24,565
     - 26,713
     - 0
     - 3,754
     - 42
     - 2315
     - 16
     - 2790
     - 15
     - 0
     - pass
     - yes
     - 0feb290
   * - ``agc_fft512``
     - ``u_stage4``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=2 IN_DW=19 OUT_DW=20 ROT_BIT=4``
     - 5,521
     - 6,271
     - 0
     - 881
     - 43
     - 1834
     - 29
     - 2522
     - 19
     - 0
     - pass
     - yes
     - 0e75512
   * - ``agc_fft512``
     - ``u_stage5``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=1 IN_DW=20 OUT_DW=21``
     - 3,814
     - 4,544
     - 0
     - 623
     - 45
     - 1903
     - 25
     - 2546
     - 20
     - 0
     - pass
     - yes
     - 0feb290
   * - ``agc_fft512``
     - ``u_rot5``
     - ``agc_fft_w8`` ``DW=21 A_BIT=3``
     - 6,176
     - 7,126
     - 0
     - 923
     - 44
     - 1839
     - 36
     - 2524
     - 24
     - 0
     - pass
     - yes
     - 81f5108
   * - ``agc_fft512``
     - ``u_stage6``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=0 IN_DW=21 OUT_DW=22``
     - 3,202
     - 3,963
     - 0
     - 528
     - 45
     - 1822
     - 25
     - 2525
     - 20
     - 0
     - pass
     - yes
     - 0feb290
   * - ``agc_fft512``
     - ``u_twiddle6``
     - ``agc_fft_twiddle`` ``DW=22 FINE=1``
     - 22,711
     - 24,786
     - 0
     - 3,543
     - 42
     - 2162
     - 8
     - 2712
     - 11
     - 0
     - pass
     - yes
     - 0feb290
   * - ``agc_fft512``
     - ``u_stage7``
     - ``agc_fft_lanes`` ``IN_DW=22 OUT_DW=23 ROT_BIT=1``
     - 1,534
     - 2,265
     - 0
     - 268
     - 51
     - 1883
     - 33
     - 2555
     - 26
     - 0
     - pass
     - yes
     - 0feb290
   * - ``agc_fft512``
     - ``u_stage8``
     - ``agc_fft_lanes`` ``SPAN_LOG2=1 IN_DW=23 OUT_DW=23 HALVE=1``
     - 1,830
     - 2,591
     - 0
     - 306
     - 49
     - 1886
     - 33
     - 2545
     - 25
     - 0
     - pass
     - yes
     - 0feb290
   * - ``agc_fft512``
     - ``u_rot8``
     - ``agc_fft_w8`` ``DW=23``
     - 2,438
     - 3,259
     - 0
     - 443
     - 47
     - 1935
     - 8
     - 2568
     - 11
     - 0
     - pass
     - yes
     - 81f5108
   * - ``agc_fft512``
     - ``u_stage9``
     - ``agc_fft_lanes`` ``SPAN_LOG2=0 IN_DW=23 OUT_DW=23 HALVE=1``
     - 1,831
     - 2,589
     - 0
     - 306
     - 49
     - 1887
     - 32
     - 2546
     - 24
     - 0
     - pass
     - yes
     - 0feb290
   * - ``agc_fft512``
     - ``u_round``
     - ``agc_fft_round`` ``IN_DW=23``
     - 1,481
     - 2,138
     - 0
     - 230
     - 52
     - 2434
     - 39
     - 2815
     - 28
     - 0
     - pass
     - yes
     - 0feb290
   * - ``agc_ifft512``
     - ``u_stage1``
     - ``agc_fft_sdf`` ``IN_DW=22 OUT_DW=22 HALVE=1``
     - 4,329
     - 5,981
     - 8
     - 1,520
     - 44
     - 1834
     - 29
     - 2534
     - 8
     - 0
     - pass
     - yes
     - c5c7387
   * - ``agc_ifft512``
     - ``u_stage2``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=4 IN_DW=22 OUT_DW=22 HALVE=1 ROT_BIT=7 CONJ=1``
     - 5,002
     - 6,844
     - 8
     - 1,602
     - 44
     - 1812
     - 33
     - 2510
     - 13
     - 0
     - pass
     - yes
     - c5c7387
   * - ``agc_ifft512``
     - ``u_rot2``
     - ``agc_fft_w8`` ``DW=22 A_BIT=6 CONJ=1``
     - 6,718
     - 7,704
     - 0
     - 1,001
     - 44
     - 1788
     - 35
     - 2496
     - 23
     - 0
     - pass
     - yes
     - c5c7387
   * - ``agc_ifft512``
     - ``u_stage3``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=3 IN_DW=22 OUT_DW=22 HALVE=1``
     - 8,801
     - 9,671
     - 0
     - 1,448
     - 42
     - 1924
     - 37
     - 2563
     - 20
     - 0
     - pass
     - yes
     - 07ab5c6
   * - ``agc_ifft512``
     - ``u_twiddle3``
     - ``agc_fft_twiddle`` ``DW=22 CONJ=1``
     - 27,827
     - 30,358
     - 0
     - 4,272
     - 42
     - 2163
     - 13
     - 2684
     - 12
     - 0
     - pass
     - yes
     - c5c7387
   * - ``agc_ifft512``
     - ``u_stage4``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=2 IN_DW=22 OUT_DW=22 HALVE=1``
     - 5,964
     - 6,776
     - 0
     - 961
     - 43
     - 1909
     - 31
     - 2557
     - 20
     - 0
     - pass
     - yes
     - 07ab5c6
   * - ``agc_ifft512``
     - ``u_stage5``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=1 IN_DW=22 OUT_DW=22 HALVE=1 ROT_BIT=4 CONJ=1``
     - 5,284
     - 6,107
     - 0
     - 798
     - 44
     - 1788
     - 34
     - 2499
     - 21
     - 0
     - pass
     - yes
     - 07ab5c6
   * - ``agc_ifft512``
     - ``u_rot5``
     - ``agc_fft_w8`` ``DW=22 A_BIT=3 CONJ=1``
     - 6,564
     - 7,530
     - 0
     - 982
     - 44
     - 1849
     - 32
     - 2521
     - 21
     - 0
     - pass
     - yes
     - c5c7387
   * - ``agc_ifft512``
     - ``u_stage6``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=0 IN_DW=22 OUT_DW=22 HALVE=1``
     - 3,836
     - 4,611
     - 0
     - 596
     - 45
     - 1853
     - 31
     - 2542
     - 23
     - 0
     - pass
     - yes
     - 07ab5c6
   * - ``agc_ifft512``
     - ``u_twiddle6``
     - ``agc_fft_twiddle`` ``DW=22 FINE=1 CONJ=1``
     - 22,032
     - 24,173
     - 0
     - 3,473
     - 42
     - 2203
     - 9
     - 2950
     - 12
     - 0
     - pass
     - yes
     - c5c7387
   * - ``agc_ifft512``
     - ``u_stage7``
     - ``agc_fft_lanes`` ``IN_DW=22 OUT_DW=22 HALVE=1``
     - 1,754
     - 2,476
     - 0
     - 292
     - 50
     - 1924
     - 38
     - 2568
     - 26
     - 0
     - pass
     - yes
     - 07ab5c6
   * - ``agc_ifft512``
     - ``u_stage8``
     - ``agc_fft_lanes`` ``SPAN_LOG2=1 IN_DW=22 OUT_DW=22 HALVE=1 ROT_BIT=1 CONJ=1``
     - 1,690
     - 2,416
     - 0
     - 285
     - 50
     - 1912
     - 33
     - 2570
     - 26
     - 0
     - pass
     - yes
     - 07ab5c6
   * - ``agc_ifft512``
     - ``u_rot8``
     - ``agc_fft_w8`` ``DW=22 CONJ=1``
     - 2,338
     - 3,114
     - 0
     - 423
     - 47
     - 1944
     - 7
     - 2569
     - 11
     - 0
     - pass
     - yes
     - c5c7387
   * - ``agc_ifft512``
     - ``u_stage9``
     - ``agc_fft_lanes`` ``SPAN_LOG2=0 IN_DW=22 OUT_DW=22 HALVE=1``
     - 1,756
     - 2,477
     - 0
     - 292
     - 50
     - 1934
     - 37
     - 2570
     - 26
     - 0
     - pass
     - yes
     - 07ab5c6
   * - ``agc_ifft512``
     - ``u_round``
     - ``agc_fft_round`` ``IN_DW=22 OUT_W=16``
     - 1,319
     - 1,914
     - 0
     - 206
     - 52
     - 2539
     - 40
     - 2868
     - 28
     - 0
     - pass
     - yes
     - c5c7387
   * - ``agc_cir_fft``
     - ``u_stage4``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=2 IN_DW=23 OUT_DW=24 ROT_BIT=4``
     - 6,623
     - 7,514
     - 0
     - 1,057
     - 43
     - 1616
     - 30
     - 2408
     - 19
     - 0
     - pass
     - yes
     - c5c7387
   * - ``agc_cir_fft``
     - ``u_twiddle3``
     - ``agc_fft_twiddle`` ``DW=23``
     - 28,752
     - 31,367
     - 0
     - 4,410
     - 42
     - 2061
     - 10
     - 2747
     - 10
     - 0
     - pass
     - yes
     - c5c7387
   * - ``agc_cir_fft``
     - ``u_stage5``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=1 IN_DW=24 OUT_DW=25``
     - 4,511
     - 5,395
     - 0
     - 741
     - 44
     - 1692
     - 24
     - 2456
     - 19
     - 0
     - pass
     - yes
     - c5c7387
   * - ``agc_cir_fft``
     - ``u_rot5``
     - ``agc_fft_w8`` ``DW=25 A_BIT=3``
     - 7,789
     - 8,904
     - 0
     - 1,142
     - 44
     - 1660
     - 36
     - 2427
     - 24
     - 0
     - pass
     - yes
     - c5c7387
   * - ``agc_cir_fft``
     - ``u_stage6``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=0 IN_DW=25 OUT_DW=26``
     - 3,887
     - 4,780
     - 0
     - 628
     - 46
     - 1628
     - 25
     - 2415
     - 20
     - 0
     - pass
     - yes
     - c5c7387
   * - ``agc_cir_fft``
     - ``u_twiddle6``
     - ``agc_fft_twiddle`` ``DW=26 FINE=1``
     - 26,384
     - 28,889
     - 0
     - 4,144
     - 43
     - 2050
     - 8
     - 2747
     - 10
     - 0
     - pass
     - yes
     - c5c7387
   * - ``agc_cir_fft``
     - ``u_stage7``
     - ``agc_fft_lanes`` ``IN_DW=26 OUT_DW=26 ROT_BIT=1``
     - 1,759
     - 2,603
     - 0
     - 308
     - 51
     - 1725
     - 32
     - 2472
     - 25
     - 0
     - pass
     - yes
     - c5c7387
   * - ``agc_cir_fft``
     - ``u_stage8``
     - ``agc_fft_lanes`` ``SPAN_LOG2=1 IN_DW=26 OUT_DW=26``
     - 1,759
     - 2,603
     - 0
     - 308
     - 51
     - 1723
     - 30
     - 2473
     - 23
     - 0
     - pass
     - yes
     - c5c7387
   * - ``agc_cir_fft``
     - ``u_rot8``
     - ``agc_fft_w8`` ``DW=26``
     - 2,744
     - 3,666
     - 0
     - 500
     - 47
     - 1764
     - 4
     - 2484
     - 10
     - 0
     - pass
     - yes
     - c5c7387
   * - ``agc_cir_fft``
     - ``u_stage9``
     - ``agc_fft_lanes`` ``SPAN_LOG2=0 IN_DW=26 OUT_DW=26``
     - 1,758
     - 2,602
     - 0
     - 308
     - 51
     - 1695
     - 32
     - 2466
     - 25
     - 0
     - pass
     - yes
     - c5c7387
   * - ``agc_cir_fft``
     - ``u_round``
     - ``agc_fft_round`` ``IN_DW=26``
     - 1,547
     - 2,255
     - 0
     - 236
     - 52
     - 2519
     - 40
     - 2857
     - 29
     - 0
     - pass
     - yes
     - c5c7387

Every set closed, with at least 1616 ps of setup slack at WC (stage 4 of the CIR
engine). The least hold slack is 4 ps at WC, on the last eighth-root rotation of the
CIR engine, and 3 ps at BC, on stage 1 of the forward engine, as in the default
``agc_fft_sdf`` row above. The twiddle stages are the largest, with 22,032 to 28,752
cells after synthesis. Stages 1 and 2 of the forward and inverse engines keep their
delay lines of 32 and 16 beats in register files, which are their macros. The rows
were laid out on five trees (0e75512, 0feb290, 81f5108, 07ab5c6 and c5c7387), which
differ only in the block settings under ``syn/``, in the equivalence script and in
this note. None of these units uses blocks, and they are routed up to M7. The same sets
routed up to M6, as blocks of their engines, are in Units with blocks.

Units with blocks
~~~~~~~~~~~~~~~~~

The forward and inverse engines, the CIR engine, and the CIR and weight units of the
back end were laid out whole with their sub-units as blocks (see Sub-units as blocks).
Each run was made with ``make pnr-unit`` on two cores
(``PNR_CORES=2 SYN_THREADS=2 EQ_RSS_GB=5``), one run at a time, on a machine shared with
other jobs, under a process limit of 6 GB (``PNR_MEM_KB=6000000``) unless said
otherwise. The forward engine is laid out at the parameters that
``agc_fft_weights`` gives it (``SCALE_LOG2=2``). Every other unit here is at its
defaults, which are those of the small build and, for the inverse engine, those of
``agc_eq_demap``.

.. list-table::
   :header-rows: 1

   * - target
     - unit and parameters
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
     - tree
   * - ``pnr-unit``
     - ``agc_fft512`` ``SCALE_LOG2=2``
     - 16
     - 13,762
     - 15
     - 41,254
     - 41
     - 1988
     - 20
     - 2593
     - 12
     - 0
     - pass
     - yes
     - efe10b3
   * - ``pnr-unit``
     - ``agc_ifft512``
     - 16
     - 16,588
     - 15
     - 46,278
     - 41
     - 1681
     - 69
     - 2434
     - 29
     - 0
     - pass
     - yes
     - efe10b3
   * - ``pnr-unit``
     - ``agc_cir_fft``
     - 4,392
     - 19,099
     - 11
     - 35,828
     - 42
     - 2000
     - 28
     - 2606
     - 20
     - 0
     - pass
     - yes
     - 984acac
   * - ``pnr-unit``
     - ``agc_fw_cir``
     - 3,117
     - 23,171
     - 27
     - 354,265
     - 75
     - 1398
     - 86
     - 2263
     - 4
     - 0
     - pass
     - yes
     - 96e93f8
   * - ``pnr-unit``
     - ``agc_fw_weights``
     - 7,485
     - 14,969
     - 8
     - 169,057
     - 60
     - 2474
     - 18
     - 2861
     - 4
     - 0
     - pass
     - yes
     - 844106b

The columns are those of Layout per unit. Cells after synthesis count the unit's own
logic, with its blocks as black boxes. The macros are the blocks and the RAM macros,
and the area includes the outlines of the blocks, most of which is the free core of
their own layouts.

The logic of each 512-point engine outside its stages is the sign extension and guard
shift of its input, which synthesis maps to 16 tie cells. Layout adds the buffers of
the buses between the stages, which are most of the cells, hold buffers (152 in the
forward engine and 526 in the inverse engine, after the clock tree and after global
routing) and the clock tree. The worst setup path of
each engine at WC runs from an input port into its first stage, within the port
budget, and the paths from stage to stage keep more. The CIR engine's own logic is the
tap replay ring and the position count ahead of its first twiddle stage, 4,392 cells
after synthesis, and its worst setup path at WC also starts at an input port. In
every unit the supply check found no part of either supply cut off from the grid, and
the equivalence check compared every block at its pins.

The weight engine's own logic is the frame noise exponent, the valid alignment, the
bias sum and its two reciprocals (``agc_fw_beta_inv``, laid out flat inside it), 7,485
cells after synthesis. Its blocks are the eight weight cells, one per lane, packed at
55 % utilization (``PNR_VARS_agc_fw_weight_cell``), and the unit fills 60 % of its
core. Its worst setup path at WC lies inside a bias reciprocal, and its least hold
slack, 4 ps at BC, is on an input from ``h_data`` into the weight cell of lane 1.

The CIR unit's own logic is the tap buffer, which takes 23 register files, and the
zero padding ahead of its four CIR engines, 3,117 cells after synthesis. The engines are
blocks that hold blocks, so they are routed up to M7, and the unit reaches their supply
pins with M8 stripes and routes its own signals around them (see Sub-units as
blocks). Each engine is 296 um square, because it keeps its stages, each at about 43 %
inside its own core, at the default utilization. The unit therefore fills 75 % of its
core (``PNR_VARS_agc_fw_cir``), a die of 688 um. Its worst setup path at WC runs from an
engine to an output port, and its least hold slack, 4 ps at BC, from the zero padding
into engine 0. The final report's IR drop analysis is skipped for this unit, because
the platform gives M8 no resistance and the analysis stops on it.

``PNR_MEM_KB`` limits address space, not resident memory. Under 6 GB the detailed
router could not reserve its grid for the dies of the CIR unit (941 um at the default
utilization, then 688 um at 75 %) or of the weight engine (622 um at 60 %, then 532 um
with the packed weight cells), although placement, the clock tree and global routing
had finished each time. Under 12 GB the die of 688 um still failed. The weight engine
at 75 % had left too few tracks between a cell and the die edge and stopped in global
routing, and a CIR engine packed at 55 % overflowed global routing on the buses
between its stages (34 % of its die over capacity), so the CIR engine stays at the
default. The rows of both units therefore come from runs with the limit raised, to 12
GB for the weight engine and 20 GB for the CIR unit, with their resident memory
watched and held under 6 GB. ``syn/pnr.mk`` now sets these limits for the two units
(``PNR_MEM_KB_agc_fw_weights`` and ``PNR_MEM_KB_agc_fw_cir``). The whole run, route
included, then peaked at 1.2 GB resident for the weight engine and 1.3 GB for the CIR
unit. The failed runs were on efe10b3, cb6b767, 984acac, 844106b and 1f7042c, the last
of them a run of the CIR unit that stopped in the IR drop analysis.

The blocks of the three engines are the stage sets of FFT stages at the engines'
widths, laid out again with routing up to M6. All 41 closed and were proved equal,
with at least 1529 ps of setup slack at WC (stage 6 of the CIR engine), and at least
4.8 ps of hold slack at WC and 2.8 ps at BC (the last eighth-root rotation of the CIR
engine, and stage 1 of the forward engine). Against its row routed up to M7, no
block differs by more than 128 ps in setup slack (the first twiddle stage of the
forward engine, which lost it), 9 ps in hold slack, 266 cells or 23 um^2. The table
also holds the weight cell as a block of the weight engine, and six of the eight
sub-units of the front end, laid out as its blocks and routed up to M6. The other two,
``agc_cfo_sco_est`` and ``agc_frame_seq``, have their rows under Layout per unit. The
front end itself has not been laid out whole. The runs of both ``agc_golay_corr`` sets
and ``agc_derot_resamp`` had the process limit at 12 GB, with resident memory watched
as above, and peaked at 1.5 GB resident. The run of ``agc_detector`` on 573f257 had the
default limit of 8 GB and peaked at 1.1 GB.

.. list-table::
   :header-rows: 1

   * - unit
     - instance
     - module and parameters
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
     - tree
   * - ``agc_fft512``
     - ``u_stage1``
     - ``agc_fft_sdf`` ``ROT_BIT=7``
     - 3,423
     - 4,470
     - 6
     - 1,147
     - 43
     - 1998
     - 29
     - 2597
     - 3
     - 0
     - pass
     - yes
     - 3cc3c81
   * - ``agc_fft512``
     - ``u_stage2``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=4 IN_DW=17 OUT_DW=18``
     - 3,024
     - 4,236
     - 7
     - 1,214
     - 43
     - 2075
     - 28
     - 2630
     - 4
     - 0
     - pass
     - yes
     - 70cbb86, changed
   * - ``agc_fft512``
     - ``u_rot2``
     - ``agc_fft_w8`` ``DW=18 A_BIT=6``
     - 5,084
     - 5,851
     - 0
     - 772
     - 44
     - 2032
     - 35
     - 2616
     - 25
     - 0
     - pass
     - yes
     - 305ba7a
   * - ``agc_fft512``
     - ``u_stage3``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=3 IN_DW=18 OUT_DW=19``
     - 7,056
     - 7,766
     - 0
     - 1,192
     - 43
     - 2018
     - 33
     - 2614
     - 21
     - 0
     - pass
     - yes
     - 4b33145
   * - ``agc_fft512``
     - ``u_twiddle3``
     - ``agc_fft_twiddle`` ``DW=19``
     - 24,565
     - 26,709
     - 0
     - 3,749
     - 42
     - 2187
     - 12
     - 2777
     - 13
     - 0
     - pass
     - yes
     - 4b33145
   * - ``agc_fft512``
     - ``u_stage4``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=2 IN_DW=19 OUT_DW=20 ROT_BIT=4``
     - 5,521
     - 6,271
     - 0
     - 881
     - 43
     - 1831
     - 30
     - 2524
     - 18
     - 0
     - pass
     - yes
     - 2dc5f68
   * - ``agc_fft512``
     - ``u_stage5``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=1 IN_DW=20 OUT_DW=21``
     - 3,814
     - 4,541
     - 0
     - 622
     - 45
     - 1898
     - 26
     - 2551
     - 20
     - 0
     - pass
     - yes
     - 2dc5f68
   * - ``agc_fft512``
     - ``u_rot5``
     - ``agc_fft_w8`` ``DW=21 A_BIT=3``
     - 6,176
     - 7,117
     - 0
     - 922
     - 44
     - 1840
     - 36
     - 2523
     - 24
     - 0
     - pass
     - yes
     - 2dc5f68
   * - ``agc_fft512``
     - ``u_stage6``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=0 IN_DW=21 OUT_DW=22``
     - 3,202
     - 3,957
     - 0
     - 527
     - 45
     - 1824
     - 25
     - 2527
     - 20
     - 0
     - pass
     - yes
     - 2dc5f68
   * - ``agc_fft512``
     - ``u_twiddle6``
     - ``agc_fft_twiddle`` ``DW=22 FINE=1``
     - 22,711
     - 24,786
     - 0
     - 3,544
     - 42
     - 2162
     - 16
     - 2710
     - 14
     - 0
     - pass
     - yes
     - 2dc5f68
   * - ``agc_fft512``
     - ``u_stage7``
     - ``agc_fft_lanes`` ``IN_DW=22 OUT_DW=23 ROT_BIT=1``
     - 1,534
     - 2,265
     - 0
     - 268
     - 51
     - 1884
     - 31
     - 2556
     - 25
     - 0
     - pass
     - yes
     - 2dc5f68
   * - ``agc_fft512``
     - ``u_stage8``
     - ``agc_fft_lanes`` ``SPAN_LOG2=1 IN_DW=23 OUT_DW=23 HALVE=1``
     - 1,830
     - 2,585
     - 0
     - 306
     - 49
     - 1883
     - 31
     - 2544
     - 24
     - 0
     - pass
     - yes
     - 2dc5f68
   * - ``agc_fft512``
     - ``u_rot8``
     - ``agc_fft_w8`` ``DW=23``
     - 2,438
     - 3,265
     - 0
     - 443
     - 47
     - 1934
     - 7
     - 2566
     - 9
     - 0
     - pass
     - yes
     - 2dc5f68
   * - ``agc_fft512``
     - ``u_stage9``
     - ``agc_fft_lanes`` ``SPAN_LOG2=0 IN_DW=23 OUT_DW=23 HALVE=1``
     - 1,831
     - 2,589
     - 0
     - 306
     - 49
     - 1889
     - 35
     - 2547
     - 26
     - 0
     - pass
     - yes
     - 2dc5f68
   * - ``agc_fft512``
     - ``u_round``
     - ``agc_fft_round`` ``IN_DW=23``
     - 1,481
     - 2,137
     - 0
     - 231
     - 52
     - 2437
     - 41
     - 2817
     - 27
     - 0
     - pass
     - yes
     - 2dc5f68
   * - ``agc_ifft512``
     - ``u_stage1``
     - ``agc_fft_sdf`` ``IN_DW=22 OUT_DW=22 HALVE=1``
     - 4,329
     - 6,039
     - 8
     - 1,526
     - 44
     - 1867
     - 31
     - 2547
     - 10
     - 0
     - pass
     - yes
     - 80c312c
   * - ``agc_ifft512``
     - ``u_stage2``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=4 IN_DW=22 OUT_DW=22 HALVE=1 ROT_BIT=7 CONJ=1``
     - 5,002
     - 6,578
     - 8
     - 1,579
     - 43
     - 1820
     - 26
     - 2510
     - 4
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_ifft512``
     - ``u_rot2``
     - ``agc_fft_w8`` ``DW=22 A_BIT=6 CONJ=1``
     - 6,718
     - 7,702
     - 0
     - 1,001
     - 44
     - 1793
     - 34
     - 2500
     - 22
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_ifft512``
     - ``u_stage3``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=3 IN_DW=22 OUT_DW=22 HALVE=1``
     - 8,801
     - 9,665
     - 0
     - 1,447
     - 42
     - 1928
     - 34
     - 2566
     - 20
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_ifft512``
     - ``u_twiddle3``
     - ``agc_fft_twiddle`` ``DW=22 CONJ=1``
     - 27,827
     - 30,129
     - 0
     - 4,262
     - 42
     - 2152
     - 8
     - 2684
     - 9
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_ifft512``
     - ``u_stage4``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=2 IN_DW=22 OUT_DW=22 HALVE=1``
     - 5,964
     - 6,776
     - 0
     - 961
     - 43
     - 1897
     - 31
     - 2552
     - 20
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_ifft512``
     - ``u_stage5``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=1 IN_DW=22 OUT_DW=22 HALVE=1 ROT_BIT=4 CONJ=1``
     - 5,284
     - 6,117
     - 0
     - 798
     - 44
     - 1787
     - 35
     - 2499
     - 22
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_ifft512``
     - ``u_rot5``
     - ``agc_fft_w8`` ``DW=22 A_BIT=3 CONJ=1``
     - 6,564
     - 7,556
     - 0
     - 983
     - 44
     - 1854
     - 36
     - 2523
     - 23
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_ifft512``
     - ``u_stage6``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=0 IN_DW=22 OUT_DW=22 HALVE=1``
     - 3,836
     - 4,612
     - 0
     - 596
     - 45
     - 1855
     - 30
     - 2542
     - 22
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_ifft512``
     - ``u_twiddle6``
     - ``agc_fft_twiddle`` ``DW=22 FINE=1 CONJ=1``
     - 22,032
     - 24,156
     - 0
     - 3,472
     - 42
     - 2215
     - 7
     - 2957
     - 11
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_ifft512``
     - ``u_stage7``
     - ``agc_fft_lanes`` ``IN_DW=22 OUT_DW=22 HALVE=1``
     - 1,754
     - 2,480
     - 0
     - 292
     - 50
     - 1926
     - 40
     - 2571
     - 27
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_ifft512``
     - ``u_stage8``
     - ``agc_fft_lanes`` ``SPAN_LOG2=1 IN_DW=22 OUT_DW=22 HALVE=1 ROT_BIT=1 CONJ=1``
     - 1,690
     - 2,412
     - 0
     - 284
     - 50
     - 1902
     - 34
     - 2568
     - 25
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_ifft512``
     - ``u_rot8``
     - ``agc_fft_w8`` ``DW=22 CONJ=1``
     - 2,338
     - 3,114
     - 0
     - 424
     - 47
     - 1943
     - 6
     - 2568
     - 11
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_ifft512``
     - ``u_stage9``
     - ``agc_fft_lanes`` ``SPAN_LOG2=0 IN_DW=22 OUT_DW=22 HALVE=1``
     - 1,756
     - 2,477
     - 0
     - 292
     - 50
     - 1927
     - 38
     - 2568
     - 25
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_ifft512``
     - ``u_round``
     - ``agc_fft_round`` ``IN_DW=22 OUT_W=16``
     - 1,319
     - 1,909
     - 0
     - 206
     - 52
     - 2542
     - 40
     - 2868
     - 27
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_cir_fft``
     - ``u_twiddle3``
     - ``agc_fft_twiddle`` ``DW=23``
     - 28,752
     - 31,311
     - 0
     - 4,408
     - 42
     - 2035
     - 14
     - 2748
     - 12
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_cir_fft``
     - ``u_stage4``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=2 IN_DW=23 OUT_DW=24 ROT_BIT=4``
     - 6,623
     - 7,522
     - 0
     - 1,057
     - 43
     - 1614
     - 27
     - 2404
     - 17
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_cir_fft``
     - ``u_stage5``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=1 IN_DW=24 OUT_DW=25``
     - 4,511
     - 5,393
     - 0
     - 741
     - 44
     - 1688
     - 23
     - 2450
     - 19
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_cir_fft``
     - ``u_rot5``
     - ``agc_fft_w8`` ``DW=25 A_BIT=3``
     - 7,789
     - 8,918
     - 0
     - 1,142
     - 44
     - 1653
     - 41
     - 2425
     - 27
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_cir_fft``
     - ``u_stage6``
     - ``agc_fft_sdf`` ``STRIDE_LOG2=0 IN_DW=25 OUT_DW=26``
     - 3,887
     - 4,782
     - 0
     - 627
     - 46
     - 1529
     - 29
     - 2380
     - 22
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_cir_fft``
     - ``u_twiddle6``
     - ``agc_fft_twiddle`` ``DW=26 FINE=1``
     - 26,384
     - 29,010
     - 0
     - 4,153
     - 43
     - 2038
     - 11
     - 2742
     - 12
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_cir_fft``
     - ``u_stage7``
     - ``agc_fft_lanes`` ``IN_DW=26 OUT_DW=26 ROT_BIT=1``
     - 1,759
     - 2,603
     - 0
     - 308
     - 51
     - 1718
     - 33
     - 2468
     - 26
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_cir_fft``
     - ``u_stage8``
     - ``agc_fft_lanes`` ``SPAN_LOG2=1 IN_DW=26 OUT_DW=26``
     - 1,759
     - 2,603
     - 0
     - 308
     - 51
     - 1725
     - 29
     - 2472
     - 22
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_cir_fft``
     - ``u_rot8``
     - ``agc_fft_w8`` ``DW=26``
     - 2,744
     - 3,690
     - 0
     - 500
     - 47
     - 1767
     - 5
     - 2487
     - 9
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_cir_fft``
     - ``u_stage9``
     - ``agc_fft_lanes`` ``SPAN_LOG2=0 IN_DW=26 OUT_DW=26``
     - 1,758
     - 2,603
     - 0
     - 308
     - 51
     - 1694
     - 32
     - 2466
     - 24
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_cir_fft``
     - ``u_round``
     - ``agc_fft_round`` ``IN_DW=26``
     - 1,547
     - 2,254
     - 0
     - 236
     - 53
     - 2521
     - 40
     - 2859
     - 27
     - 0
     - pass
     - yes
     - efe10b3
   * - ``agc_fw_weights``
     - ``g_lane[0:7].u_cell``
     - ``agc_fw_weight_cell``
     - 74,807
     - 80,299
     - 0
     - 11,646
     - 57
     - 1184
     - 15
     - 2834
     - 14
     - 0
     - pass
     - yes
     - 844106b
   * - ``agc_front_end``
     - ``u_input_cond`` of each chain
     - ``agc_input_cond``
     - 9,650
     - 10,308
     - 0
     - 1,401
     - 42
     - 1489
     - 24
     - 2348
     - 13
     - 0
     - pass
     - yes
     - 984acac
   * - ``agc_front_end``
     - ``u_search_corr`` of each chain
     - ``agc_golay_corr`` ``MAX_LOG2=6``
     - 46,328
     - 49,180
     - 0
     - 7,042
     - 42
     - 2852
     - 29
     - 3038
     - 20
     - 0
     - pass
     - yes
     - 1f7042c
   * - ``agc_front_end``
     - ``u_detector`` of each chain
     - ``agc_detector``
     - 46,973
     - 49,564
     - 0
     - 7,013
     - 42
     - 1367
     - 31
     - 2310
     - 24
     - 0
     - pass
     - yes
     - 573f257
   * - ``agc_front_end``
     - ``u_derot_resamp`` of each chain
     - ``agc_derot_resamp``
     - 80,080
     - 85,785
     - 5
     - 12,135
     - 42
     - 1131
     - 21
     - 2166
     - 13
     - 0
     - pass
     - yes
     - 96e93f8
   * - ``agc_front_end``
     - ``u_slot_a_corr`` and ``u_slot_b_corr`` of each chain
     - ``agc_golay_corr`` ``MAX_LOG2=8``
     - 85,161
     - 93,098
     - 27
     - 15,974
     - 42
     - 2856
     - 28
     - 3022
     - 14
     - 0
     - pass
     - yes
     - 2ef7253
   * - ``agc_front_end``
     - ``u_timing_regress``
     - ``agc_timing_regress``
     - 22,996
     - 24,446
     - 0
     - 3,541
     - 42
     - 929
     - 23
     - 2071
     - 19
     - 0
     - pass
     - yes
     - 984acac

The trees of the rows in both tables, 3cc3c81 to 96e93f8, differ from each other only
in the layout scripts and settings under ``syn/``, in ``tools/synth.tcl`` and
``tools/equiv.sh`` and in this note. The row marked "changed" was run on 70cbb86 with
the block naming of ``syn/pnr_blocks.py`` and of the equivalence script not yet
committed, and a unit without blocks runs neither.

Coverage of the top
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - unit or sub-unit
     - cells (``synth-unit``)
     - layout
   * - ``agc_regs``
     - 22,305
     - closed
   * - -- ``agc_regs_fold``
     - 8,466
     - closed
   * - ``agc_front_end``
     - 743,258
     - through its sub-units
   * - -- ``agc_input_cond``
     - 8,254
     - closed, and as a block routed up to M6
   * - -- ``agc_golay_corr`` ``MAX_LOG2=8``
     - 84,944
     - closed (whole), and through its sub-unit, and as a block routed up to M6
   * - -- ``agc_golay_corr`` ``MAX_LOG2=6``
     - 46,328
     - closed, and as a block routed up to M6
   * - -- -- ``agc_golay_stage``
     - 12,950
     - closed
   * - -- ``agc_derot_resamp``
     - 80,072
     - closed (whole), and through its sub-units, and as a block routed up to M6
   * - -- -- ``agc_nco``
     - 11,154
     - closed
   * - -- -- ``agc_resamp_prefilter``
     - 13,877
     - closed
   * - -- -- ``agc_resamp_buffer``
     - 11,865
     - closed
   * - -- -- ``agc_resamp_farrow``
     - 28,336
     - closed
   * - -- ``agc_detector``
     - 46,441
     - closed, and as a block routed up to M6
   * - -- ``agc_cfo_sco_est``
     - 33,136
     - closed as a block routed up to M6
   * - -- -- ``agc_cordic``
     - 6,034
     - closed
   * - -- ``agc_timing_regress``
     - 18,981
     - closed, and as a block routed up to M6
   * - -- ``agc_frame_seq``
     - 6,284
     - closed as a block routed up to M6
   * - ``agc_chan_est``
     - 111,542
     - closed (whole), and through its sub-units
   * - -- ``agc_chan_est_acc``
     - 28,872
     - closed
   * - -- ``agc_chan_est_recip``
     - 523
     - closed
   * - -- ``agc_chan_est_stats``
     - 56,196
     - closed
   * - ``agc_denoise``
     - 74,729
     - closed (whole), and through its sub-units
   * - -- ``agc_denoise_cir``
     - 10,460
     - closed
   * - -- ``agc_denoise_gain``
     - 146
     - closed
   * - -- ``agc_denoise_index``
     - 82
     - closed
   * - ``agc_fft_weights``
     - 1,469,343
     - through its sub-units
   * - -- ``agc_fft512``
     - 89,245
     - closed (whole, sub-units as blocks), its 15 stages at its own parameters (see
       FFT stages at the engines' widths and Units with blocks), and the stage
       modules below at their defaults
   * - -- -- ``agc_fft_lanes``
     - 1,127
     - closed
   * - -- -- ``agc_fft_round``
     - 1,513
     - closed
   * - -- -- ``agc_fft_w8``
     - 1,664
     - closed
   * - -- -- ``agc_fft_sdf``
     - 2,871
     - closed
   * - -- -- ``agc_fft_twiddle``
     - 21,422
     - closed
   * - -- ``agc_fw_apply``
     - 87,784
     - closed
   * - -- ``agc_fw_buffer``
     - 2,490
     - closed
   * - -- ``agc_fw_cir``
     - 328,256
     - closed (whole, sub-units as blocks)
   * - -- -- ``agc_cir_fft`` ``IN_W=16 OUT_W=18``
     - 80,926
     - closed (whole, sub-units as blocks), and flat (check with 14 GB)
   * - -- ``agc_fw_control``
     - 19,778
     - closed
   * - -- ``agc_fw_delay_rot``
     - 41,302
     - closed
   * - -- ``agc_fw_weights``
     - 602,844
     - closed (whole, sub-units as blocks)
   * - -- -- ``agc_fw_weight_cell``
     - 74,807
     - closed, and packed at 55 % and routed up to M6
   * - -- -- ``agc_fw_beta_inv``
     - 2,094
     - closed
   * - -- -- ``agc_fw_delay``
     - 16
     - closed
   * - -- ``agc_fw_track_start``
     - 1,457
     - closed
   * - -- ``agc_fw_track_edge``
     - 192,813
     - closed, with its sub-units as blocks
   * - -- -- ``agc_fw_track_factor``
     - 51,485
     - closed, routed up to M6
   * - -- -- ``agc_fw_weight_cell``
     - 74,807
     - closed, routed up to M6
   * - ``agc_eq_demap``
     - 472,858
     - through its sub-units
   * - -- ``agc_ifft512``
     - 101,522
     - closed (whole, sub-units as blocks)
   * - -- ``agc_eq_golay``
     - 2,048
     - closed
   * - -- ``agc_eq_gi_track``
     - 12,719
     - closed
   * - -- -- ``agc_eq_cordic``
     - 2,780
     - closed
   * - -- -- ``agc_eq_cordic`` ``VECTORING=0``
     - 2,808
     - closed
   * - -- ``agc_eq_noise``
     - 3,380
     - closed
   * - -- ``agc_eq_llr_lane``
     - 7,794
     - closed
   * - -- ``agc_eq_packer``
     - 6,145
     - closed
   * - -- ``agc_eq_output``
     - 8,588
     - closed
   * - -- ``agc_eq_record``
     - 8,469
     - closed
   * - -- ``agc_fifo`` ``DATA_W=384 DEPTH_LOG2=8``
     - 2,478
     - closed

A unit laid out through its sub-units is covered only in those sub-units. The logic of
the unit around them, such as the glue of ``agc_front_end`` and the alignment and RAM
lines of ``agc_fft_weights``, was not laid out. The units marked "whole, sub-units as
blocks" are the exception, because their own logic was laid out around their
sub-units as blocks (see Units with blocks), as was that of ``agc_fw_track_edge``. Apart
from the FFT stages, sub-units that the design instantiates with other parameters were
laid out at their defaults only, so for example one slot correlator stage
(``agc_golay_stage``) stands for all of them. The figures in the cells column come
from ``make synth-unit`` with the RAM wrappers as black boxes, from the table above or
from runs made for this list.

Of the units that had not been laid out, only ``agc_fw_delay`` is under 40,000 cells,
and it is now closed. ``agc_front_end``, ``agc_fft_weights``, ``agc_eq_demap``,
``agc_fft512``, ``agc_ifft512``, ``agc_fw_cir`` and ``agc_fw_weights`` are past that
size. ``agc_fft512``, ``agc_ifft512``, ``agc_fw_cir`` and ``agc_fw_weights`` are now
closed whole with their sub-units as blocks, and so is the CIR engine.
``agc_front_end`` is covered through its sub-units, and all eight are also laid out as
its blocks (see Units with blocks). ``agc_fft_weights`` and ``agc_eq_demap`` were
not laid out whole, because their RTL is changing in this release. The cells of
``agc_fw_weights`` come from ``make synth-unit`` on e6c8be8.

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

- Layout of the whole top, and of ``agc_fft_weights``, ``agc_eq_demap`` and
  ``agc_front_end`` whole (see Coverage of the top). All eight sub-units of the
  front end are laid out as its blocks.
- Layout of ``agc_fw_track_edge``, the FFT engines and ``agc_fw_weights`` flat. They
  are laid out with their sub-units as blocks.
- Layout of ``agc_cfo_sco_est`` and ``agc_frame_seq`` at the large build's parameters
  (``NUM_CHAINS=4``, and ``NUM_STREAMS=4`` for the frame sequencer), the front end's
  units other than ``agc_timing_regress`` whose parameters differ in that build.
- Layout of the large build, apart from the five units at its parameters.
- Gate-level simulation of the routed netlists.
- A DRC or LVS deck beyond the router's own checks, which ASAP7 lacks here.
