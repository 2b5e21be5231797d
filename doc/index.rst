Stanwood-PRML
=============

Stanwood-PRML is a multi-format PRML read channel for optical storage. It runs on one
80 MHz clock, takes four ADC samples per clock, recovers timing by interpolation and
delivers framed channel bits with per-bit erasure flags on AXI4-Stream. The pages below
specify the block at its ports and inside, and record how it was verified.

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
