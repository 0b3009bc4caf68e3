Interlaken-PRACH
================

.. toctree::
   :maxdepth: 2

   interface
   design
   arithmetic
   timing
   memory
   units/ctrl
   units/adm
   units/front
   units/fft
   units/corr
   units/canc
   units/det
   units/synth
   units/pnr
   testplan
   verification
   design_review
   known_issues
