Implementation
==============

Synthesis and layout use the stock OpenROAD flow on IHP SG13G2 with one configuration
and one SDC for every unit and for the top. Yosys reads the RTL through its slang front
end with ``SYNTHESIS`` defined, so the assertions and their helper registers drop out.

Synthesis and timing
--------------------

``syn/synth.sh TOP FILELIST OUTDIR`` runs the flow's Yosys step on one design, then the
flow's first floorplan step with its own setup repair (unbuffering, sizing and cell swaps on
failing paths), and times the repaired netlist with OpenROAD at the slow corner (1.08 V,
125 C) against ``syn/constraints.sdc``. We judge paths there rather than on the raw
netlist, because ABC's speed mapping leaves long buffer chains that the repair takes out
again. The script prints the cell count and the worst setup and hold slack, writes the
three worst setup paths and the worst hold path to ``OUTDIR/timing.rpt``, and fails on a
negative setup slack or on any missing tool, database or number. For example:

.. code-block:: shell

   syn/synth.sh sw_front_end rtl/front_end/sw_front_end.f build/syn/sw_front_end

``make synth`` runs it on the whole block and ``make synth-units`` on each unit alone.
The cell count includes the tie cells that the floorplan step inserts.

Before placement the reset net is a single unbuffered net with thousands of loads, so the
synthesis timing leaves out the reset port and the recovery and removal checks. Layout
times them like every other path. Hold slack is reported but not checked here, because
the clock is still ideal and hold is repaired after clock tree synthesis.

Two Yosys settings matter. ``-noabc`` keeps the generic pass from mapping adders to
ripple chains before the flow's own adder mapping, and ``-booth`` maps every multiplier
to a Booth multiplier. Without ``-booth`` each 10 x 10 product becomes a shift-and-add
array and the front end alone grows past 120,000 cells.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk_i``
     - 12.5 ns (80 MHz), uncertainty 0.25 ns
   * - Input delay, every input except ``clk_i``
     - max 2.5 ns, min 0.5 ns
   * - Output delay, every output
     - max 2.5 ns, min 0.0 ns
   * - Input drive
     - ``sg13g2_buf_4``
   * - Output load
     - 10 fF

The SDC holds no timing exception. The reset exclusion above is made by the synthesis
timing script, not by the SDC.

Layout
------

``syn/orfs/config.mk`` selects the design with ``DESIGN_NAME`` and reads the sources
from the design's file list (``rtl/*/<DESIGN_NAME>.f`` unless ``FILELIST`` is given).
``syn/pnr.sh TOP OUTDIR`` runs the whole flow and then checks the flow's metrics, which
must show no detailed-routing DRC error and no negative setup or hold slack at either
corner. A run can also be started by hand:

.. code-block:: shell

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/orfs/config.mk \
     DESIGN_NAME=sw_front_end WORK_HOME=$PWD/build/pnr/sw_front_end NUM_CORES=2

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Corners
     - ``slow fast``
   * - Hold slack margin
     - 0.2 ns
   * - Core utilization and placement density
     - 40 % and 0.60
   * - Core margin
     - 20 um, so the power ring sits 20 um inside the die
   * - Front end
     - slang, ``SYNTH_ARGS = -noabc -booth``

The block is past 40,000 cells, so layout is run unit by unit.

Capture buffer RAM
------------------

``sw_sp_ram`` (file list ``rtl/common/sw_sp_ram.f``) is the single-port RAM wrapper.
Read data appears in the clock after a read request and holds until the next read, as
in the macro. Without ``SW_SRAM_MACRO`` it instantiates the behavioural model
``sw_sp_ram_model``, which every simulation uses. With the define it instantiates the
IHP ``RM_IHPSG13_1P_1024x32_c2_bm_bist`` macro with its BIST port tied off, and any
other size is an elaboration error. The flow sets the define, adds the macro's LEF, GDS
and Liberty files for all three corners, and switches to ``syn/orfs/pdn_macro.tcl``
whenever the file list holds the wrapper. That power grid joins ``VDD!`` and
``VDDARRAY!`` to ``VDD`` and ``VSS!`` to ``VSS``, and it runs Metal5 stripes over the
macro's Metal4 pins up to TopMetal1.

Results
-------

.. list-table::
   :header-rows: 1

   * - Design
     - Step
     - Cells
     - Setup slack (slow)
     - Hold slack
   * - ``sw_front_end``
     - synthesis
     - 111,065
     - +0.039 ns
     - +0.016 ns (ideal clock)
   * - ``sw_sp_ram`` with the macro
     - synthesis
     - 5
     - +2.478 ns
     - -0.616 ns (ideal clock)

About half of the synthesized front-end cells are buffers that ABC inserts for its
speed target. The configuration sets ``REMOVE_ABC_BUFFERS``, so the flow removes them at
floorplan and roughly 49,000 cells remain. The core is still sized from the cell area
before that removal, so the front end is placed at about 20 % utilization.

The worst synthesis path runs from a coefficient register bit, which drives 118 Booth
encoder inputs across the four lanes with no buffering yet, through a multiplier into
``product_q`` (12.2 ns). The resizer buffers that net during placement. The second
group of long paths is the 15-input lane sum into ``sum_q``.

One layout run of ``sw_front_end`` was made on an earlier revision of the RTL. In that
revision the coefficient set reaching the multipliers was selected by a multiplexer
driven from the decimator's output register, and that select net turned out to be the
critical path after global routing. The multiplexer is gone in the current RTL, where
the coefficient register loads one clock earlier instead. The run gave these numbers.

.. list-table::
   :header-rows: 1

   * - Stage
     - Instances
     - Setup WNS (worst corner)
     - Hold WNS
   * - Floorplan, after buffer removal (51,019 removed)
     - 48,750
     - reset only, as expected before placement
     -
   * - Detailed placement
     - 54,769
     - +1.011 ns
     - -0.065 ns
   * - Clock tree (2,752 hold buffers)
     - 57,784
     - +0.974 ns
     - +0.200 ns
   * - Global route
     - 57,784
     - +0.105 ns
     - +0.200 ns

Detailed routing of that run had not completed at hand-off, so there are no routed
timing, DRC or routing-completeness results yet, and ``syn/pnr.sh`` has not yet been
run to its end on any design.
