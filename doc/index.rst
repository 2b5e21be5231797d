Stanwood-PRML
=============

Stanwood-PRML is a multi-format PRML read channel for optical storage. It runs on one
80 MHz clock, takes four ADC samples per clock, recovers timing by interpolation and
delivers framed channel bits with per-bit erasure flags on AXI4-Stream. A bit leaves
without an erasure flag only when framing is confirmed and the loops' residuals are within
their limits. :doc:`interface` specifies the block at its ports, the unit pages specify
its inside, and the remaining pages record how it was verified.

.. toctree::
   :maxdepth: 1

   interface
   datapath
   units/front_end
   units/interp
   units/asym
   units/detect
   units/timing_loop
   units/adeq
   units/viterbi
   units/defect
   units/lqc
   units/framer
   units/qmon
   units/regs
   model
   accuracy
   test_plan
   coverage
   mutants
   design_review
   implementation
