Implementation
==============

Synthesis and layout use the stock OpenROAD flow on IHP SG13G2 with one configuration
and one SDC for every unit and for the top. Yosys reads the RTL through its slang front
end with ``SYNTHESIS`` defined, so the assertions and their helper registers drop out.

Synthesis and timing
--------------------

``syn/synth.sh TOP FILELIST OUTDIR`` runs the flow's Yosys step on one design and the
flow's first floorplan step with the layout configuration, which takes out ABC's buffers
as the layout runs do. Synthesis leaves every high-fanout net unbuffered (the soft reset
from ``u_regs.dp_reset_q`` reaches about 4,000 flops), and the floorplan step repairs no
design rule, so the script then runs the repairs that the flow runs after placement:
``repair_design`` in its pre-placement mode, which builds buffer trees for the
nets past their fanout, capacitance and slew limits, and ``repair_timing`` for setup.
Without that mode the synchronized reset (18,798 loads) and the soft reset stay
unbuffered, and the block misses by 3.7 ns after ``repair_timing``. There is no placement yet, so no wire load is counted.
The result is timed with OpenROAD at the slow corner (1.08 V, 125 C) against
``syn/constraints.sdc``, every path included, the reset port and the recovery and removal
checks too. The script prints the cell count and the worst setup and hold slack, writes
the remaining design-rule violations, the three worst setup paths and the worst hold path
to ``OUTDIR/timing.rpt``, and fails on a negative setup slack or on any missing tool,
database or number. For example:

.. code-block:: shell

   syn/synth.sh sw_front_end rtl/front_end/sw_front_end.f build/syn/sw_front_end

``make synth`` runs it on the whole block and ``make synth-units`` on each unit alone.
The cell count includes the buffers of the repair and the tie cells of the floorplan step.
Hold slack is reported but not checked here, because the clock is still ideal and hold is
repaired after clock tree synthesis.

Two Yosys settings matter. ``-noabc`` keeps the generic pass from mapping adders to
ripple chains before the flow's own adder mapping, and ``-booth`` maps every multiplier
to a Booth multiplier. Without ``-booth`` each 10 x 10 product becomes a shift-and-add
array and the front end alone grows past 120,000 cells.

Timing after placement
~~~~~~~~~~~~~~~~~~~~~~

``syn/place.sh TOP FILELIST OUTDIR`` takes a design through two stock targets of the flow
with the layout configuration, and ``make synth-place`` runs it on the units in
``PLACE_UNITS`` (``sw_interp``, ``sw_adeq`` and ``sw_viterbi`` by default):

* ``place`` runs timing-driven global placement, ``repair_design`` and detailed placement
  (database ``3_5_place_dp``).
* ``place_repair_timing`` runs the flow's ``repair_timing`` for setup and hold on that
  placement and legalizes again (database ``3_6_place_repair_timing``).

Both databases are timed by the synthesis timing script at the slow corner, with wire
parasitics estimated from the placement with the platform's layer RC and no further
repair. The target fails on a negative setup slack after ``place_repair_timing``. Note
that the clock is still ideal at this point. The hold buffers of ``place_repair_timing``
are counted in the cells, and they can lengthen a setup path.

Constraints
-----------

One SDC, ``syn/constraints.sdc``, serves the top and every unit. It looks up the design
being timed and applies that design's own port table. A design without a table, a port
without a budget and a port with two budgets all stop the run, so a new port cannot go
unconstrained.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk_i``
     - 12.5 ns (80 MHz)
   * - Setup uncertainty
     - 0.25 ns
   * - Hold uncertainty
     - 0.1 ns
   * - Early derate of data paths
     - 0.9
   * - Hold repair margin (``HOLD_SLACK_MARGIN``)
     - 0.05 ns, 0.1 ns in designs with the capture RAM
   * - Input drive, every data input
     - ``sg13g2_buf_4``
   * - Output load, every output
     - 10 fF

Jitter does not enter a hold check, because launch and capture use the same edge, so the
hold uncertainty stands only for skew between clock branches beyond what the propagated
clocks show. The margin for delay variation is the early derate: every cell and wire of a
data path counts 10 % faster in a hold check. Sign-off asks for zero hold slack with both,
and the flow's hold repair aims 0.05 ns above that so that routing does not undo it.

We do not use a fixed 0.2 ns repair margin. Nearly every flop with an enable holds its
value through a multiplexer from its own Q to its D, a loop that has about 0.11 ns of hold
slack at the fast corner. A 0.2 ns margin asks for a hold buffer on each of them. After clock
tree synthesis the repair found 1,223 endpoints below the margin in ``sw_out_fifo`` (1,284
clock sinks) and 1,053 in ``sw_detect`` (1,067), and the resizer stopped at its buffer
limit in both. The FIFO entries that it was still working through are such loops, not
flops fed from a port. The derate leaves these loops at about 0.09 ns.

Designs that hold the capture RAM macro need more, so the configuration sets their margin
to 0.1 ns. In ``sw_qmon`` detailed routing takes about 0.1 ns of hold slack from the
macro's address and data-in pins after the last hold repair, which runs at global routing,
and the flow has no hold repair after detailed routing. With 0.05 ns the unit missed hold
by 0.058 ns at the fast corner, and with 0.2 ns clock tree synthesis inserted 2,131 hold
buffers and stopped at the resizer's buffer limit. At 0.1 ns global routing leaves
+0.101 ns and the routed unit +0.006 ns (see the layout results).

Block ports
~~~~~~~~~~~

The block's own ports keep budgets stated at the block boundary. They apply wherever the
port reaches a unit, for example the ADC word at ``sw_front_end`` and ``sw_qmon``.

.. list-table::
   :header-rows: 1

   * - Ports
     - Max delay
     - Min delay
   * - ``adc_valid_i``, ``adc_data_i``, APB inputs, ``m_axis_tready_i``, ``rst_ni``
     - 2.5 ns input
     - 0.5 ns input
   * - ``m_axis_t*_o``, ``prdata_o``, ``pready_o``, ``pslverr_o``, ``irq_o``
     - 2.5 ns output
     - 0.0 ns output

Unit ports
~~~~~~~~~~

Inside the block every unit output has a share: the time after the clock edge by which its
driver must have it valid. The driver is timed with an output delay of 12.5 - 0.25 - share
and every receiver with an input delay of the share, so the two halves of a connection add
up to the period less the uncertainty, and timing each unit alone bounds the connection.
For example, ``decision_o`` of ``sw_detect`` has a share of 4.0 ns. The threshold detector
must deliver it by 4.0 ns (output delay 8.25 ns), and ``sw_timing_loop``, ``sw_asym``,
``sw_adeq`` and ``sw_lqc`` see it arrive at 4.0 ns, which leaves each of them 8.25 ns.

.. list-table::
   :header-rows: 1

   * - Share
     - Value
     - Outputs
   * - Register
     - 2.5 ns
     - every unit output not listed below, each straight from a flop or from a flop
       through a small multiplexer
   * - Switch request
     - 3.5 ns
     - ``switch_req_o`` of ``sw_framer``, which ``mode_ctrl_i`` reaches through logic
   * - Glue
     - 3.5 ns
     - the register share plus 1.0 ns for the detector select and the disagreement
       count in the top, which no unit run times (``detect_i`` of ``sw_defect`` and
       ``events_i`` of ``sw_regs``)
   * - Decision
     - 4.0 ns
     - ``decision_o`` of ``sw_detect``, which the mode inputs reach through the working
       copy's multiplexer
   * - Status
     - 10.0 ns
     - outputs that only the status flops of ``sw_regs`` take (``status_i``) and that
       leave their unit through logic: ``period_o`` of ``sw_interp``, through the period
       product, and ``baseline_o`` of ``sw_asym``
   * - Monitor response
     - 10.0 ns
     - ``reg_rsp_o`` of ``sw_qmon``, from the request or the RAM through the read
       multiplexer, which ``sw_regs`` takes straight into ``qmon_rsp_q``

The monitor's register read is split by flops in ``sw_regs``. The request
(``qmon_req_o``) leaves from flops at the register share, and the answer only has to
reach ``qmon_rsp_q``, so ``sw_qmon`` has until 10.0 ns after the edge for its read
multiplexer and ``sw_regs`` keeps 2.25 ns for the wire and the flop.

For hold, every unit output keeps its old value until 0.3 ns after the edge, and every
unit input relies on that. The driver is timed with a minimum output delay of 0.1 - 0.3 ns
and the receiver with a minimum input delay of 0.3 ns, so the hold uncertainty is also
paid once. In ``sw_detect`` an output straight from a flop reaches its port 0.37 ns after
the edge at the fast corner with the derate, 0.22 ns of it in the clock tree. With a
larger share the hold repair buffers most outputs. At 0.4 ns detailed routing, which
makes these short paths faster than global routing estimates, still left 88 hold
endpoints failing by up to 0.030 ns in ``sw_detect``.

The budgets leave out the wires between units, and each unit's own clock tree stands in
for the block's. The hold budget therefore assumes that the clock reaches two connected
units with about the same skew in the block as in their own layouts. The wires between
units are timed in the placement of the whole block (`After placement`_).

Neither the SDC nor the timing scripts hold a timing exception.

Layout
------

``syn/orfs/config.mk`` selects the design with ``DESIGN_NAME`` and reads the sources
from the design's file list (``rtl/*/<DESIGN_NAME>.f`` unless ``FILELIST`` is given).
``syn/pnr.sh TOP OUTDIR`` runs the whole flow and then checks the flow's metrics, which
must show no detailed-routing DRC error and no negative setup or hold slack at either
corner. The flow itself stops on an unrouted net. ``make pnr`` runs ``syn/pnr.sh`` on
every unit, largest first, ``PNR_JOBS`` at a time (2 by default), each with its share of
the cores, and fails if any unit misses or if a unit of ``SYNTH_UNITS`` is left out of
``PNR_UNITS``. A unit's output goes to ``build/pnr/<unit>.out``. A run can also be started
by hand:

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
     - 0.05 ns, 0.1 ns in designs with the capture RAM
   * - Core utilization and placement density
     - 40 % and 0.60
   * - Core margin
     - 20 um, so the power ring sits 20 um inside the die
   * - Front end
     - slang, ``SYNTH_ARGS = -noabc -booth``
   * - Global routing capacity reserved
     - Metal2 50 %, Metal3 30 %, Metal4 and Metal5 10 % (``syn/orfs/fastroute.tcl``)

The block is past 40,000 cells, so layout is run unit by unit.

The platform reserves only 5 % of every routing layer in global routing, which puts
almost every wire of the flop-heavy units (``sw_regs``, ``sw_framer``) on Metal2 and
Metal3 and leaves detailed routing with thousands of Metal2 spacing violations and shorts
at pin access. We reserve half of Metal2 and a third of Metal3 so that the longer wires
go up.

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

The whole block, synthesized and timed by ``make synth`` on commit 01032b4 with the current
timing script, on eight cores shared with other jobs (Yosys took 53 minutes, the floorplan
step, the repairs and the timing about 15):

.. list-table::
   :header-rows: 1

   * - Step
     - Cells
     - Setup slack (slow)
   * - Yosys netlist
     - 661,292
     - not timed
   * - Floorplan step, ABC's buffers taken out
     - 326,106
     - not timed
   * - ``repair_design`` and ``repair_timing``
     - 374,544
     - +1.727 ns

The worst setup path runs from the equalizer's decision register
(``u_adeq.u_error.decision_bits_q``) into the baseline accumulator of ``sw_asym``, a path
between units that no unit alone sees. The reset paths, the recovery checks included, have
more than 9 ns to spare. Hold shows -0.713 ns on the ideal clock and is not checked here.

Two units alone were timed the same way on the RTL of this release. ``sw_viterbi`` has
+0.785 ns after the repairs (79,282 cells), where the floorplan repair alone had left
-51.9 ns on its unbuffered word enable (the soft reset with the input valid, 1,960 loads).
``sw_timing_loop`` has +1.952 ns on its clock paths (18,198 cells). Its worst path runs
from ``decision_i``, which arrives at its 4.0 ns share, through the detector's run-length
tests into the unpaired space count. The detector takes the comparisons of the carried run
length and the offset excess from registers and limits alone, and the decision word only
selects among them, so 36 cells follow the port where 47 did. ``make synth-units`` has
not been run with the current script, so the other units alone have no figure here.

After placement
~~~~~~~~~~~~~~~

``make synth-place`` with ``NUM_CORES=2`` takes a unit through the flow's placement and
``repair_timing``. Cells are counted on the placed database, after ABC's buffers were
removed and the placer's own buffers added, so they are far below the synthesis counts
above. The slack with reset paths included equals the setup slack in every row.

.. list-table::
   :header-rows: 1

   * - Design
     - Cells, placed
     - Setup slack, placed
     - Cells, repaired
     - Setup slack, repaired
   * - ``sw_interp``
     - 40,932
     - +0.186 ns
     - 41,073
     - +0.149 ns
   * - ``sw_asym``
     - not recorded
     - not recorded
     - 11,237
     - +0.889 ns

In ``sw_interp`` two paths from input ports are the worst, both at their register share
of 2.5 ns: ``nco_ctrl_i`` from the timing loop into the NCO's kick product (+0.150 ns
repaired) and ``cfg_pending_i`` from ``sw_regs`` through the choice of period set and the
offset sums into the NCO operand register ``u_nco.operands_q`` (+0.149 ns). The slack
after ``place_repair_timing`` is lower than before it, because its hold repair on the
ideal clock adds buffers.

``sw_asym`` takes the decision word into a register at its input, so ``decision_i``
arrives at its 4.0 ns share with +7.705 ns to spare after the repair, and the register
steps the baseline accumulator one clock later with +0.971 ns. The worst path runs from
``envelope_mid_i`` through the mid-point add, the restart correction and the clip into
the held clips of the limit equalizer (+0.889 ns). The asymmetry unit page gives these
figures of ``make synth-place PLACE_UNITS=sw_asym``, which kept only the repaired
database's numbers.

The rows of ``sw_adeq`` and ``sw_viterbi`` below were run with the earlier constraints,
which gave every unit port 2.5 ns, and were not taken again. Their register-share inputs
see the same 2.5 ns today, but ``decision_i`` of ``sw_adeq`` now arrives at 4.0 ns and
every output of both must be valid by its share.

.. list-table::
   :header-rows: 1

   * - Design
     - Cells, placed
     - Setup slack, placed
     - Cells, repaired
     - Setup slack, repaired
   * - ``sw_adeq``
     - 86,368
     - +0.540 ns
     - 86,368
     - +0.501 ns
   * - ``sw_viterbi``
     - 80,200
     - **-0.201 ns**
     - 82,524
     - +0.097 ns

The whole block ran through the same two steps with ``syn/place.sh sw_prml_top
rtl/top/sw_prml_top.f``, three times: on the RTL of commit 4014960 (``NUM_CORES=3``), on
that of commit 95dab71 (``NUM_CORES=3``), and on that of commit 76250c5 (``NUM_CORES=4``,
2 hours 31 minutes on a machine shared with other jobs), which has the register block's
posted mode-word writes and decoded entries from flops but not the later changes of this
release (the word kinds, the defect detector's noise gate and settling words, the lock
window restart, the held sync in holding words and the one-hot mode-word read). The last
run used a hold repair margin of 0.2 ns, which the flow takes for every design with the
capture RAM and which has since been withdrawn (`Constraints`_). The clock is still ideal
at this point, so the figures include the wires between units but no clock tree.

.. list-table::
   :header-rows: 1

   * - Design
     - Cells, placed
     - Setup slack, placed
     - Cells, repaired
     - Setup slack, repaired
     - Hold slack, repaired
   * - ``sw_prml_top``, commit 76250c5
     - 365,708
     - +0.109 ns
     - 365,708
     - +0.020 ns
     - +0.020 ns
   * - ``sw_prml_top``, commit 95dab71
     - 359,967
     - **-0.498 ns**
     - 359,974
     - **-0.039 ns**
     - +0.137 ns
   * - ``sw_prml_top``, commit 4014960
     - 361,240
     - **-0.434 ns**
     - 361,255
     - +0.044 ns
     - +0.088 ns

On commit 76250c5 the worst setup path runs inside ``sw_asym``, from the decision register
``prev_bit_q`` of the baseline loop into its accumulator (+0.109 ns placed, +0.020 ns
repaired), and no path of ``sw_regs`` is among the worst. On commit 95dab71 the repair had
left -0.039 ns (total -0.51 ns) inside ``sw_regs``, from the APB address register
``addr_q`` into the mode entries and from ``pstrb_i`` into the Viterbi disagreement
counter, which the posted mode-word write and the split error decode removed. On commit
4014960 the worst paths after the repair started at the APB input ``pstrb_i`` and ended in
the same counter (+0.044 ns). The framer alone has not been run through placement.

Layout
~~~~~~

Each row below is one unit laid out alone by ``syn/pnr.sh``, the step of ``make pnr`` for
that unit, with the current configuration. Five units ran on the RTL of this release, at
commit d5b91c4, with ``NUM_CORES`` of 8 for ``sw_viterbi`` and ``sw_adeq`` and 4 for the
others, all five and a synthesis of the whole block at once on eight cores. The detector of
``sw_timing_loop`` was rewritten after that run (see Synthesis and timing), and its layout was run again on commit 01032b4, in the row given here.
The layouts of ``sw_front_end`` and ``sw_interp`` on commit 01032b4 did not finish and are given as far as they ran. The other six rows are of earlier runs with ``NUM_CORES`` of 2 to 4:
``sw_regs`` at commit a41c7bd, ``sw_asym`` at commit 4014960, ``sw_qmon`` at commit c7d666a,
``sw_detect`` and ``sw_out_fifo`` at commit 132a38a and ``sw_framer`` at commit f976955.
Their RTL has not changed since, apart from the restart marks that the bit word now
carries and none of them reads, and they were not laid out again on this release.
Routing, DRC errors and the cell and area counts are the flow's final metrics, with cells
and area counted without filler cells. The flow's metrics give only the worst slack over
both corners, so the slack of each corner was read from the final database and its
extracted parasitics with OpenSTA (``worst_slack -corner``) where the row gives two. The
runtime is wall-clock time on a shared machine, and was not recorded for some earlier rows.

.. list-table::
   :header-rows: 1

   * - Unit
     - Routed
     - DRC errors
     - Setup slack, slow and fast
     - Hold slack, slow and fast
     - Cells
     - Area
     - Runtime
   * - ``sw_viterbi``
     - yes
     - 0
     - +0.388 ns, worst of both
     - +0.056 ns, worst of both
     - 86,120
     - 994,482 um2
     - 5 h 5 min
   * - ``sw_adeq``
     - yes
     - 0
     - **-0.190 ns**, worst of both
     - +0.052 ns, worst of both
     - 87,870
     - 997,241 um2
     - 4 h 42 min
   * - ``sw_timing_loop``, commit 01032b4
     - yes
     - 0
     - +0.839 ns, worst of both
     - +0.048 ns, worst of both
     - 18,212
     - 234,145 um2
     - 1 h 56 min
   * - ``sw_interp``, commit 01032b4
     - no, in detailed routing (11,033 violations after the second pass)
     - not routed
     - **-0.110 ns** after global routing, worst of both
     - +0.052 ns after global routing, worst of both
     - 41,852
     - not recorded
     - not finished
   * - ``sw_front_end``, commit 01032b4
     - no, stopped at global routing for time
     - not routed
     - +0.199 ns after clock tree synthesis
     - +0.051 ns after clock tree synthesis
     - 65,143
     - not recorded
     - stopped after 43 min
   * - ``sw_lqc``
     - yes
     - 0
     - +0.828 ns, worst of both
     - +0.044 ns, worst of both
     - 17,462
     - 308,544 um2
     - 80 min
   * - ``sw_defect``
     - yes
     - 0
     - +0.473 ns, worst of both
     - +0.053 ns, worst of both
     - 9,048
     - 113,239 um2
     - 57 min
   * - ``sw_framer``, commit f976955
     - yes
     - 0
     - +0.351 ns, worst of both
     - +0.050 ns, worst of both
     - 32,737
     - 515,242 um2
     - 142 min
   * - ``sw_regs``, commit a41c7bd
     - yes
     - 0
     - +0.355 and +1.512 ns
     - +0.287 and +0.071 ns
     - 27,810
     - 561,426 um2
     - 77 min
   * - ``sw_asym``, commit 4014960
     - yes
     - 0
     - +0.753 and +2.017 ns
     - +0.206 and +0.055 ns
     - 11,423
     - 135,579 um2
     - 95 min
   * - ``sw_qmon`` with the RAM macro, commit c7d666a
     - yes
     - 0
     - +1.080 ns, worst of both
     - +0.006 ns, worst of both
     - 11,092
     - 318,277 um2
     - 55 min
   * - ``sw_detect``, commit 132a38a
     - yes
     - 0
     - +0.095 and +0.900 ns
     - +0.056 and +0.053 ns
     - 5,092
     - 92,346 um2
     - not recorded
   * - ``sw_out_fifo``, commit 132a38a
     - yes
     - 0
     - +1.495 and +2.071 ns
     - +0.182 and +0.086 ns
     - 5,099
     - 118,339 um2
     - not recorded

``sw_adeq`` routes with 0 DRC errors but misses setup by 0.190 ns at the slow corner, on a
path from the bit word input ``bit_word_i`` (at its 2.5 ns register share) through the
choice of the filter's coefficients (the tag and re-init tests of ``sw_adeq``) into the
coefficient register ``u_fir.coef_q``. Two hold delay cells on the input take 1.25 ns of
it, because the port's hold budget asks for them, and a single ``a21oi_1`` drives the
coefficient select over a long wire in 1.47 ns. The unit was laid out once, and no change
was tried (Known issues).

``sw_interp`` misses setup by 0.110 ns after global routing on commit 01032b4, and its
detailed routing was still running when these figures were written, so the unit is not
closed. Its worst path was not read on this run. Earlier placements of the unit had their
worst paths from ``cfg_pending_i`` and ``nco_ctrl_i`` at their 2.5 ns share into the NCO
operands and the kick product. ``sw_front_end`` was stopped at global routing to give the
synthesis of the whole block the machine, and has never been routed.

Detailed routing of the Viterbi detector left 54,590, 28,646 and 26,768 violations after
its first three passes and none after the eighth, and the antenna repairs that follow were
routed clean again. The equalizer took the same course (50,575 after the first pass, none
after the sixth). At most 5 GB of memory was used by either. The worst paths of
``sw_viterbi`` were not read.
The worst setup path of ``sw_detect`` runs from ``cfg_pending_i`` through the working
copy's multiplexer to ``decision_o``, and those of ``sw_out_fifo`` and ``sw_asym`` are set
by the port budgets or lie inside the limit equalizer (``u_limit.clip``), as described in
the unit pages. In ``sw_qmon`` the worst setup path runs from the RAM macro through the
read multiplexer to ``reg_rsp_o``, and its hold slack is set by the macro's address and
data-in pins, whose 0.29 ns hold requirement at the fast corner meets a path of about
0.3 ns from ``u_capture.oldest_q``. A pipeline stage would not help there, because the
path is too short and not too long.

Gate-level checks
-----------------

We simulate the synthesized netlists (``1_2_yosys.v``, the flow's Yosys output that ``make
synth`` and ``make synth-units`` write before the floorplan repair) in two ways. ``make
gate`` checks the whole block and ``make gate-units`` checks every unit in ``GATE_UNITS``,
which defaults to the ``SYNTH_UNITS`` list. Both call ``dv/gate/run_gate.sh``, run every
design even after a failure, and fail when a netlist is missing, so synthesis must run
first.

Reset from X
~~~~~~~~~~~~

The reset check runs in Icarus with the PDK's own cell models (``-gno-specify``) and the
PDK's functional model of the RAM macro. Nothing is initialized, so every flop starts at
X. The inputs are known from time zero, and ``rst_ni`` is held low for 8 clocks with the
clock running and then released. A harness per design (``dv/gate/tb_gate_<name>.sv``)
then runs 64 idle clocks, random traffic, a reset in the middle of the traffic and more
random traffic. For a unit that is 4,000 clocks, an 8-clock reset and 4,000 clocks, on a
fixed seed. At every falling clock edge from the second reset clock on, the control
outputs are checked, and an X or Z on one of them fails the run.

Control outputs are the valids, handshakes, events, levels and interrupts, which must be
known in every clock. The flags that travel inside a word (defect or erase mask, switch
tag, lane mask of an error word, lock state of a residual, erase bit of a verdict, loop
flags of a re-init) must be known whenever that word's valid is 1. We do not ask more of
them, because the units keep no reset on their payload registers. For example
the delay line of ``sw_detect`` to the framer leaves the erase mask and tag of its idle
words at X for about 90 clocks after a reset, and every consumer qualifies them by the
valid. Every output of the whole block, and ``tuser`` and ``tlast`` of ``sw_out_fifo``, are
checked in every clock, because the interface defines ``tdata``, ``tuser``, ``tlast`` and
``prdata`` as zero while idle. The other data outputs are counted and reported but do not
fail the check.

.. list-table::
   :header-rows: 1

   * - Design
     - Control outputs
     - Traffic
   * - ``sw_prml_top``
     - every output port
     - random ADC words in 3 of 4 clocks, ``tready`` at 50 %, APB reads of status and
       counters, every interrupt enabled, ``CTRL.DP_RESET`` pulses
   * - ``sw_regs``
     - ``pready``, ``pslverr``, ``irq_o``, the three access strobes of ``qmon_req_o``,
       ``adapt_ctrl_o``, ``mode_ctrl_o``, both mode entries
     - APB writes and reads over the global registers, the mode tables, the monitor range,
       the capture window and unmapped addresses, random strobes, switch arming, random
       events and status
   * - ``sw_out_fifo``
     - ``tvalid``, ``tuser``, ``tlast``, ``overflow_o``
     - words in half the clocks, ``tready`` alternating between 30 % and 90 % in blocks of
       500 clocks
   * - ``sw_front_end``
     - sample valid, ``clip_o``
     - ADC words in 3 of 4 clocks, codes pinned at 0 or 255 in one block of 100 clocks out
       of five, gain swaps
   * - ``sw_interp``
     - ``switch_ack_o``, ``fe_switch_o``, word valid, ``clamp_o``, defect mask and tag
     - sample words in half the clocks, small frequency and phase corrections, switch
       requests held until acknowledged
   * - ``sw_asym``
     - both word valids, their defect masks and tags
     - bit and decision words, envelope mid-point, lock state, freezes, defects, re-init
       requests
   * - ``sw_detect``
     - both word valids, ``rll_corrections_o``, defect and erase masks, tags
     - bit words in half the clocks, lock state changes
   * - ``sw_timing_loop``
     - ``freq_valid``, ``kick_valid``, ``lock_state_o``, the four lock events, phase error
       and residual valids, the lock state and loss flag of a residual
     - decision words, syncs in one clock of 64, frame losses, restarts, hold requests
   * - ``sw_adeq``
     - word and error valids, defect mask, tag, error lane mask
     - bit and decision words, freezes, defects, re-init requests
   * - ``sw_viterbi``
     - detect and margin valids, erase mask and tag
     - equalized words in half the clocks, freezes, defects, re-init requests
   * - ``sw_defect``
     - ``freeze``, ``active``, ``start``, ``stop``, detect valid, erase mask and tag
     - random words, with the samples at zero in one block of 200 clocks out of five
   * - ``sw_framer``
     - switch request, output and sync valids, ``frame_locked_o``, ``frame_confirmed_o``,
       the five framing events, ``last`` and ``tuser`` of a valid word
     - detect words in half the clocks, window verdicts, lock state changes, switch
       acknowledgements after a random delay
   * - ``sw_qmon``
     - the access error, ``capture_done_o``
     - monitor accesses in about one clock of eight over every register, histogram bin,
       capture word and unmapped addresses, capture arming, random stream words
   * - ``sw_lqc``
     - verdict and re-init valids, ``restart_o``, ``quality_fail_o``,
       ``quality_reinit_o``, ``quality_restart_o``, ``quality_ok_o``, the erase bit of a
       verdict, the loop flags of a re-init
     - one word stream on every input in the check's own alignment (residual first, LMS
       error and the branch error of the judged word one clock later, framer-input word 12
       words and 3 clocks later), lanes mostly used and not erased, lock state mostly in
       TRACK, the loss flag in one residual word of 2,048

The harnesses of units with mode inputs load random mode entries at the start of each
traffic run, pulse the soft reset in about one clock of 1,000, and drive a random mode
control word (working-copy loads, switches, pending mode) in about one clock of 256. In
random words the switch tag is active in one valid word of 64.

Icarus cannot elaborate ``sw_pkg``, so ``dv/gate/sw_gate_widths.svh`` carries every port
width of the package once, and the harnesses take their widths from it. A harness signal
whose width differs from the netlist port, a netlist input that the harness leaves open,
and a harness input that is unknown in a checked clock all fail the run. The positions of
fields inside a port are written by hand and are not checked this way. After a passing
run, the script runs the same harness again with ``+no_reset``, which leaves out the first
reset and stops after 1,024 clocks. That run must report an unknown control output,
otherwise the check fails, because the harness would not be watching the state that the
reset sets.

Top-level tests on the netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The top-level tests build the top-level testbench on the netlist in Verilator. Icarus
cannot run that testbench, because it uses classes, DPI-C and concurrent assertions.
Yosys reads the typical-corner Liberty with ``-ignore_miss_func``, so that every cell
becomes its Liberty function, then flattens the block and writes it out. The RAM macro
is again the PDK's functional model. Verilator starts every flop at a random value, as
in ``make test``. The build takes about 20 minutes on two cores and 9 GB of memory, and
it is redone only when the netlist or the testbench changes. ``make gate`` then runs the
register tests of ``GATE_REG_TESTS`` and six stream tests of ``make test`` with the same
rows, seeds and plusargs, whose expected beats come from the bit-true model as usual.

The netlists are simulated with zero delay. They are the Yosys output before the
floorplan repair, so the repaired and placed netlists have not been simulated, and no
timing checks or back-annotated delays are used.

Results
~~~~~~~

The unit rows below were run by ``make gate-units``, one unit per call with
``GATE_UNITS`` set on the make line, on the Yosys netlists ``1_2_yosys.v`` of an earlier
synthesis run. The row of ``sw_regs`` was run on the netlist of the current register block. Every other netlist is of the RTL before this release's last changes: the zero-crossing
field of the decision word (``sw_asym``, ``sw_detect``, ``sw_timing_loop``, ``sw_lqc``), the
frame-boundary settle rule of the lock-quality check, the shared flop FIFO of the framer,
the post-guard rule of the defect detector, the capture-tap packing of the monitor and
every later change, among them the registered decision word of ``sw_asym``. The netlists after the floorplan repair were not simulated. The cell counts are those of the
Yosys netlist, without the tie cells and repairs of the floorplan step, and include the RAM
macro of ``sw_qmon``. The last column gives the clocks with an unknown control output in the
run without the first reset.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Cells
     - Clocks checked
     - Result
     - Without the first reset
   * - ``sw_regs``
     - 24,647
     - 8,085
     - pass
     - 1,024 of 1,024
   * - ``sw_out_fifo``
     - 3,433
     - 8,079
     - pass
     - 1,024 of 1,024
   * - ``sw_front_end``
     - 111,065
     - 8,079
     - pass
     - 357 of 1,024
   * - ``sw_interp``
     - 73,194
     - 8,079
     - pass
     - 673 of 1,024
   * - ``sw_asym``
     - 11,424
     - 8,079
     - pass
     - 2 of 1,024
   * - ``sw_detect``
     - 4,351
     - 8,079
     - pass
     - 36 of 1,024
   * - ``sw_timing_loop``
     - 15,907
     - 8,079
     - pass
     - 1,024 of 1,024
   * - ``sw_adeq``
     - 153,912
     - 8,079
     - pass
     - 77 of 1,024
   * - ``sw_viterbi``
     - 151,930
     - 8,079
     - pass
     - 26 of 1,024
   * - ``sw_defect``
     - 4,852
     - 8,079
     - pass
     - 1,024 of 1,024
   * - ``sw_framer``
     - 34,300
     - 8,079
     - pass
     - 181 of 1,024
   * - ``sw_qmon``
     - 11,131
     - 8,080
     - pass
     - 283 of 1,024
   * - ``sw_lqc``
     - 14,540
     - 8,079
     - pass
     - 674 of 1,024

Every unit passed, with no control output unknown in any checked clock. Data outputs were
unknown only in idle payload after a reset: in 91 clocks of ``sw_detect``, 92 of
``sw_viterbi`` and 2 of ``sw_adeq``.

The whole block passed ``make gate`` on a netlist of an earlier RTL, which was not rerun
on the current design. It passed the reset check from X (6,501 clocks, 451 stream beats,
no output unknown in any clock), the five register tests and the six stream tests, every
beat identical to the model. Without the first reset the block showed unknown outputs in
3,250 of its 6,501 clocks.
