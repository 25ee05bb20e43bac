Nucla-SLC
=========

.. toctree::
   :maxdepth: 1

   interface
   registers
   ordering
   port
   xbar_mem
   tagpipe
   mshr_wb
   data
   decay
   maintenance
   synthesis
   testplan
   mutants
   design_review
   known_issues
