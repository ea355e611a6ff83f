Metope-DFE
==========

.. toctree::
   :maxdepth: 2

   interface
   registers
   spec/transmit
   spec/cfr
   spec/coefficients
   spec/common
   spec/cfg
   spec/capture
   spec/observation
   spec/dma
   spec/adaptation
   spec/align
   spec/engine
   spec/wide
   verification
   implementation
   test_plan
   design_review
   known_issues
