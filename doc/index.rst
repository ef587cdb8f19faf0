Omaha-RNIC
==========

.. toctree::
   :maxdepth: 2

   architecture
   transport
   data_structures
   configurations
   registers
   integration
   units/common_cells
   units/sched
   units/desc
   units/seg
   units/ctx
   units/dma
   units/txb
   units/rxp
   units/raw
   units/resp
   units/rdrsp
   units/rdq
   units/ack
   units/retx
   units/cmpl
   units/key
   units/trace
   units/regs
   verification
   test_plan
   synthesis
