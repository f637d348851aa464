Implementation
==============

The receiver is implemented on ASAP7 with one clock, ``clk``, at 220 MHz (4545 ps).
Synthesis maps the RTL onto the RVT standard cells at the slow corner (SS, 0.63 V,
100 C) and writes a flat netlist in which every RAM wrapper is left as an empty
instance. Layout takes that netlist through the OpenROAD flow scripts on ASAP7, with
the slow corner for setup and the fast corner for hold. Each wrapper is to hold a
RAM macro there. The commands of the synthesis tool and the router are kept in
``tools/`` (see ``tools/README.rst``).

Synthesis
---------

We synthesize one module at a time or the whole top, although the whole top does
not yet fit this machine (see Results). The file list ``rtl/agc.f``
gives the sources of the top. For a unit, the unit's own file is read and any
module that it instantiates is found by name in ``rtl/``, so a unit can be
synthesized before it joins the file list.

.. code-block:: sh

   make synth-unit UNIT=agc_golay_corr PARAMS='MAX_LOG2=6'
   make synth BUILD=small

``FLOW_HOME`` must point to the OpenROAD flow scripts, whose ASAP7 platform
supplies the Liberty files. Synthesis runs on at most four threads. Each run writes
to its own folder under ``build/syn/``, named after the module and its parameters
(``build/syn/agc_golay_corr.MAX_LOG2-6``) or after the build
(``build/syn/agc_top.small``). The folder contains:

================  ==============================================================
file              contents
================  ==============================================================
``<top>.v``       flat netlist, RAM wrappers as instances with their parameters
``summary.txt``   cells, flops and the two worst setup slacks, which make prints
``timing.rpt``    totals and the ten worst setup paths at the slow corner
``estimate.rpt``  layout estimate of the worst path of each kind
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

``agc_ram_1r1w`` and ``agc_ram_1rw`` are black boxes in every run. Their pins have
no Liberty model until the macros are chosen, so the timer of synthesis does not
time paths into or out of them. The layout estimate does, with outputs valid at 0.4
of the period and inputs needed at 0.6. Note that the wrappers are written with
their parameters (``DATA_W``, ``ADDR_W``). Before layout each shape must be bound
to a macro of matching size and listed in ``ADDITIONAL_LEFS`` and
``ADDITIONAL_LIBS`` of ``syn/config.mk``.

Constraints
-----------

``syn/constraints.sdc`` serves synthesis of every unit and of the top, and layout.

- One clock, ``clk``, with a period of 4545 ps. ASAP7 works in picoseconds.
- Every input except ``clk`` has an input delay, and every output an output delay,
  of 1363.5 ps maximum (30 % of the period) and 20 ps minimum.
- Resets are timed as data inputs.

The 30 % budget assumes that a unit port meets a register in the neighbouring unit
across top-level wiring, so the far side and the wire take 30 % and the unit keeps
70 %. The same budget at the top level holds for the chip around the receiver. The
20 ps minimum lies below the fastest clock-to-output delay of a flop at the fast
corner (about 34 ps), so hold is checked with margin against a neighbour that
launches straight from a register. Resets are not false paths because they are not buffered before
placement and must reach every flop within the cycle. There are no timing
exceptions.

Layout
------

``syn/config.mk`` is a design configuration for the OpenROAD flow scripts. It takes
the netlist of ``make synth`` as ``SYNTH_NETLIST_FILES``, so the flow does not
synthesize again, and times setup at the WC corner and hold at the BC corner. Macros
get a halo of 2 um, and the flow accepts macros without GDS (``fake.*``). The flow
is started from the repository root, with the router's binary as ``OPENROAD_EXE``
(``PNR_FLOW_VARS`` in ``tools/tools.mk`` gives it):

.. code-block:: sh

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config.mk \
        WORK_HOME=$PWD/build/syn/pnr.agc_top.small NUM_CORES=$(nproc) \
        OPENROAD_EXE=<router binary>

A unit is laid out by also passing ``DESIGN_NAME`` and ``SYNTH_NETLIST_FILES``.
Most units have far more port bits than cells can justify, so the die is set by its
pins. ``agc_frame_seq`` has 2,633 port bits, which did not fit the perimeter at the
default ``CORE_UTILIZATION`` of 40 %, and was laid out at 15 %. Layout is not part
of CI.

Hold at the ports
~~~~~~~~~~~~~~~~~

The only layout so far (``agc_frame_seq``) routes with no DRC violation and meets
setup with 1197 ps to spare at WC, and its register-to-register paths meet hold at
BC. It misses hold on 376 endpoints, by up to 89 ps, all on paths from input ports
at WC. An input is launched from the ideal clock edge plus the 20 ps minimum, while
the capturing flop sees the insertion delay of the clock tree (128 ps at WC on this
unit). Hold repair stopped at its buffer limit with these left. In the assembled
top these paths run between registers on one tree, so the violation belongs to
laying out a unit alone. The minimum delays will be revisited when the top is laid
out and its insertion delay is known.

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
     - 140,506
     - 39,460
     - 2370
     - 2111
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
     - 77,002
     - 8,786
     - 770
     - 56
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
     - 33,002
     - 4,905
     - 243
     - 447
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
     - 5,967
     - 1,294
     - 394
     - 532
   * - ``synth-unit``
     - ``agc_frame_seq``
     - 6,284
     - 1,505
     - 69
     - 14
   * - ``synth-unit``
     - ``agc_front_end``
     - 743,258
     - 183,371
     - 300
     - 393
   * - ``synth-unit``
     - ``agc_chan_est``
     - 110,288
     - 18,576
     - 102
     - 21
   * - ``synth-unit``
     - ``agc_denoise``
     - 74,729
     - 10,892
     - 696
     - 262
   * - ``synth-unit``
     - ``agc_fft512``
     - 114,294
     - 28,400
     - 694
     - 870
   * - ``synth-unit``
     - ``agc_ifft512``
     - 133,435
     - 33,167
     - 444
     - 742
   * - ``synth-unit``
     - ``agc_fft_weights``
     - 1,469,343
     - 296,109
     - 188
     - 343
   * - ``synth-unit``
     - ``agc_fw_quad_cell`` (large build's 4x4 cell)
     - 614,821
     - 94,617
     - 206
     - 3
   * - ``synth-unit``
     - ``agc_eq_demap``
     - 472,858
     - 89,040
     - 118
     - 172

Layout of ``agc_frame_seq`` was run from an earlier netlist of the unit (5,760
cells, 1,466 flops, 917 ps in the timer), with the flow command given under Layout
and ``CORE_UTILIZATION=15``. It took 111 s of tool time on two cores:

========================  ==========
figure                    value
========================  ==========
standard cells            13,114
setup WNS at WC           1197 ps
hold WNS (input ports)    -89 ps
hold WNS, register paths  36 ps at BC
router DRC violations     0
========================  ==========

Units without parameters were built with their defaults, which are those of the
small build. The slowest run was ``agc_fft_weights`` at 7 minutes and 8.8 GB.

The full top does not fit this machine. ``make synth BUILD=small`` ran out of
memory after 7.5 minutes at 14.4 GB, under a 16 GB limit that leaves room for the
simulations of the rest of the team. The small top is therefore covered unit by
unit, from the same SDC, by the rows of its children ``agc_regs``,
``agc_front_end``, ``agc_chan_est``, ``agc_denoise``, ``agc_fft_weights`` and
``agc_eq_demap``, which add up to about 2.86 million cells. Their ports are timed
with the 30 % budget, which is tighter than the top-level wiring between them. The
large build was not run, because it has twice the chains and streams of a build
that already does not fit.

Failing paths
-------------

Two rounds of RTL changes closed the paths of the detector, the CFO and SCO
estimator, the CORDIC, the frame sequencer, the channel estimator, the twiddle
multiply of both FFT engines, the weight cells and the equalizer. The timing
regression first missed by 252 ps in its 18x18 fit products and by 165 ps from the
weight port through the filter multiply. Its products are now split into two 18x9
halves, and the filter gains are registered. Every unit in the
table now meets 4545 ps in the timer. The 4x4 cell keeps only 3 ps in the
layout estimate (a 50-bit variable shift and subtract).
The clock stays at 4545 ps.

Not yet run
-----------

- Layout of every unit but ``agc_frame_seq``, and of the top.
- The RAM macros, which must be chosen before layout of a unit that has RAM
  wrappers.
- Synthesis of the full top in either build (see Results).
- The equivalence check of the netlists.
