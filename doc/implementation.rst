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

Timing after placement
~~~~~~~~~~~~~~~~~~~~~~

Before placement, nets with hundreds of loads are still unbuffered, so a unit that misses
there is taken on with ``syn/place.sh TOP FILELIST OUTDIR``. ``make synth-place`` runs it
on the units in ``PLACE_UNITS`` (``sw_interp``, ``sw_adeq`` and ``sw_viterbi`` by
default), one after the other. The script runs two stock targets of the flow with the
layout configuration, so ABC's buffers are removed at the floorplan:

* ``place`` runs timing-driven global placement, whose resizer buffers the high-fanout
  nets, then ``repair_design`` and detailed placement (database ``3_5_place_dp``).
* ``place_repair_timing`` runs the flow's ``repair_timing`` for setup and hold on that
  placement and legalizes again (database ``3_6_place_repair_timing``).

Both databases are timed by the synthesis timing script at the slow corner, with wire
parasitics estimated from the placement with the platform's layer RC. The reset
exclusion is kept so that the figures compare with synthesis, and ``reset_setup_slack``
in the report gives the slack with the reset paths and recovery checks included. The
target fails on a negative setup slack after ``place_repair_timing``.

Note that the clock is still ideal at this point, and the hold repair of
``place_repair_timing`` works to the 0.2 ns margin against it. Its hold buffers are
counted in the cells, and they can lengthen a setup path (see the results).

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

The table gives every unit alone and the whole block, each synthesized by ``make
synth-units`` or ``make synth`` and timed after the flow's floorplan repair at the slow
corner. The cell counts include ABC's buffers and the tie cells of the floorplan step.

.. list-table::
   :header-rows: 1

   * - Design
     - Cells
     - Setup slack (slow)
     - Worst path
   * - ``sw_regs``
     - 18,384
     - +4.686 ns
     - APB address to the read mux
   * - ``sw_out_fifo``
     - 4,591
     - +7.860 ns
     - read pointer to ``tdata``
   * - ``sw_front_end``
     - 111,065
     - +0.039 ns
     - coefficient register through a FIR product
   * - ``sw_interp``
     - 73,724
     - **-2.225 ns**
     - ``freq_q`` (190 loads, unbuffered) into the period product
   * - ``sw_asym``
     - 9,226
     - +3.306 ns
     - input sample through the limit equalizer
   * - ``sw_detect``
     - 4,698
     - +4.748 ns
     - run-length register of the RLL corrector
   * - ``sw_timing_loop``
     - 15,534
     - +3.729 ns
     - ``soft_rst_i`` port into the filter
   * - ``sw_adeq``
     - 151,897
     - **-6.864 ns**
     - working copy's shift register (269 loads, unbuffered) into a tap
   * - ``sw_viterbi``
     - 145,474
     - **-31.850 ns**
     - soft reset and input valid into the word enable (1,180 loads, unbuffered)
   * - ``sw_defect``
     - 3,848
     - +4.188 ns
     - input sample into the envelope follower
   * - ``sw_framer``
     - 34,330
     - +3.142 ns
     - packer count register into the output word
   * - ``sw_qmon`` with the RAM macro
     - 11,241
     - +2.219 ns
     - RAM data output to the register read data
   * - ``sw_prml_top`` (``make synth``)
     - 600,928
     - **-142.511 ns**
     - ``dp_reset_q`` soft reset (2,689 loads, unbuffered)

Before placement every failing path starts at a register with a very high fanout that
no step before placement buffers: the soft reset ``dp_reset_q`` of the registers (2,689
loads), the front end's word valid (1,692 loads), the interpolator's frequency register
(190 loads into the period product), the equalizer's working shift settings (269 loads)
and the word enables of the Viterbi detector and the framer's delay line. With the
soft-reset net left out, the whole block's worst path is the front end's word valid at
-70.8 ns. The ``sw_adeq`` row is from the RTL after the shifter change described under
the placed figures, and the whole-block row is from the RTL before it. The placed
figures below show that the flow's placement buffers these nets in the three failing
units.

After placement
~~~~~~~~~~~~~~~

The table gives the three units that miss before placement, each run by ``make
synth-place`` with ``NUM_CORES=2``. Cells are counted on the placed database, after ABC's
buffers were removed and the placer's own buffers added, so they are far below the
synthesis counts above. The slack with reset paths included equals the setup slack in
every row.

.. list-table::
   :header-rows: 1

   * - Design
     - Cells, placed
     - Setup slack, placed
     - Cells, repaired
     - Setup slack, repaired
   * - ``sw_interp``
     - 40,971
     - +0.139 ns
     - 41,321
     - +0.093 ns
   * - ``sw_adeq``
     - 84,424
     - +0.119 ns
     - 85,176
     - +0.053 ns
   * - ``sw_viterbi``
     - 80,200
     - **-0.201 ns**
     - 82,524
     - +0.097 ns

No path through a former high-fanout net is critical any more. Two of the worst paths
start at an input port, so 2.5 ns of their 12.5 ns are the SDC's input delay:

* ``sw_interp`` runs from the pending entry's target (``cfg_pending_i.detect.target``)
  through the choice of period set and the offset sums into the NCO operand register
  ``u_nco.operands_q``, 41 cells with the buffers.
* ``sw_viterbi`` runs from the lane 0 sample (``eq_word_i.sample``) through the branch
  error, its clamp and the square into a branch-metric register of ``u_branch``, 34 cells
  with the buffers. ``repair_timing`` closes it with two buffers and two pin swaps.
* ``sw_adeq`` runs from the head of the update queue (``u_update.queue_q``) through the
  exponent shift, the inversion and the five-term gradient sum into ``gradient_q``, 32
  cells with the buffers.

The slack after ``place_repair_timing`` can be lower than before it, because its hold
repair on the ideal clock adds buffers (350 in ``sw_interp``, 752 in ``sw_adeq`` and 2,322
in ``sw_viterbi``).

The first placed run of ``sw_adeq`` missed by 0.813 ns after placement and 0.879 ns after
the repair, on paths from ``mode_ctrl_i.load_active``, ``switch_now``, the input word and
the table's tap fields into the tap registers. The ``share`` pass of Yosys had merged the
variable shifts of the leak targets at a load (by ``load_leak_shift_i``) with the tap
update's shifts by ``leak_shift_i`` and ``mu_shift_i``, because the two are never used in
the same clock. The load strobe then selected the inputs of the tap update's shifters.
``sw_adeq_update`` now forms the load's shift as a mux of fixed shifts, which Yosys does
not share. The function is unchanged, and so is every latency at the ports. The eight
``sw_adeq`` unit tests and the top-level tests ``top_adapt_limits`` and
``top_vit_dvd4_noisy`` pass with the change, and the rest of ``make test`` was not run
again. The table above is the run after it. The whole block, the front end and the
framer have not been run through placement.

The whole block is about 600,000 cells with ABC's buffers, several times the 80,000 to
110,000 cell budget of the requirements and the plan's estimate of about 150,000 cells
without synthesis buffers. It has not been measured without them.

Layout
~~~~~~

``sw_timing_loop`` was laid out with ``syn/pnr.sh`` from the RTL as it stood before the
HOLD and phase-error changes of this release. The run completed every step.

.. list-table::
   :header-rows: 1

   * - Item
     - Result
   * - Instances (standard cells, without fill)
     - 16,821
   * - Utilization
     - 46.3 %
   * - Detailed-routing DRC errors
     - 0
   * - Worst setup slack, both corners
     - +0.996 ns
   * - Worst hold slack, both corners
     - +0.057 ns

No other unit was laid out.
